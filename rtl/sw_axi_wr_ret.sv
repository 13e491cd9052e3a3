// ============================================================================
// sw_axi_wr_ret.sv : write records, tags, responses and B
// ============================================================================

`include "sw_assert.svh"

module sw_axi_wr_ret
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned WR_RECORDS = WR_RECORDS_DEFAULT,
    parameter  int unsigned WR_TAGS    = WR_TAGS_DEFAULT,
    localparam int unsigned REC_W      = (WR_RECORDS > 1) ? $clog2(WR_RECORDS) : 1,
    localparam int unsigned PAGE_W     = AXI_ADDR_W - PAGE_LSB
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // B
    output logic                                        s_axi_bvalid_o,
    input  logic                                        s_axi_bready_i,
    output logic         [  AXI_ID_W-1:0]               s_axi_bid_o,
    output logic         [           1:0]               s_axi_bresp_o,
    output logic                                        s_axi_btrace_o,
    output logic                                        s_axi_bidunq_o,
    // record allocation
    input  logic                                        alloc_valid_i,
    input  logic         [     REC_W-1:0]               alloc_record_i,
    input  logic         [  AXI_ID_W-1:0]               alloc_id_i,
    input  logic                                        alloc_idunq_i,
    input  logic                                        alloc_trace_i,
    input  sw_coord_t                                   alloc_node_i,
    input  logic         [    PAGE_W-1:0]               alloc_page_i,
    input  logic                                        alloc_modifiable_i,
    input  logic                                        alloc_local_i,
    input  sw_axi_resp_e                                alloc_resp_i,
    // record state toward the requester
    output logic                                        rec_free_any_o,
    output logic         [     REC_W-1:0]               rec_free_index_o,
    output logic         [WR_RECORDS-1:0]               rec_busy_o,
    output logic         [WR_RECORDS-1:0]               rec_modifiable_o,
    output logic         [WR_RECORDS-1:0][AXI_ID_W-1:0] rec_id_o,
    output sw_coord_t    [WR_RECORDS-1:0]               rec_node_o,
    output logic         [WR_RECORDS-1:0][  PAGE_W-1:0] rec_page_o,
    output logic         [WR_RECORDS-1:0]               rec_idle_o,
    // parts leaving and local transactions drained
    output logic                                        tag_avail_o,
    output logic         [     TAG_W-1:0]               tag_index_o,
    input  logic                                        issue_valid_i,
    input  logic         [     REC_W-1:0]               issue_record_i,
    input  logic                                        issue_final_i,
    input  logic                                        local_done_i,
    input  logic         [     REC_W-1:0]               local_record_i,
    // write response beats from ejection
    input  logic                                        rsp_valid_i,
    input  sw_axi_beat_t                                rsp_beat_i,
    // order chain
    input  logic         [WR_RECORDS-1:0]               waiting_i,
    output logic                                        done_valid_o,
    output logic         [     REC_W-1:0]               done_record_o,
    // register block
    output sw_axi_err_t                                 err_rsp_o,
    output logic         [           4:0]               records_used_o,
    output logic         [           5:0]               tags_used_o
);

  localparam int unsigned TAG_IDX_W = (WR_TAGS > 1) ? $clog2(WR_TAGS) : 1;
  localparam int unsigned PENDING_W = $clog2(MAX_TAGS + 1);

  // --------------------------------------------------------------------------
  // Tag pool
  // --------------------------------------------------------------------------
  logic [  WR_TAGS-1:0]            tag_busy_q;
  logic [  WR_TAGS-1:0][REC_W-1:0] tag_record_q;
  logic [TAG_IDX_W-1:0]            tag_first_free;

  always_comb begin
    tag_first_free = '0;
    for (int t = WR_TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        tag_first_free = TAG_IDX_W'(t);
      end
    end
  end

  assign tag_avail_o = !(&tag_busy_q);
  assign tag_index_o = TAG_W'(tag_first_free);

  // --------------------------------------------------------------------------
  // Response capture
  // --------------------------------------------------------------------------
  // The header beat is registered first, and the tag lookup and record update
  // happen in the following cycle.
  sw_axi_rsp_hdr_t                  rsp_hdr;
  logic                             rsp_in_packet_q;
  logic                             rsp_head;
  logic                             check_valid_q;
  sw_axi_kind_e                     check_kind_q;
  logic            [     TAG_W-1:0] check_tag_q;
  logic            [PART_LEN_W-1:0] check_len_q;
  logic                             check_runt_q;
  sw_axi_resp_e                     check_resp_q;
  logic                             check_trace_q;
  sw_coord_t                        check_node_q;

  // Only beat 0 of the response fields belongs to a write
  logic                             unused_rsp_fields;
  assign unused_rsp_fields = ^{rsp_hdr.reserved, rsp_hdr.resp[RD_PART_BEATS-1:1],
                               rsp_hdr.trace[RD_PART_BEATS-1:1], rsp_beat_i.msg_class};

  assign rsp_hdr = sw_axi_rsp_hdr_t'(rsp_beat_i.data);
  assign rsp_head = rsp_valid_i && !rsp_in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_in_packet_q <= 1'b0;
      check_valid_q   <= 1'b0;
      check_kind_q    <= KIND_RD_REQ;
      check_tag_q     <= '0;
      check_len_q     <= '0;
      check_runt_q    <= 1'b0;
      check_resp_q    <= RESP_OKAY;
      check_trace_q   <= 1'b0;
      check_node_q    <= '0;
    end else begin
      if (rsp_valid_i) begin
        rsp_in_packet_q <= !rsp_beat_i.last;
      end
      check_valid_q <= rsp_head;
      if (rsp_head) begin
        check_kind_q  <= rsp_hdr.kind;
        check_tag_q   <= rsp_hdr.tag;
        check_len_q   <= rsp_hdr.len;
        check_runt_q  <= rsp_beat_i.last;
        check_resp_q  <= rsp_hdr.resp[0];
        check_trace_q <= rsp_hdr.trace[0];
        check_node_q  <= rsp_beat_i.node;
      end
    end
  end

  logic                 check_tag_ok;
  logic [TAG_IDX_W-1:0] check_tag;
  logic                 matched;
  logic                 unmatched;
  logic [    REC_W-1:0] answer_record;
  logic                 answer_valid;

  assign check_tag_ok = (int'(check_tag_q) < WR_TAGS);
  assign check_tag = TAG_IDX_W'(check_tag_q);
  // A response without its data beat (TLAST on the header) is dropped like
  // an unknown tag, and its tag stays outstanding
  assign matched = check_tag_ok && tag_busy_q[check_tag] && (check_kind_q == KIND_WR_RSP) &&
      (check_len_q == '0) && !check_runt_q;
  assign answer_valid = check_valid_q && matched;
  assign unmatched = check_valid_q && !matched;
  assign answer_record = tag_record_q[check_tag];

  // --------------------------------------------------------------------------
  // Response tail
  // --------------------------------------------------------------------------
  // The node may deliver the last beat of a packet some cycles after its
  // header. A matched record stays unsettled until that beat has arrived,
  // which holds both its hazard wait and its B. One register covers every
  // record because the sink takes one packet at a time.
  logic             tail_wait_q;
  logic [REC_W-1:0] tail_record_q;
  logic             tail_seen;

  assign tail_seen = rsp_valid_i && rsp_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_wait_q   <= 1'b0;
      tail_record_q <= '0;
    end else if (answer_valid) begin
      tail_wait_q   <= rsp_in_packet_q && !tail_seen;
      tail_record_q <= answer_record;
    end else if (tail_seen) begin
      tail_wait_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q   <= '0;
      tag_record_q <= '0;
    end else begin
      if (answer_valid) begin
        tag_busy_q[check_tag] <= 1'b0;
      end
      if (issue_valid_i) begin
        tag_busy_q[tag_first_free]   <= 1'b1;
        tag_record_q[tag_first_free] <= issue_record_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  logic         [WR_RECORDS-1:0]                rec_valid_q;
  logic         [WR_RECORDS-1:0][ AXI_ID_W-1:0] rec_id_q;
  logic         [WR_RECORDS-1:0]                rec_idunq_q;
  logic         [WR_RECORDS-1:0]                rec_trace_q;
  sw_coord_t    [WR_RECORDS-1:0]                rec_node_q;
  logic         [WR_RECORDS-1:0][   PAGE_W-1:0] rec_page_q;
  logic         [WR_RECORDS-1:0]                rec_modifiable_q;
  logic         [WR_RECORDS-1:0]                rec_fabric_q;
  sw_axi_resp_e [WR_RECORDS-1:0]                rec_resp_q;
  logic         [WR_RECORDS-1:0][PENDING_W-1:0] rec_pending_q;
  logic         [WR_RECORDS-1:0]                rec_issued_q;
  logic         [WR_RECORDS-1:0]                rec_b_sent_q;
  logic         [WR_RECORDS-1:0]                rec_settled;
  logic                                         b_take;
  logic         [     REC_W-1:0]                b_pick;
  logic                                         b_load;
  logic                                         b_handshake;
  logic         [     REC_W-1:0]                b_record_q;

  logic         [WR_RECORDS-1:0]                tail_hold;
  logic         [WR_RECORDS-1:0]                part_out;
  logic         [WR_RECORDS-1:0]                part_in;

  // Settled once every part has left and been answered, up to the last beat
  always_comb begin
    for (int r = 0; r < WR_RECORDS; r++) begin
      tail_hold[r]   = tail_wait_q && (tail_record_q == REC_W'(r));
      rec_settled[r] = rec_issued_q[r] && (rec_pending_q[r] == '0) && !tail_hold[r];
      part_out[r]    = issue_valid_i && (issue_record_i == REC_W'(r));
      part_in[r]     = answer_valid && (answer_record == REC_W'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q      <= '0;
      rec_id_q         <= '0;
      rec_idunq_q      <= '0;
      rec_trace_q      <= '0;
      rec_node_q       <= '0;
      rec_page_q       <= '0;
      rec_modifiable_q <= '0;
      rec_fabric_q     <= '0;
      rec_resp_q       <= {WR_RECORDS{RESP_OKAY}};
      rec_pending_q    <= '0;
      rec_issued_q     <= '0;
      rec_b_sent_q     <= '0;
    end else begin
      for (int r = 0; r < WR_RECORDS; r++) begin
        if (part_out[r] != part_in[r]) begin
          rec_pending_q[r] <= part_out[r] ? rec_pending_q[r] + PENDING_W'(1) :
              rec_pending_q[r] - PENDING_W'(1);
        end
        if (part_out[r] && issue_final_i) begin
          rec_issued_q[r] <= 1'b1;
        end
        if (part_in[r]) begin
          rec_resp_q[r]  <= worst_resp(rec_resp_q[r], check_resp_q);
          rec_trace_q[r] <= rec_trace_q[r] | check_trace_q;
        end
      end

      if (local_done_i) begin
        rec_issued_q[local_record_i] <= 1'b1;
      end

      if (b_take) begin
        rec_b_sent_q[b_pick] <= 1'b1;
      end

      if (b_handshake) begin
        rec_valid_q[b_record_q] <= 1'b0;
      end

      // A fabric transaction takes BTRACE from its parts and a local one from AWTRACE
      if (alloc_valid_i) begin
        rec_valid_q[alloc_record_i]      <= 1'b1;
        rec_id_q[alloc_record_i]         <= alloc_id_i;
        rec_idunq_q[alloc_record_i]      <= alloc_idunq_i;
        rec_trace_q[alloc_record_i]      <= alloc_local_i && alloc_trace_i;
        rec_node_q[alloc_record_i]       <= alloc_node_i;
        rec_page_q[alloc_record_i]       <= alloc_page_i;
        rec_modifiable_q[alloc_record_i] <= alloc_modifiable_i;
        rec_fabric_q[alloc_record_i]     <= !alloc_local_i;
        rec_resp_q[alloc_record_i]       <= alloc_resp_i;
        rec_pending_q[alloc_record_i]    <= '0;
        rec_issued_q[alloc_record_i]     <= 1'b0;
        rec_b_sent_q[alloc_record_i]     <= 1'b0;
      end
    end
  end

  // First free record
  logic [REC_W-1:0] rec_first_free;

  always_comb begin
    rec_first_free = '0;
    for (int r = WR_RECORDS - 1; r >= 0; r--) begin
      if (!rec_valid_q[r]) begin
        rec_first_free = REC_W'(r);
      end
    end
  end

  assign rec_free_any_o   = !(&rec_valid_q);
  assign rec_free_index_o = rec_first_free;
  assign rec_busy_o       = rec_valid_q & rec_fabric_q & ~rec_settled;
  assign rec_modifiable_o = rec_modifiable_q;
  assign rec_id_o         = rec_id_q;
  assign rec_node_o       = rec_node_q;
  assign rec_page_o       = rec_page_q;

  always_comb begin
    for (int r = 0; r < WR_RECORDS; r++) begin
      rec_idle_o[r] = (rec_pending_q[r] == '0);
    end
  end

  // --------------------------------------------------------------------------
  // B selection, round-robin over ready records
  // --------------------------------------------------------------------------
  // The lowest ready record above the last grant wins, else the lowest ready
  // record. Fields are picked with a one-hot AND-OR to keep the path short.
  logic         [WR_RECORDS-1:0] b_ready_vec;
  logic         [WR_RECORDS-1:0] b_above_q;
  logic         [WR_RECORDS-1:0] b_upper;
  logic         [WR_RECORDS-1:0] b_grant;
  logic                          b_found;
  logic         [  AXI_ID_W-1:0] b_pick_id;
  sw_axi_resp_e                  b_pick_resp;
  logic                          b_pick_trace;
  logic                          b_pick_idunq;

  assign b_ready_vec = rec_valid_q & rec_settled & ~rec_b_sent_q & ~waiting_i;
  assign b_upper = b_ready_vec & b_above_q;
  assign b_grant     = (|b_upper) ? (b_upper & (~b_upper + WR_RECORDS'(1))) :
      (b_ready_vec & (~b_ready_vec + WR_RECORDS'(1)));
  assign b_found = |b_ready_vec;

  always_comb begin
    b_pick       = '0;
    b_pick_id    = '0;
    b_pick_resp  = RESP_OKAY;
    b_pick_trace = 1'b0;
    b_pick_idunq = 1'b0;
    for (int r = 0; r < WR_RECORDS; r++) begin
      if (b_grant[r]) begin
        b_pick       = b_pick | REC_W'(r);
        b_pick_id    = b_pick_id | rec_id_q[r];
        b_pick_resp  = sw_axi_resp_e'(b_pick_resp | rec_resp_q[r]);
        b_pick_trace = b_pick_trace | rec_trace_q[r];
        b_pick_idunq = b_pick_idunq | rec_idunq_q[r];
      end
    end
  end

  logic                        b_valid_q;
  logic         [AXI_ID_W-1:0] b_id_q;
  sw_axi_resp_e                b_resp_q;
  logic                        b_trace_q;
  logic                        b_idunq_q;

  assign b_handshake = b_valid_q && s_axi_bready_i;
  assign b_load      = !b_valid_q || s_axi_bready_i;
  assign b_take      = b_load && b_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q  <= 1'b0;
      b_record_q <= '0;
      b_above_q  <= '1;
      b_id_q     <= '0;
      b_resp_q   <= RESP_OKAY;
      b_trace_q  <= 1'b0;
      b_idunq_q  <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= b_found;
      if (b_found) begin
        b_record_q <= b_pick;
        b_above_q  <= ~(b_grant | (b_grant - WR_RECORDS'(1)));
        b_id_q     <= b_pick_id;
        b_resp_q   <= b_pick_resp;
        b_trace_q  <= b_pick_trace;
        b_idunq_q  <= b_pick_idunq;
      end
    end
  end

  assign s_axi_bvalid_o = b_valid_q;
  assign s_axi_bid_o    = b_id_q;
  assign s_axi_bresp_o  = b_resp_q;
  assign s_axi_btrace_o = b_trace_q;
  assign s_axi_bidunq_o = b_idunq_q;

  assign done_valid_o   = b_handshake;
  assign done_record_o  = b_record_q;

  // --------------------------------------------------------------------------
  // Pool counts and error report
  // --------------------------------------------------------------------------
  logic        [4:0] records_used_q;
  logic        [5:0] tags_used_q;
  sw_axi_err_t       err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_used_q <= '0;
      tags_used_q    <= '0;
      err_q          <= '0;
    end else begin
      records_used_q <= records_used_q + 5'(alloc_valid_i) - 5'(b_handshake);
      tags_used_q    <= tags_used_q + 6'(issue_valid_i) - 6'(answer_valid);
      err_q.valid    <= unmatched;
      err_q.kind     <= ERR_UNMATCHED;
      err_q.write    <= 1'b1;
      err_q.id       <= AXI_ID_W'(check_tag_q);
      err_q.addr     <= AXI_ADDR_W'(check_node_q);
    end
  end

  assign records_used_o = records_used_q;
  assign tags_used_o    = tags_used_q;
  assign err_rsp_o      = err_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_b_hold, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o,
                                                                  s_axi_btrace_o, s_axi_bidunq_o})
  `SW_ASSERT(a_tag_alloc_free, issue_valid_i |-> tag_avail_o && !tag_busy_q[tag_first_free])
  `SW_ASSERT(a_record_alloc_free, alloc_valid_i |-> !rec_valid_q[alloc_record_i])
  `SW_ASSERT(a_issue_live_record,
             issue_valid_i |-> rec_valid_q[issue_record_i] && !rec_issued_q[issue_record_i])
  `SW_ASSERT(a_local_live_record,
             local_done_i |-> rec_valid_q[local_record_i] && !rec_fabric_q[local_record_i])
  `SW_ASSERT(a_answer_live_record,
             answer_valid |-> rec_valid_q[answer_record] && (rec_pending_q[answer_record] != '0))
  `SW_ASSERT(a_b_settled, s_axi_bvalid_o |-> rec_valid_q[b_record_q] && rec_settled[b_record_q])
  `SW_ASSERT(a_counts, (int'(records_used_q) == $countones(rec_valid_q)
             ) && (int'(tags_used_q) == $countones(tag_busy_q)))

  `SW_ASSERT(a_issue_fabric_record, issue_valid_i |-> rec_fabric_q[issue_record_i])
  `SW_ASSERT(a_alloc_first_free,
             alloc_valid_i |-> rec_free_any_o && (alloc_record_i == rec_first_free))

`ifndef SYNTHESIS
  // Per record, the parts in flight are its busy tags, and a record with a
  // busy tag is live and gives no B
  for (genvar r = 0; r < WR_RECORDS; r++) begin : g_rec_check
    logic [WR_TAGS-1:0] owned;

    for (genvar t = 0; t < WR_TAGS; t++) begin : g_owned
      assign owned[t] = tag_busy_q[t] && (tag_record_q[t] == REC_W'(r));
    end

    `SW_ASSERT(a_pending_tags, 32'(rec_pending_q[r]) == $countones(owned))
    `SW_ASSERT(a_tags_live_record, |owned |-> rec_valid_q[r])
    `SW_ASSERT(a_b_tags_free, s_axi_bvalid_o && (b_record_q == REC_W'(r)) |-> !(|owned))
  end
`endif

  // One response packet at a time, and the record of a packet whose last
  // beat is still to come holds later writes
  `SW_ASSERT(a_tail_one_packet, answer_valid |-> !tail_wait_q)
  `SW_ASSERT(a_tail_in_packet, tail_wait_q |-> rsp_in_packet_q)
  `SW_ASSERT(a_tail_holds_record, tail_wait_q |-> rec_busy_o[tail_record_q])

  // A matched response comes from the node its part was sent to
  `SW_ASSERT(a_rsp_node, answer_valid |-> (check_node_q == rec_node_q[answer_record]))

  // A response that no outstanding part expects means a fault upstream, and
  // it is dropped. A test of the drop path turns this check off.
  `SW_ASSERT(a_rsp_matched, check_valid_q |-> matched)

  // A one-beat response is counted and touches no tag or record
  `SW_ASSERT(a_runt_dropped, rsp_head && rsp_beat_i.last |=> unmatched && !answer_valid)

  // Per-ID order of B: no older record of the same ID may still be valid
`ifndef SYNTHESIS
  int unsigned seq_next_q;
  int unsigned rec_seq_q  [WR_RECORDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_next_q <= 0;
    end else if (alloc_valid_i) begin
      seq_next_q                <= seq_next_q + 1;
      rec_seq_q[alloc_record_i] <= seq_next_q;
    end
  end

  function automatic logic older_same_id(logic [REC_W-1:0] record);
    for (int r = 0; r < WR_RECORDS; r++) begin
      if (rec_valid_q[r] && REC_W'(r) != record && rec_id_q[r] == rec_id_q[record] &&
          rec_seq_q[r] < rec_seq_q[record]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  `SW_ASSERT(a_b_in_order, b_handshake |-> !older_same_id(b_record_q))
`endif

endmodule
