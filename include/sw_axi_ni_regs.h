/* ============================================================================
 * sw_axi_ni_regs.h : AXI5 network interface APB register map
 * ============================================================================
 */

#ifndef SW_AXI_NI_REGS_H
#define SW_AXI_NI_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets from the interface's APB base
 * ----------------------------------------------------------------------------
 */
#define SW_AXI_REG_ERR_STATUS              0x000u
#define SW_AXI_REG_IRQ_ENABLE              0x004u
#define SW_AXI_REG_CNT_DECODE              0x008u
#define SW_AXI_REG_CNT_UNSUPPORTED         0x00Cu
#define SW_AXI_REG_CNT_UNMATCHED           0x010u
#define SW_AXI_REG_FIRST_ERR_ADDR_LO       0x014u
#define SW_AXI_REG_FIRST_ERR_ADDR_HI       0x018u
#define SW_AXI_REG_FIRST_ERR_INFO          0x01Cu
#define SW_AXI_REG_OUTSTANDING             0x020u
#define SW_AXI_REG_TAGS_IN_USE             0x024u

/* Every register resets to zero */
#define SW_AXI_REG_RESET                   0x00000000u

/* ----------------------------------------------------------------------------
 * ERR_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------
 */
#define SW_AXI_ERR_DECODE_SHIFT            0u
#define SW_AXI_ERR_DECODE_MASK             0x00000001u
#define SW_AXI_ERR_UNSUPPORTED_SHIFT       1u
#define SW_AXI_ERR_UNSUPPORTED_MASK        0x00000002u
#define SW_AXI_ERR_UNMATCHED_SHIFT         2u
#define SW_AXI_ERR_UNMATCHED_MASK          0x00000004u
#define SW_AXI_ERR_ALL_MASK                0x00000007u

/* ----------------------------------------------------------------------------
 * Error counters
 * ----------------------------------------------------------------------------
 */
#define SW_AXI_CNT_SHIFT                   0u
#define SW_AXI_CNT_MASK                    0x0000FFFFu

/* ----------------------------------------------------------------------------
 * First error capture
 * ----------------------------------------------------------------------------
 */
#define SW_AXI_FIRST_ERR_ADDR_HI_SHIFT     0u
#define SW_AXI_FIRST_ERR_ADDR_HI_MASK      0x0000FFFFu

#define SW_AXI_FIRST_ERR_ID_SHIFT          0u
#define SW_AXI_FIRST_ERR_ID_MASK           0x000000FFu
#define SW_AXI_FIRST_ERR_KIND_SHIFT        8u
#define SW_AXI_FIRST_ERR_KIND_MASK         0x00000300u
#define SW_AXI_FIRST_ERR_WRITE_SHIFT       16u
#define SW_AXI_FIRST_ERR_WRITE_MASK        0x00010000u
#define SW_AXI_FIRST_ERR_VALID_SHIFT       31u
#define SW_AXI_FIRST_ERR_VALID_MASK        0x80000000u

#define SW_AXI_KIND_DECODE                 1u
#define SW_AXI_KIND_UNSUPPORTED            2u
#define SW_AXI_KIND_UNMATCHED              3u

/* ----------------------------------------------------------------------------
 * OUTSTANDING and TAGS_IN_USE
 * ----------------------------------------------------------------------------
 */
#define SW_AXI_OUTSTANDING_RD_RECORDS_SHIFT  0u
#define SW_AXI_OUTSTANDING_RD_RECORDS_MASK   0x0000001Fu
#define SW_AXI_OUTSTANDING_WR_RECORDS_SHIFT  8u
#define SW_AXI_OUTSTANDING_WR_RECORDS_MASK   0x00001F00u
#define SW_AXI_OUTSTANDING_CPL_ENTRIES_SHIFT 16u
#define SW_AXI_OUTSTANDING_CPL_ENTRIES_MASK  0x001F0000u

#define SW_AXI_TAGS_RD_SHIFT               0u
#define SW_AXI_TAGS_RD_MASK                0x0000003Fu
#define SW_AXI_TAGS_WR_SHIFT               8u
#define SW_AXI_TAGS_WR_MASK                0x00003F00u

/* Field access */
#define SW_AXI_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define SW_AXI_FIELD_PREP(field, value) \
  (((unsigned int)(value) << field##_SHIFT) & field##_MASK)

#endif /* SW_AXI_NI_REGS_H */
