/* ============================================================================
 * sw_regs.h : Sternway-NoC node APB register map
 * ============================================================================
 */

#ifndef SW_REGS_H
#define SW_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets from the node's APB base
 * ----------------------------------------------------------------------------
 */
#define SW_REG_ID                          0x000u
#define SW_REG_NODE                        0x004u
#define SW_REG_STATE                       0x008u
#define SW_REG_IRQ_STATUS                  0x00Cu
#define SW_REG_IRQ_ENABLE                  0x010u
#define SW_REG_ERR_RUNT                    0x014u
#define SW_REG_ERR_LONG                    0x018u
#define SW_REG_ERR_DEST                    0x01Cu
#define SW_REG_THRESH                      0x020u
#define SW_REG_SAMPLE_PERIOD               0x024u
#define SW_REG_THROTTLE_FLOOR              0x028u
#define SW_REG_CTRL                        0x02Cu
#define SW_REG_CTRL_STATUS                 0x030u
#define SW_REG_STATE_CHANGES               0x034u
#define SW_REG_DRAIN_CYCLES                0x038u
#define SW_REG_TEMP_MAX                    0x03Cu

/* Controller registers, active in the root node of a thermal build only */
#define SW_REG_CTRL_FIRST                  SW_REG_THRESH
#define SW_REG_CTRL_LAST                   SW_REG_TEMP_MAX

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define SW_ID_RESET                        0x53570100u
#define SW_IRQ_STATUS_RESET                0x00000000u
#define SW_IRQ_ENABLE_RESET                0x00000000u
#define SW_ERR_RUNT_RESET                  0x00000000u
#define SW_ERR_LONG_RESET                  0x00000000u
#define SW_ERR_DEST_RESET                  0x00000000u
#define SW_THRESH_RESET                    0x000003FFu
#define SW_SAMPLE_PERIOD_RESET             0x00000400u
#define SW_THROTTLE_FLOOR_RESET            0x00000040u
#define SW_CTRL_RESET                      0x00000001u
#define SW_STATE_CHANGES_RESET             0x00000000u
#define SW_DRAIN_CYCLES_RESET              0x00000000u

/* ----------------------------------------------------------------------------
 * ID
 * ----------------------------------------------------------------------------
 */
#define SW_ID_MAGIC_SHIFT                  16u
#define SW_ID_MAGIC_MASK                   0xFFFF0000u
#define SW_ID_MAGIC                        0x5357u
#define SW_ID_VERSION_SHIFT                8u
#define SW_ID_VERSION_MASK                 0x0000FF00u
#define SW_ID_VERSION                      0x01u

/* ----------------------------------------------------------------------------
 * NODE
 * ----------------------------------------------------------------------------
 */
#define SW_NODE_X_SHIFT                    0u
#define SW_NODE_X_MASK                     0x00000007u
#define SW_NODE_Y_SHIFT                    3u
#define SW_NODE_Y_MASK                     0x00000038u
#define SW_NODE_Z_SHIFT                    6u
#define SW_NODE_Z_MASK                     0x000000C0u
#define SW_NODE_THERMAL_EN_SHIFT           8u
#define SW_NODE_THERMAL_EN_MASK            0x00000100u
#define SW_NODE_NONMINIMAL_EN_SHIFT        9u
#define SW_NODE_NONMINIMAL_EN_MASK         0x00000200u
#define SW_NODE_ROOT_SHIFT                 10u
#define SW_NODE_ROOT_MASK                  0x00000400u
#define SW_NODE_MX_M1_SHIFT                16u
#define SW_NODE_MX_M1_MASK                 0x00070000u
#define SW_NODE_MY_M1_SHIFT                19u
#define SW_NODE_MY_M1_MASK                 0x00380000u
#define SW_NODE_MZ_M1_SHIFT                22u
#define SW_NODE_MZ_M1_MASK                 0x00C00000u

/* ----------------------------------------------------------------------------
 * STATE and CTRL_STATUS (bits 6:0 are common)
 * ----------------------------------------------------------------------------
 */
