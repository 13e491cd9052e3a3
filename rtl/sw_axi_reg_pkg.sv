// ============================================================================
// sw_axi_reg_pkg.sv : register map of the AXI5 network interface
// ============================================================================

package sw_axi_reg_pkg;

  import sw_pkg::*;
  import sw_axi_pkg::*;

  localparam int unsigned NI_WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NI_STRB_W = APB_DATA_W / 8;
  localparam int unsigned NI_COUNT_W = 16;

  typedef enum logic [NI_WORD_W-1:0] {
    NI_REG_ERR_STATUS        = NI_WORD_W'('h000 >> 2),
    NI_REG_IRQ_ENABLE        = NI_WORD_W'('h004 >> 2),
    NI_REG_CNT_DECODE        = NI_WORD_W'('h008 >> 2),
    NI_REG_CNT_UNSUPPORTED   = NI_WORD_W'('h00C >> 2),
    NI_REG_CNT_UNMATCHED     = NI_WORD_W'('h010 >> 2),
    NI_REG_FIRST_ERR_ADDR_LO = NI_WORD_W'('h014 >> 2),
    NI_REG_FIRST_ERR_ADDR_HI = NI_WORD_W'('h018 >> 2),
    NI_REG_FIRST_ERR_INFO    = NI_WORD_W'('h01C >> 2),
    NI_REG_OUTSTANDING       = NI_WORD_W'('h020 >> 2),
    NI_REG_TAGS_IN_USE       = NI_WORD_W'('h024 >> 2)
  } sw_axi_reg_e;

  // Bits of ERR_STATUS and IRQ_ENABLE
  typedef enum int unsigned {
    NI_ERR_DECODE      = 0,
    NI_ERR_UNSUPPORTED = 1,
    NI_ERR_UNMATCHED   = 2,
    NI_ERR_COUNT       = 3
  } sw_axi_err_bit_e;

  // Field layouts, most significant first
  typedef struct packed {
    logic                valid;
    logic [13:0]         reserved;
    logic                write;
    logic [5:0]          reserved_low;
    sw_axi_err_e         kind;
    logic [AXI_ID_W-1:0] id;
  } sw_axi_first_info_reg_t;

  typedef struct packed {
    logic [10:0] reserved;
    logic [4:0]  cpl_entries;
    logic [2:0]  reserved_mid;
    logic [4:0]  wr_records;
    logic [2:0]  reserved_low;
    logic [4:0]  rd_records;
  } sw_axi_outstanding_reg_t;

  typedef struct packed {
    logic [17:0] reserved;
    logic [5:0]  wr_tags;
    logic [1:0]  reserved_low;
    logic [5:0]  rd_tags;
  } sw_axi_tags_reg_t;

endpackage
