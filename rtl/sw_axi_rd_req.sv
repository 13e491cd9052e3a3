// ============================================================================
// sw_axi_rd_req.sv : AR acceptance, checks, cutting and read requests
// ============================================================================

`include "sw_assert.svh"

module sw_axi_rd_req
  import sw_pkg::*;
  import sw_axi_pkg::*;
  import sw_axi_rd_pkg::*;
#(
    parameter int unsigned MX         = MAX_MX,
    parameter int unsigned MY         = MAX_MY,
    parameter int unsigned MZ         = MAX_MZ,
    parameter int unsigned NODE_LSB   = NODE_LSB_DEFAULT,
    parameter int unsigned RD_RECORDS = RD_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS    = RD_TAGS_DEFAULT
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             s_axi_arvalid_i,
    output logic                             s_axi_arready_o,
    input  logic            [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic            [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic            [ AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic            [AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic            [           1:0] s_axi_arburst_i,
    input  logic            [           3:0] s_axi_arcache_i,
    input  logic            [           2:0] s_axi_arprot_i,
    input  logic            [           3:0] s_axi_arqos_i,
    input  logic            [           3:0] s_axi_arregion_i,
    input  logic                             s_axi_artrace_i,
    input  logic                             s_axi_aridunq_i,
    input  logic            [RD_RECORDS-1:0] rec_busy_i,
    input  sw_axi_rd_rec_t  [RD_RECORDS-1:0] rec_i,
    input  logic            [RD_RECORDS-1:0] rec_open_i,
    input  logic            [   RD_TAGS-1:0] tag_busy_i,
    output logic                             rec_alloc_valid_o,
    output logic            [ REC_IDX_W-1:0] rec_alloc_index_o,
    output sw_axi_rd_rec_t                   rec_alloc_o,
    output sw_axi_rd_part_t                  part_o,
    output logic                             req_valid_o,
    input  logic                             req_ready_i,
    output sw_axi_beat_t                     req_beat_o,
    output logic            [ PKT_LEN_W-1:0] req_len_o,
    output sw_axi_err_t                      err_req_o
);

  localparam int unsigned OFFSET_W = PAGE_LSB;

  // --------------------------------------------------------------------------
  // AR register
  // --------------------------------------------------------------------------
  logic          ar_open_q;
  logic          ar_valid_q;
  sw_axi_rd_ar_t ar_q;
  logic          ar_take;
  logic          ar_accept;
  logic          record_free;

  // ARREADY comes from a flop reset low, so the first AR can be taken in the
  // second cycle out of reset. Reset itself never reaches the logic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q <= 1'b0;
    end else begin
      ar_open_q <= 1'b1;
    end
  end

  assign record_free     = !(&rec_busy_i);
  assign s_axi_arready_o = ar_open_q && !ar_valid_q && record_free;
  assign ar_accept       = s_axi_arvalid_i && s_axi_arready_o;

  // Accept and take never meet, and each register below is written with one
  // selected value, so synthesis builds no case with an undefined arm
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_accept || ar_take) begin
      ar_valid_q <= ar_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_accept) begin
      ar_q.id     <= s_axi_arid_i;
      ar_q.addr   <= s_axi_araddr_i;
      ar_q.len    <= s_axi_arlen_i;
      ar_q.size   <= s_axi_arsize_i;
      ar_q.burst  <= sw_axi_burst_e'(s_axi_arburst_i);
      ar_q.cache  <= s_axi_arcache_i;
      ar_q.prot   <= s_axi_arprot_i;
      ar_q.qos    <= s_axi_arqos_i;
      ar_q.region <= s_axi_arregion_i;
      ar_q.trace  <= s_axi_artrace_i;
      ar_q.idunq  <= s_axi_aridunq_i;
    end
  end

  // --------------------------------------------------------------------------
  // Decode and checks
  // --------------------------------------------------------------------------
  sw_coord_t              ar_node;
  logic                   ar_modifiable;
  logic      [PAGE_W-1:0] ar_page;
  logic                   decode_err;
  logic                   unsupported;
  logic                   local_err;

  assign ar_node       = node_of(ar_q.addr, NODE_LSB);
  assign ar_modifiable = is_modifiable(ar_q.cache);
  assign ar_page       = ar_q.addr[AXI_ADDR_W-1:PAGE_LSB];
  assign decode_err    = !in_mesh(ar_node, MX, MY, MZ);
  assign unsupported   = !ar_modifiable && (ar_q.len >= AXI_LEN_W'(RD_PART_BEATS));
  assign local_err     = decode_err || unsupported;

  // --------------------------------------------------------------------------
  // Same-ID hazard
  // --------------------------------------------------------------------------
  logic [RD_RECORDS-1:0] conflict;
  logic                  hazard;

  for (genvar r = 0; r < RD_RECORDS; r++) begin : g_hazard
    assign conflict[r] = rec_open_i[r] && (rec_i[r].id == ar_q.id) &&
        (rec_i[r].node == ar_node) &&
        (!rec_i[r].modifiable || !ar_modifiable || (rec_i[r].page == ar_page));
  end

  assign hazard = |conflict;

  // --------------------------------------------------------------------------
  // Record allocation
  // --------------------------------------------------------------------------
  logic                 cut_valid_q;
  logic [REC_IDX_W-1:0] free_record;

  always_comb begin
    free_record = '0;
    for (int r = RD_RECORDS - 1; r >= 0; r--) begin
      if (!rec_busy_i[r]) begin
        free_record = REC_IDX_W'(r);
      end
    end
  end

  // An error is answered without cutting, so it passes a busy cutter
  assign ar_take           = ar_valid_q && (local_err || (!cut_valid_q && !hazard));

  assign rec_alloc_valid_o = ar_take;
  assign rec_alloc_index_o = free_record;

  always_comb begin
    rec_alloc_o            = '0;
    rec_alloc_o.id         = ar_q.id;
    rec_alloc_o.idunq      = ar_q.idunq;
    rec_alloc_o.trace      = ar_q.trace;
    rec_alloc_o.node       = ar_node;
    rec_alloc_o.page       = ar_page;
    rec_alloc_o.modifiable = ar_modifiable;
    rec_alloc_o.len        = ar_q.len;
    rec_alloc_o.local_err  = local_err;
    rec_alloc_o.resp       = decode_err ? RESP_DECERR : (unsupported ? RESP_SLVERR : RESP_OKAY);
  end

  // Error event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_req_o <= '0;
    end else begin
      err_req_o.valid <= ar_take && local_err;
      err_req_o.kind  <= decode_err ? ERR_DECODE : (unsupported ? ERR_UNSUPPORTED : ERR_NONE);
      err_req_o.write <= 1'b0;
      err_req_o.id    <= ar_q.id;
      err_req_o.addr  <= ar_q.addr;
    end
  end

  // --------------------------------------------------------------------------
  // Cutting
  // --------------------------------------------------------------------------
  // run counts the beats up to the next jump in address (the wrap boundary),
  // left the beats still to send
  logic          [ REC_IDX_W-1:0] cut_rec_q;
  logic          [AXI_ADDR_W-1:0] cut_addr_q;
  logic          [  OFFSET_W-1:0] cut_lower_q;
  logic          [   BEATS_W-1:0] cut_run_q;
  logic          [   BEATS_W-1:0] cut_left_q;
  logic          [PART_IDX_W-1:0] cut_seq_q;
  sw_axi_burst_e                  cut_part_burst_q;
  logic          [AXI_SIZE_W-1:0] cut_size_q;
  logic          [           3:0] cut_cache_q;
  logic          [           2:0] cut_prot_q;
  logic          [           3:0] cut_qos_q;
  logic          [           3:0] cut_region_q;
  logic                           cut_trace_q;
  sw_coord_t                      cut_node_q;

  // Start of a transaction
  logic          [   BEATS_W-1:0] ar_beats;
  logic          [  OFFSET_W-1:0] wrap_mask;
  logic          [   BEATS_W-1:0] wrap_offset;
  logic                           ar_cut;
  logic          [   BEATS_W-1:0] start_run;
  sw_axi_burst_e                  start_part_burst;

  assign ar_beats    = BEATS_W'(ar_q.len) + 1'b1;
  assign wrap_mask   = (OFFSET_W'(ar_q.len) << ar_q.size) | ((OFFSET_W'(1) << ar_q.size) - 1'b1);
  assign wrap_offset = BEATS_W'((ar_q.addr[OFFSET_W-1:0] & wrap_mask) >> ar_q.size);
  assign ar_cut      = (ar_q.len >= AXI_LEN_W'(RD_PART_BEATS));

  always_comb begin
    start_run        = ar_beats;
    start_part_burst = ar_q.burst;
    if (ar_cut) begin
      if (ar_q.burst == BURST_WRAP) begin
        start_run        = ar_beats - wrap_offset;
        start_part_burst = BURST_INCR;
      end else if (ar_q.burst != BURST_FIXED) begin
        start_part_burst = BURST_INCR;
      end
    end
  end

  // Part in the cutter
  logic                header_free;
  logic                tag_free;
  logic [   TAG_W-1:0] free_tag;
  logic                part_send;
  logic [ BEATS_W-1:0] part_beats;
  logic [ BEATS_W-1:0] left_after;
  logic [ BEATS_W-1:0] run_after;
  logic                part_last;
  logic [OFFSET_W-1:0] size_mask;
  logic [OFFSET_W-1:0] next_offset;

  assign tag_free = !(&tag_busy_i);

  always_comb begin
    free_tag = '0;
    for (int t = RD_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_i[t]) begin
        free_tag = TAG_W'(t);
      end
    end
  end

  assign part_send = cut_valid_q && header_free && tag_free;
  assign part_beats = (cut_run_q > BEATS_W'(RD_PART_BEATS)) ? BEATS_W'(RD_PART_BEATS) : cut_run_q;
  assign left_after = cut_left_q - part_beats;
  assign run_after = cut_run_q - part_beats;
  assign part_last = (left_after == '0);
  assign size_mask = (OFFSET_W'(1) << cut_size_q) - 1'b1;
  assign next_offset = (cut_addr_q[OFFSET_W-1:0] & ~size_mask) + (OFFSET_W'(part_beats) << cut_size_q);

  // Offset and run after a part. At the wrap boundary the rest starts at the
  // lower boundary.
  logic                cut_start;
  logic [OFFSET_W-1:0] step_offset;
  logic [ BEATS_W-1:0] step_run;

  assign cut_start = ar_take && !local_err;
  assign step_run = (run_after == '0) ? left_after : run_after;
  assign step_offset = (run_after == '0) ? cut_lower_q :
      ((cut_part_burst_q == BURST_FIXED) ? cut_addr_q[OFFSET_W-1:0] : next_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else if (cut_start || (part_send && part_last)) begin
      cut_valid_q <= cut_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_start || part_send) begin
      cut_addr_q[OFFSET_W-1:0] <= cut_start ? ar_q.addr[OFFSET_W-1:0] : step_offset;
      cut_run_q                <= cut_start ? start_run : step_run;
      cut_left_q               <= cut_start ? ar_beats : left_after;
      cut_seq_q                <= cut_start ? '0 : cut_seq_q + 1'b1;
    end
    if (cut_start) begin
      cut_rec_q                         <= free_record;
      cut_addr_q[AXI_ADDR_W-1:OFFSET_W] <= ar_q.addr[AXI_ADDR_W-1:OFFSET_W];
      cut_lower_q                       <= ar_q.addr[OFFSET_W-1:0] & ~wrap_mask;
      cut_part_burst_q                  <= start_part_burst;
      cut_size_q                        <= ar_q.size;
      cut_cache_q                       <= ar_q.cache;
      cut_prot_q                        <= ar_q.prot;
      cut_qos_q                         <= ar_q.qos;
      cut_region_q                      <= ar_q.region;
      cut_trace_q                       <= ar_q.trace;
      cut_node_q                        <= ar_node;
    end
  end

  assign part_o.valid = part_send;
  assign part_o.tag   = free_tag;
  assign part_o.rec   = cut_rec_q;
  assign part_o.seq   = cut_seq_q;
  assign part_o.len   = PART_LEN_W'(part_beats - 1'b1);
  assign part_o.last  = part_last;

  // --------------------------------------------------------------------------
  // Request packet
  // --------------------------------------------------------------------------
  // The zero beat goes out from its own flag, so the header register takes
  // the next part while it leaves.
  logic            header_valid_q;
  sw_axi_req_hdr_t header_q;
  sw_coord_t       header_node_q;
  logic            zero_valid_q;
  sw_coord_t       zero_node_q;
  logic            header_sent;

  assign header_free = !header_valid_q;
  assign header_sent = req_ready_i && !zero_valid_q && header_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= 1'b0;
      zero_valid_q   <= 1'b0;
    end else begin
      if (part_send || header_sent) begin
        header_valid_q <= part_send;
      end
      if (req_ready_i) begin
        zero_valid_q <= header_sent;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_send) begin
      header_q        <= '0;
      header_q.kind   <= KIND_RD_REQ;
      header_q.tag    <= free_tag;
      header_q.addr   <= cut_addr_q;
      header_q.len    <= PART_LEN_W'(part_beats - 1'b1);
      header_q.size   <= cut_size_q;
      header_q.burst  <= cut_part_burst_q;
      header_q.cache  <= cut_cache_q;
      header_q.prot   <= cut_prot_q;
      header_q.qos    <= cut_qos_q;
      header_q.region <= cut_region_q;
      header_q.trace  <= cut_trace_q;
      header_node_q   <= cut_node_q;
    end
    if (header_sent) begin
      zero_node_q <= header_node_q;
    end
  end

  assign req_valid_o          = header_valid_q || zero_valid_q;
  assign req_beat_o.data      = zero_valid_q ? '0 : AXI_DATA_W'(header_q);
  assign req_beat_o.last      = zero_valid_q;
  assign req_beat_o.node      = zero_valid_q ? zero_node_q : header_node_q;
  assign req_beat_o.msg_class = CLASS_REQ;
  assign req_len_o            = PKT_LEN_W'(RD_REQ_BEATS);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_ar_handshake, s_axi_arvalid_i, s_axi_arready_o, {
                       s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i,
                       s_axi_arburst_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i,
                       s_axi_arregion_i, s_axi_artrace_i, s_axi_aridunq_i})
  `SW_ASSERT_HANDSHAKE(a_req_handshake, req_valid_o, req_ready_i, {req_beat_o, req_len_o})
  `SW_ASSERT(a_req_no_bubble, req_valid_o && req_ready_i && !req_beat_o.last |=> req_valid_o)
  `SW_ASSERT(a_ar_burst_legal, s_axi_arvalid_i |-> s_axi_arburst_i != 2'b11)
  `SW_ASSERT(a_ar_size_legal, s_axi_arvalid_i |-> 32'(s_axi_arsize_i) <= $clog2(AXI_STRB_W))
  `SW_ASSERT(
      a_ar_wrap_len,
      s_axi_arvalid_i && (s_axi_arburst_i == BURST_WRAP) |-> s_axi_arlen_i inside {8'd1, 8'd3, 8'd7, 8'd15})
  `SW_ASSERT(a_record_held, ar_valid_q |-> record_free)
  `SW_ASSERT(a_run_within_left, cut_valid_q |-> (cut_run_q <= cut_left_q) && (cut_run_q != '0))
  `SW_ASSERT(a_seq_range, part_send |-> 32'(cut_seq_q) < RD_MAX_PARTS)
  `SW_COVER(c_hazard_wait, ar_valid_q && !local_err && hazard)
  `SW_COVER(c_error_past_cutter, ar_take && local_err && cut_valid_q)
  `SW_COVER(c_wrap_jump, part_send && !part_last && (run_after == '0))
  `SW_COVER(c_tags_exhausted, cut_valid_q && header_free && !tag_free)
  `SW_ASSERT_KNOWN(a_req_valid_known, req_valid_o)
  `SW_ASSERT_KNOWN(a_arready_known, s_axi_arready_o)

  // Checked through reset, so the reset term is part of the property
  `SW_ASSERT(a_arready_reset, !rst_ni |=> !s_axi_arready_o, clk_i, 1'b1)

endmodule