#define SW_STATE_MODE_SHIFT                0u
#define SW_STATE_MODE_MASK                 0x00000001u
#define SW_STATE_LTH_SHIFT                 1u
#define SW_STATE_LTH_MASK                  0x0000000Eu
#define SW_STATE_EPOCH_SHIFT               4u
#define SW_STATE_EPOCH_MASK                0x00000010u
#define SW_STATE_DRAINED_SHIFT             5u
#define SW_STATE_DRAINED_MASK              0x00000020u
#define SW_STATE_THROTTLE_SHIFT            6u
#define SW_STATE_THROTTLE_MASK             0x00000040u
#define SW_STATE_NI_EPOCH_SHIFT            7u
#define SW_STATE_NI_EPOCH_MASK             0x00000080u
#define SW_STATE_LOCAL_THROTTLE_SHIFT      8u
#define SW_STATE_LOCAL_THROTTLE_MASK       0x00000100u
#define SW_STATE_TEMP_SHIFT                16u
#define SW_STATE_TEMP_MASK                 0x03FF0000u

#define SW_MODE_TRB                        0u
#define SW_MODE_THB                        1u

#define SW_CTRL_STATUS_MODE_SHIFT          SW_STATE_MODE_SHIFT
#define SW_CTRL_STATUS_MODE_MASK           SW_STATE_MODE_MASK
#define SW_CTRL_STATUS_LTH_SHIFT           SW_STATE_LTH_SHIFT
#define SW_CTRL_STATUS_LTH_MASK            SW_STATE_LTH_MASK
#define SW_CTRL_STATUS_EPOCH_SHIFT         SW_STATE_EPOCH_SHIFT
#define SW_CTRL_STATUS_EPOCH_MASK          SW_STATE_EPOCH_MASK
#define SW_CTRL_STATUS_DRAINED_SHIFT       SW_STATE_DRAINED_SHIFT
#define SW_CTRL_STATUS_DRAINED_MASK        SW_STATE_DRAINED_MASK
#define SW_CTRL_STATUS_THROTTLE_SHIFT      SW_STATE_THROTTLE_SHIFT
#define SW_CTRL_STATUS_THROTTLE_MASK       SW_STATE_THROTTLE_MASK
#define SW_CTRL_STATUS_CHANGE_HELD_SHIFT   7u
#define SW_CTRL_STATUS_CHANGE_HELD_MASK    0x00000080u
#define SW_CTRL_STATUS_DRAIN_STALL_SHIFT   8u
#define SW_CTRL_STATUS_DRAIN_STALL_MASK    0x00000100u
#define SW_CTRL_STATUS_LAST_MAX_SHIFT      16u
#define SW_CTRL_STATUS_LAST_MAX_MASK       0x03FF0000u

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------
 */
#define SW_IRQ_RUNT_SHIFT                  0u
#define SW_IRQ_RUNT_MASK                   0x00000001u
#define SW_IRQ_LONG_SHIFT                  1u
#define SW_IRQ_LONG_MASK                   0x00000002u
#define SW_IRQ_DEST_SHIFT                  2u
#define SW_IRQ_DEST_MASK                   0x00000004u
#define SW_IRQ_THROTTLE_SHIFT              3u
#define SW_IRQ_THROTTLE_MASK               0x00000008u
#define SW_IRQ_DRAIN_STALL_SHIFT           4u
#define SW_IRQ_DRAIN_STALL_MASK            0x00000010u
#define SW_IRQ_ALL_MASK                    0x0000001Fu

/* ----------------------------------------------------------------------------
 * Error counters
 * ----------------------------------------------------------------------------
 */
#define SW_ERR_COUNT_SHIFT                 0u
#define SW_ERR_COUNT_MASK                  0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Controller configuration
 * ----------------------------------------------------------------------------
 */
#define SW_THRESH_T_L_SHIFT                0u
#define SW_THRESH_T_L_MASK                 0x000003FFu
#define SW_THRESH_T_S_SHIFT                16u
#define SW_THRESH_T_S_MASK                 0x03FF0000u

#define SW_SAMPLE_PERIOD_SHIFT             0u
#define SW_SAMPLE_PERIOD_MASK              0x00FFFFFFu

#define SW_THROTTLE_FLOOR_SHIFT            0u
#define SW_THROTTLE_FLOOR_MASK             0x000000FFu

#define SW_CTRL_ENABLE_SHIFT               0u
#define SW_CTRL_ENABLE_MASK                0x00000001u

#define SW_TEMP_MAX_SHIFT                  0u
#define SW_TEMP_MAX_MASK                   0x000003FFu

/* Field access */
#define SW_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define SW_FIELD_PREP(field, value) \
  (((unsigned int)(value) << field##_SHIFT) & field##_MASK)

#endif /* SW_REGS_H */
