// ============================================================================
// sw_reg_pkg.sv : register map of the node
// ============================================================================

package sw_reg_pkg;

  import sw_pkg::*;

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned ERR_COUNT_W = 16;

  typedef enum logic [WORD_W-1:0] {
    REG_ID             = WORD_W'('h000 >> 2),
    REG_NODE           = WORD_W'('h004 >> 2),
    REG_STATE          = WORD_W'('h008 >> 2),
    REG_IRQ_STATUS     = WORD_W'('h00C >> 2),
    REG_IRQ_ENABLE     = WORD_W'('h010 >> 2),
    REG_ERR_RUNT       = WORD_W'('h014 >> 2),
    REG_ERR_LONG       = WORD_W'('h018 >> 2),
    REG_ERR_DEST       = WORD_W'('h01C >> 2),
    REG_THRESH         = WORD_W'('h020 >> 2),
    REG_SAMPLE_PERIOD  = WORD_W'('h024 >> 2),
    REG_THROTTLE_FLOOR = WORD_W'('h028 >> 2),
    REG_CTRL           = WORD_W'('h02C >> 2),
    REG_CTRL_STATUS    = WORD_W'('h030 >> 2),
    REG_STATE_CHANGES  = WORD_W'('h034 >> 2),
    REG_DRAIN_CYCLES   = WORD_W'('h038 >> 2),
    REG_TEMP_MAX       = WORD_W'('h03C >> 2)
  } sw_reg_e;

  typedef enum int unsigned {
    IRQ_RUNT        = 0,
    IRQ_LONG        = 1,
    IRQ_DEST        = 2,
    IRQ_THROTTLE    = 3,
    IRQ_DRAIN_STALL = 4,
    IRQ_COUNT       = 5
  } sw_irq_e;

  localparam logic [15:0] ID_MAGIC = 16'h5357;
  localparam logic [7:0] ID_VERSION = 8'h01;


  // Field layouts, most significant first
  typedef struct packed {
    logic [7:0]     reserved;
    logic [Z_W-1:0] mz_minus_1;
    logic [Y_W-1:0] my_minus_1;
    logic [X_W-1:0] mx_minus_1;
    logic [4:0]     reserved_low;
    logic           root;
    logic           nonminimal_en;
    logic           thermal_en;
    sw_coord_t      coord;
  } sw_node_reg_t;

  typedef struct packed {
    logic [5:0]        reserved;
    logic [TEMP_W-1:0] temp;
    logic [6:0]        reserved_low;
    logic              throttle_active;
    logic              ni_epoch;
    logic              throttle;
    logic              drained;
    logic              epoch;
    logic [LTH_W-1:0]  lth;
    sw_mode_e          mode;
  } sw_state_reg_t;

  typedef struct packed {
    logic [5:0]        reserved;
    logic [TEMP_W-1:0] t_s;
    logic [5:0]        reserved_low;
    logic [TEMP_W-1:0] t_l;
  } sw_thresh_reg_t;

  typedef struct packed {
    logic [5:0]        reserved;
    logic [TEMP_W-1:0] last_max;
    logic [6:0]        reserved_low;
    logic              drain_stall;
    logic              change_held;
    logic              throttle;
    logic              drained;
    logic              epoch;
    logic [LTH_W-1:0]  lth;
    sw_mode_e          mode;
  } sw_ctrl_status_reg_t;

endpackage
