// ============================================================================
// sw_axi_pkg.sv : AXI5 network interface types and constants
// ============================================================================

package sw_axi_pkg;

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // AXI5 ports
  // --------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_DATA_W = FLIT_DATA_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned PAGE_LSB = 12;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } sw_axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } sw_axi_resp_e;

  // --------------------------------------------------------------------------
  // Default sizes (top parameters)
  // --------------------------------------------------------------------------
  localparam int unsigned NODE_LSB_DEFAULT = 40;
  localparam int unsigned RD_RECORDS_DEFAULT = 16;
  localparam int unsigned WR_RECORDS_DEFAULT = 16;
  localparam int unsigned RD_TAGS_DEFAULT = 32;
  localparam int unsigned WR_TAGS_DEFAULT = 32;
  localparam int unsigned CPL_ENTRIES_DEFAULT = 16;

  // Largest pools the header fields can name
  localparam int unsigned MAX_TAGS = 32;
  localparam int unsigned MAX_RECORDS = 16;
  localparam int unsigned MAX_ENTRIES = 16;
  localparam int unsigned TAG_W = $clog2(MAX_TAGS);
  localparam int unsigned CPL_ID_W = $clog2(MAX_ENTRIES);

  // --------------------------------------------------------------------------
  // Fabric transactions
  // --------------------------------------------------------------------------
  localparam int unsigned RD_PART_BEATS = 7;
  localparam int unsigned WR_PART_BEATS = 5;
  localparam int unsigned REGION_BEATS = 8;
  localparam int unsigned BEAT_W = $clog2(REGION_BEATS);
  localparam int unsigned PART_LEN_W = 3;
  localparam int unsigned PKT_LEN_W = 4;

  // Packet lengths in beats, header beat included
  localparam int unsigned RD_REQ_BEATS = 2;
  localparam int unsigned WR_RSP_BEATS = 2;

  // Message classes on the fabric
  localparam logic CLASS_REQ = 1'b0;
  localparam logic CLASS_RSP = 1'b1;

  typedef enum logic [1:0] {
    KIND_RD_REQ = 2'd0,
    KIND_WR_REQ = 2'd1,
    KIND_RD_RSP = 2'd2,
    KIND_WR_RSP = 2'd3
  } sw_axi_kind_e;

  // --------------------------------------------------------------------------
  // Packet headers (first beat of every packet)
  // --------------------------------------------------------------------------
  localparam int unsigned REQ_USED_W = 2 + TAG_W + AXI_ADDR_W + PART_LEN_W + AXI_SIZE_W + 2 + 4 + 3 +
      4 + 4 + 1 + WR_PART_BEATS + WR_PART_BEATS * AXI_STRB_W;
  localparam int unsigned REQ_PAD_W = AXI_DATA_W - REQ_USED_W;

  // Request header, kind in the least significant bits
  typedef struct packed {
    logic [REQ_PAD_W-1:0]                       reserved;
    logic [WR_PART_BEATS-1:0][AXI_STRB_W-1:0]   strb;
    logic [WR_PART_BEATS-1:0]                   wtrace;
    logic                                       trace;
    logic [3:0]                                 region;
    logic [3:0]                                 qos;
    logic [2:0]                                 prot;
    logic [3:0]                                 cache;
    sw_axi_burst_e                              burst;
    logic [AXI_SIZE_W-1:0]                      size;
    logic [PART_LEN_W-1:0]                      len;
    logic [AXI_ADDR_W-1:0]                      addr;
    logic [TAG_W-1:0]                           tag;
    sw_axi_kind_e                               kind;
  } sw_axi_req_hdr_t;

  localparam int unsigned RSP_USED_W = 2 + TAG_W + PART_LEN_W + 2 * RD_PART_BEATS + RD_PART_BEATS;
  localparam int unsigned RSP_PAD_W = AXI_DATA_W - RSP_USED_W;

  // Response header; a write response uses beat 0 of resp and trace
  typedef struct packed {
    logic [RSP_PAD_W-1:0]          reserved;
    logic [RD_PART_BEATS-1:0]      trace;
    sw_axi_resp_e [RD_PART_BEATS-1:0] resp;
    logic [PART_LEN_W-1:0]         len;
    logic [TAG_W-1:0]              tag;
    sw_axi_kind_e                  kind;
  } sw_axi_rsp_hdr_t;

  // --------------------------------------------------------------------------
  // Packet beats between the units and the node port
  // --------------------------------------------------------------------------
  // node is the destination toward the fabric and the source from it
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    sw_coord_t             node;
    logic                  msg_class;
  } sw_axi_beat_t;

  // --------------------------------------------------------------------------
  // Error events toward the register block
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ERR_NONE        = 2'd0,
    ERR_DECODE      = 2'd1,
    ERR_UNSUPPORTED = 2'd2,
    ERR_UNMATCHED   = 2'd3
  } sw_axi_err_e;

  // For an unmatched response, id holds the tag and addr the source node
  typedef struct packed {
    logic                  valid;
    sw_axi_err_e           kind;
    logic                  write;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
  } sw_axi_err_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Severity order DECERR over SLVERR over OKAY
  function automatic sw_axi_resp_e worst_resp(sw_axi_resp_e a, sw_axi_resp_e b);
    sw_axi_resp_e worst;
    if (a == RESP_DECERR || b == RESP_DECERR) begin
      worst = RESP_DECERR;
    end else if (a == RESP_SLVERR || b == RESP_SLVERR) begin
      worst = RESP_SLVERR;
    end else begin
      worst = RESP_OKAY;
    end
    return worst;
  endfunction

  // Modifiable unless AxCACHE[1] is clear
  function automatic logic is_modifiable(logic [3:0] cache);
    return cache[1];
  endfunction

  function automatic sw_coord_t node_of(logic [AXI_ADDR_W-1:0] addr, int unsigned node_lsb);
    return sw_coord_t'(addr[node_lsb+:COORD_W]);
  endfunction

  function automatic logic in_mesh(sw_coord_t node, int unsigned mx, int unsigned my,
                                   int unsigned mz);
    return int'(node.x) < mx && int'(node.y) < my && int'(node.z) < mz;
  endfunction

endpackage
