// ============================================================================
// sw_axi_wr_req.sv : AW decode, checks, hazard and part cutting
// ============================================================================

`include "sw_assert.svh"

module sw_axi_wr_req
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned MX         = MAX_MX,
    parameter  int unsigned MY         = MAX_MY,
    parameter  int unsigned MZ         = MAX_MZ,
    parameter  int unsigned NODE_LSB   = NODE_LSB_DEFAULT,
    parameter  int unsigned WR_RECORDS = WR_RECORDS_DEFAULT,
    localparam int unsigned REC_W      = (WR_RECORDS > 1) ? $clog2(WR_RECORDS) : 1,
    localparam int unsigned USED_W     = $clog2(MAX_RECORDS + 1),
    localparam int unsigned PAGE_W     = AXI_ADDR_W - PAGE_LSB
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // AW
    input  logic                                           s_axi_awvalid_i,
    output logic                                           s_axi_awready_o,
    input  logic            [  AXI_ID_W-1:0]               s_axi_awid_i,
    input  logic            [AXI_ADDR_W-1:0]               s_axi_awaddr_i,
    input  logic            [ AXI_LEN_W-1:0]               s_axi_awlen_i,
    input  logic            [AXI_SIZE_W-1:0]               s_axi_awsize_i,
    input  logic            [           1:0]               s_axi_awburst_i,
    input  logic                                           s_axi_awlock_i,
    input  logic            [           3:0]               s_axi_awcache_i,
    input  logic            [           2:0]               s_axi_awprot_i,
    input  logic            [           3:0]               s_axi_awqos_i,
    input  logic            [           3:0]               s_axi_awregion_i,
    input  logic                                           s_axi_awtrace_i,
    input  logic                                           s_axi_awidunq_i,
    // record pool
    input  logic                                           rec_free_any_i,
    input  logic            [     REC_W-1:0]               rec_free_index_i,
    input  logic            [WR_RECORDS-1:0]               rec_busy_i,
    input  logic            [    USED_W-1:0]               rec_used_i,
    input  logic            [WR_RECORDS-1:0]               rec_modifiable_i,
    input  logic            [WR_RECORDS-1:0][AXI_ID_W-1:0] rec_id_i,
    input  sw_coord_t       [WR_RECORDS-1:0]               rec_node_i,
    input  logic            [WR_RECORDS-1:0][  PAGE_W-1:0] rec_page_i,
    output logic                                           alloc_valid_o,
    output logic            [     REC_W-1:0]               alloc_record_o,
    output logic            [  AXI_ID_W-1:0]               alloc_id_o,
    output logic                                           alloc_idunq_o,
    output logic                                           alloc_trace_o,
    output sw_coord_t                                      alloc_node_o,
    output logic            [    PAGE_W-1:0]               alloc_page_o,
    output logic                                           alloc_modifiable_o,
    output logic                                           alloc_local_o,
    output sw_axi_resp_e                                   alloc_resp_o,
    // current part toward the staging buffer
    output logic                                           part_valid_o,
    output sw_axi_req_hdr_t                                part_hdr_o,
    output sw_coord_t                                      part_node_o,
    output logic            [     REC_W-1:0]               part_record_o,
    output logic            [ AXI_LEN_W-1:0]               part_len_o,
    output logic                                           part_local_o,
    output logic                                           part_after_o,
    output logic                                           part_final_o,
    input  logic                                           part_done_i,
    // register block
    output sw_axi_err_t                                    err_req_o
);

  localparam int unsigned LEFT_W = AXI_LEN_W + 1;
  localparam int unsigned WRAP_W = 5;
  localparam logic [LEFT_W-1:0] PART_MAX = LEFT_W'(WR_PART_BEATS);

  // --------------------------------------------------------------------------
  // Address arithmetic within the 4 KB page
  // --------------------------------------------------------------------------
  function automatic logic [PAGE_LSB-1:0] bytes_of(logic [PART_LEN_W-1:0] beats,
                                                   logic [AXI_SIZE_W-1:0] size);
    return PAGE_LSB'(beats) << size;
  endfunction

  // Beats of the part that starts at addr, for a transaction that is cut
  function automatic logic [PART_LEN_W-1:0] cut_beats(
      logic [PAGE_LSB-1:0] addr, logic [AXI_SIZE_W-1:0] size, logic [1:0] burst,
      logic [LEFT_W-1:0] left, logic [WRAP_W-1:0] wrap_beats);
    logic [LEFT_W-1:0] limit;
    logic [WRAP_W-1:0] index;
    logic [WRAP_W-1:0] to_boundary;
    limit       = (left > PART_MAX) ? PART_MAX : left;
    index       = WRAP_W'(addr >> size) & (wrap_beats - WRAP_W'(1));
    to_boundary = wrap_beats - index;
    if (burst == BURST_WRAP && LEFT_W'(to_boundary) < limit) begin
      limit = LEFT_W'(to_boundary);
    end
    return PART_LEN_W'(limit);
  endfunction

  function automatic logic [PAGE_LSB-1:0] next_addr(
      logic [PAGE_LSB-1:0] addr, logic [AXI_SIZE_W-1:0] size, logic [1:0] burst,
      logic [PART_LEN_W-1:0] beats, logic [WRAP_W-1:0] wrap_beats);
    logic [PAGE_LSB-1:0] step;
    logic [PAGE_LSB-1:0] align_mask;
    logic [PAGE_LSB-1:0] wrap_mask;
    logic [PAGE_LSB-1:0] next;
    step       = bytes_of(beats, size);
    align_mask = ~((PAGE_LSB'(1) << size) - PAGE_LSB'(1));
    wrap_mask  = (PAGE_LSB'(wrap_beats) << size) - PAGE_LSB'(1);
    unique case (burst)
      BURST_FIXED: next = addr;
      BURST_WRAP:  next = (addr & ~wrap_mask) | ((addr + step) & wrap_mask);
      default:     next = (addr & align_mask) + step;
    endcase
    return next;
  endfunction

  // --------------------------------------------------------------------------
  // AW skid buffer
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [3:0]            region;
    logic                  trace;
    logic                  idunq;
  } aw_t;

  aw_t  aw_in;
  aw_t  aw;
  logic aw_valid;
  logic aw_take;
  logic aw_hold;

  assign aw_in = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i,
          cache: s_axi_awcache_i,
          prot: s_axi_awprot_i,
          qos: s_axi_awqos_i,
          region: s_axi_awregion_i,
          trace: s_axi_awtrace_i,
          idunq: s_axi_awidunq_i
      };

  // AWREADY is held low while the write at the output waits on a hazard, so
  // that no later AW is accepted during the wait, and while no record is
  // left for a new AW beside the write at the output
  sw_axi_wr_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hold_i (aw_hold),
      .valid_i(s_axi_awvalid_i),
      .ready_o(s_axi_awready_o),
      .data_i (aw_in),
      .valid_o(aw_valid),
      .ready_i(aw_take),
      .data_o (aw)
  );

  // Exclusive accesses complete as normal accesses
  logic unused_lock;
  assign unused_lock = s_axi_awlock_i;

  // --------------------------------------------------------------------------
  // Decode and checks
  // --------------------------------------------------------------------------
  sw_coord_t              aw_node;
  logic      [LEFT_W-1:0] aw_beats;
  logic                   aw_modifiable;
  logic                   aw_decerr;
  logic                   aw_slverr;
  logic                   aw_local;
  logic                   aw_cut;
  logic      [       1:0] aw_burst;
  logic      [PAGE_W-1:0] aw_page;

  assign aw_node       = node_of(aw.addr, NODE_LSB);
  assign aw_page       = aw.addr[AXI_ADDR_W-1:PAGE_LSB];
  assign aw_beats      = LEFT_W'(aw.len) + LEFT_W'(1);
  assign aw_modifiable = is_modifiable(aw.cache);
  assign aw_decerr     = !in_mesh(aw_node, MX, MY, MZ);
  assign aw_slverr     = !aw_modifiable && (aw_beats > PART_MAX);
  assign aw_local      = aw_decerr || aw_slverr;
  assign aw_cut        = aw_beats > PART_MAX;

  // The reserved burst type is carried as INCR
  assign aw_burst      = (aw.burst == 2'b11) ? BURST_INCR : aw.burst;

  // --------------------------------------------------------------------------
  // Same-ID hazard against outstanding records
  // --------------------------------------------------------------------------
  logic [WR_RECORDS-1:0] hazard_vec;
  logic                  hazard;

  always_comb begin
    for (int r = 0; r < WR_RECORDS; r++) begin
      hazard_vec[r] = rec_busy_i[r] && (rec_id_i[r] == aw.id) && (rec_node_i[r] == aw_node) &&
          (!aw_modifiable || !rec_modifiable_i[r] || (rec_page_i[r] == aw_page));
    end
  end

  assign hazard = |hazard_vec;

  // --------------------------------------------------------------------------
  // AW hold
  // --------------------------------------------------------------------------
  // The write at the output has no record until it is taken, so it counts
  // against the free records. The count is registered and misses a record
  // freed in this cycle, which keeps the B handshake off AWREADY.
  logic aw_room;

  assign aw_room = (32'(rec_used_i) + 32'(aw_valid)) < WR_RECORDS;
  assign aw_hold = (aw_valid && !aw_local && hazard) || !aw_room;

  // --------------------------------------------------------------------------
  // Part cutter
  // --------------------------------------------------------------------------
  logic                            cur_valid_q;
  sw_axi_req_hdr_t                 cur_hdr_q;
  sw_coord_t                       cur_node_q;
  logic            [    REC_W-1:0] cur_record_q;
  logic                            cur_local_q;
  logic                            cur_first_q;
  logic            [          1:0] cur_burst_q;
  logic            [   WRAP_W-1:0] cur_wrap_q;
  logic            [   LEFT_W-1:0] cur_left_q;
  logic            [AXI_LEN_W-1:0] cur_len_q;
  logic                            cur_final;
  logic                            cur_free;

  assign cur_final = (cur_left_q == LEFT_W'(cur_len_q) + LEFT_W'(1));
  assign cur_free  = !cur_valid_q || (part_done_i && cur_final);
  assign aw_take   = aw_valid && cur_free && rec_free_any_i && (aw_local || !hazard);

  // First part of the accepted transaction
  logic            [PART_LEN_W-1:0] first_beats;
  sw_axi_req_hdr_t                  first_hdr;

  assign first_beats = aw_cut ? cut_beats(
      aw.addr[PAGE_LSB-1:0], aw.size, aw_burst, aw_beats, WRAP_W'(aw_beats)
  ) : PART_LEN_W'(aw_beats);

  always_comb begin
    first_hdr        = '0;
    first_hdr.kind   = KIND_WR_REQ;
    first_hdr.addr   = aw.addr;
    first_hdr.len    = first_beats - PART_LEN_W'(1);
    first_hdr.size   = aw.size;
    first_hdr.burst  = sw_axi_burst_e'((aw_cut && aw_burst == BURST_WRAP) ? BURST_INCR : aw_burst);
    first_hdr.cache  = aw.cache;
    first_hdr.prot   = aw.prot;
    first_hdr.qos    = aw.qos;
    first_hdr.region = aw.region;
    first_hdr.trace  = aw.trace;
  end

  // Following part of the current transaction
  logic [PART_LEN_W-1:0] cur_beats;
  logic [  PAGE_LSB-1:0] step_addr;
  logic [    LEFT_W-1:0] step_left;
  logic [PART_LEN_W-1:0] step_beats;

  assign cur_beats = cur_hdr_q.len + PART_LEN_W'(1);
  assign step_addr = next_addr(
      cur_hdr_q.addr[PAGE_LSB-1:0], cur_hdr_q.size, cur_burst_q, cur_beats, cur_wrap_q
  );
  assign step_left = cur_left_q - LEFT_W'(cur_beats);
  assign step_beats = cut_beats(step_addr, cur_hdr_q.size, cur_burst_q, step_left, cur_wrap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_hdr_q    <= '0;
      cur_node_q   <= '0;
      cur_record_q <= '0;
      cur_local_q  <= 1'b0;
      cur_first_q  <= 1'b0;
      cur_burst_q  <= '0;
      cur_wrap_q   <= '0;
      cur_left_q   <= '0;
      cur_len_q    <= '0;
    end else if (cur_free) begin
      cur_valid_q <= aw_take;
      if (aw_take) begin
        cur_hdr_q    <= first_hdr;
        cur_node_q   <= aw_node;
        cur_record_q <= rec_free_index_i;
        cur_local_q  <= aw_local;
        cur_first_q  <= 1'b1;
        cur_burst_q  <= aw_burst;
        cur_wrap_q   <= WRAP_W'(aw_beats);
        cur_left_q   <= aw_beats;
        cur_len_q    <= aw_local ? aw.len : AXI_LEN_W'(first_beats - PART_LEN_W'(1));
      end
    end else if (part_done_i) begin
      cur_hdr_q.addr[PAGE_LSB-1:0] <= step_addr;
      cur_hdr_q.len                <= step_beats - PART_LEN_W'(1);
      cur_first_q                  <= 1'b0;
      cur_left_q                   <= step_left;
      cur_len_q                    <= AXI_LEN_W'(step_beats - PART_LEN_W'(1));
    end
  end

  assign part_valid_o       = cur_valid_q;
  assign part_hdr_o         = cur_hdr_q;
  assign part_node_o        = cur_node_q;
  assign part_record_o      = cur_record_q;
  assign part_len_o         = cur_len_q;
  assign part_local_o       = cur_local_q;
  assign part_after_o       = (cur_burst_q == BURST_FIXED) && !cur_first_q;
  assign part_final_o       = cur_final;

  // --------------------------------------------------------------------------
  // Record allocation
  // --------------------------------------------------------------------------
  assign alloc_valid_o      = aw_take;
  assign alloc_record_o     = rec_free_index_i;
  assign alloc_id_o         = aw.id;
  assign alloc_idunq_o      = aw.idunq;
  assign alloc_trace_o      = aw.trace;
  assign alloc_node_o       = aw_node;
  assign alloc_page_o       = aw_page;
  assign alloc_modifiable_o = aw_modifiable;
  assign alloc_local_o      = aw_local;
  assign alloc_resp_o       = aw_decerr ? RESP_DECERR : (aw_slverr ? RESP_SLVERR : RESP_OKAY);

  // --------------------------------------------------------------------------
  // Error report
  // --------------------------------------------------------------------------
  sw_axi_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= aw_take && aw_local;
      err_q.kind  <= aw_decerr ? ERR_DECODE : ERR_UNSUPPORTED;
      err_q.write <= 1'b1;
      err_q.id    <= aw.id;
      err_q.addr  <= aw.addr;
    end
  end

  assign err_req_o = err_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_take_free_record, aw_take |-> rec_free_any_i)
  `SW_ASSERT(a_buffered_aw_record, aw_valid |-> rec_free_any_i)
  `SW_ASSERT(a_records_hold_awready,
             32'(rec_used_i) >= WR_RECORDS |-> !(s_axi_awvalid_i && s_axi_awready_o))
  `SW_ASSERT(a_done_has_part, part_done_i |-> cur_valid_q)
  `SW_ASSERT(
      a_part_beats,
      cur_valid_q && !cur_local_q |-> (cur_len_q < AXI_LEN_W'(WR_PART_BEATS)) && (LEFT_W'(cur_len_q) < cur_left_q))
  `SW_ASSERT(a_hazard_holds_aw, aw_valid && !aw_local && hazard |-> !aw_take)
  `SW_ASSERT(a_hazard_holds_awready,
             aw_valid && !aw_local && hazard |-> !(s_axi_awvalid_i && s_axi_awready_o))

endmodule
