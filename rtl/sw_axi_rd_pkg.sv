// ============================================================================
// sw_axi_rd_pkg.sv : read path record and event types
// ============================================================================

package sw_axi_rd_pkg;

  import sw_pkg::*;
  import sw_axi_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // A 256-beat burst is 37 sub-reads
  localparam int unsigned RD_MAX_PARTS = 37;
  localparam int unsigned PART_IDX_W = $clog2(RD_MAX_PARTS);
  localparam int unsigned REC_IDX_W = $clog2(MAX_RECORDS);
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;

  // --------------------------------------------------------------------------
  // Record contents written at acceptance
  // --------------------------------------------------------------------------
  // local_err marks a transaction answered without injection, with resp
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic                 idunq;
    logic                 trace;
    sw_coord_t            node;
    logic [PAGE_W-1:0]    page;
    logic                 modifiable;
    logic [AXI_LEN_W-1:0] len;
    logic                 local_err;
    sw_axi_resp_e         resp;
  } sw_axi_rd_rec_t;

  // --------------------------------------------------------------------------
  // Accepted AR
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    sw_axi_burst_e         burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [3:0]            region;
    logic                  trace;
    logic                  idunq;
  } sw_axi_rd_ar_t;

  // --------------------------------------------------------------------------
  // Sub-read leaving the requester
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [REC_IDX_W-1:0]  rec;
    logic [PART_IDX_W-1:0] seq;
    logic [PART_LEN_W-1:0] len;
    logic                  last;
  } sw_axi_rd_part_t;

  // --------------------------------------------------------------------------
  // Response header taken by a tag
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                             valid;
    logic [TAG_W-1:0]                 tag;
    sw_axi_resp_e [RD_PART_BEATS-1:0] resp;
    logic [RD_PART_BEATS-1:0]         trace;
  } sw_axi_rd_hdr_event_t;

  // --------------------------------------------------------------------------
  // R beat on its way from the buffer to the R queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 local_err;
    sw_axi_resp_e         resp;
    logic                 last;
    logic [AXI_ID_W-1:0]  id;
    logic                 idunq;
    logic                 trace;
    logic                 tag_release;
    logic [TAG_W-1:0]     tag;
    logic [REC_IDX_W-1:0] rec;
  } sw_axi_rd_beat_info_t;

endpackage
