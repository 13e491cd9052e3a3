// ============================================================================
// fv_axi_wr_pool.sv : write record and tag pool proof harness
// ============================================================================

module fv_axi_wr_pool
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned WR_RECORDS = 2,
    parameter  int unsigned WR_TAGS    = 3,
    localparam int unsigned REC_W      = (WR_RECORDS > 1) ? $clog2(WR_RECORDS) : 1,
    localparam int unsigned PAGE_W     = AXI_ADDR_W - PAGE_LSB
) (
    input logic                        clk_i,
    input logic                        s_axi_bready_i,
    input logic                        alloc_valid_i,
    input logic         [   REC_W-1:0] alloc_record_i,
    input logic         [AXI_ID_W-1:0] alloc_id_i,
    input logic                        alloc_idunq_i,
    input logic                        alloc_trace_i,
    input sw_coord_t                   alloc_node_i,
    input logic         [  PAGE_W-1:0] alloc_page_i,
    input logic                        alloc_modifiable_i,
    input logic                        alloc_local_i,
    input sw_axi_resp_e                alloc_resp_i,
    input logic                        issue_valid_i,
    input logic         [   REC_W-1:0] issue_record_i,
    input logic                        issue_final_i,
    input logic                        local_done_i,
    input logic         [   REC_W-1:0] local_record_i,
    input logic                        rsp_valid_i,
    input logic         [   TAG_W-1:0] rsp_tag_i,
    input sw_axi_resp_e                rsp_resp_i,
    input logic                        rsp_trace_i
);

  localparam int unsigned TAG_SEL_W = (WR_TAGS > 1) ? $clog2(WR_TAGS) : 1;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Response stream from the fabric
  // --------------------------------------------------------------------------
  // Every part gets one two-beat response packet naming its tag. Packets of
  // different tags come in any order, each one whole.
  logic            [  WR_TAGS-1:0] owed_q;
  logic                            pkt_active_q;
  logic            [TAG_SEL_W-1:0] rsp_tag;
  sw_axi_rsp_hdr_t                 rsp_hdr;
  sw_axi_beat_t                    rsp_beat;

  assign rsp_tag = rsp_tag_i[TAG_SEL_W-1:0];

  always_comb begin
    rsp_hdr            = '0;
    rsp_hdr.kind       = KIND_WR_RSP;
    rsp_hdr.tag        = rsp_tag_i;
    rsp_hdr.resp[0]    = rsp_resp_i;
    rsp_hdr.trace[0]   = rsp_trace_i;

    rsp_beat           = '0;
    rsp_beat.msg_class = CLASS_RSP;
    rsp_beat.data      = pkt_active_q ? '0 : AXI_DATA_W'(rsp_hdr);
    rsp_beat.last      = pkt_active_q;
  end

  // --------------------------------------------------------------------------
  // Unit under proof and the order chain that feeds it
  // --------------------------------------------------------------------------
  logic                                       bvalid;
  logic        [  AXI_ID_W-1:0]               bid;
  logic        [           1:0]               bresp;
  logic                                       btrace;
  logic                                       bidunq;
  logic                                       rec_free_any;
  logic        [     REC_W-1:0]               rec_free_index;
  logic        [WR_RECORDS-1:0]               rec_busy;
  logic        [WR_RECORDS-1:0]               rec_modifiable;
  logic        [WR_RECORDS-1:0][AXI_ID_W-1:0] rec_id;
  sw_coord_t   [WR_RECORDS-1:0]               rec_node;
  logic        [WR_RECORDS-1:0][  PAGE_W-1:0] rec_page;
  logic        [WR_RECORDS-1:0]               rec_idle;
  logic                                       tag_avail;
  logic        [     TAG_W-1:0]               tag_index;
  logic        [WR_RECORDS-1:0]               waiting;
  logic                                       done_valid;
  logic        [     REC_W-1:0]               done_record;
  sw_axi_err_t                                err_rsp;
  logic        [           4:0]               records_used;
  logic        [           5:0]               tags_used;

  sw_axi_wr_ret #(
      .WR_RECORDS(WR_RECORDS),
      .WR_TAGS   (WR_TAGS)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axi_bvalid_o    (bvalid),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_bid_o       (bid),
      .s_axi_bresp_o     (bresp),
      .s_axi_btrace_o    (btrace),
      .s_axi_bidunq_o    (bidunq),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_record_i    (alloc_record_i),
      .alloc_id_i        (alloc_id_i),
      .alloc_idunq_i     (alloc_idunq_i),
      .alloc_trace_i     (alloc_trace_i),
      .alloc_node_i      (alloc_node_i),
      .alloc_page_i      (alloc_page_i),
      .alloc_modifiable_i(alloc_modifiable_i),
      .alloc_local_i     (alloc_local_i),
      .alloc_resp_i      (alloc_resp_i),
      .rec_free_any_o    (rec_free_any),
      .rec_free_index_o  (rec_free_index),
      .rec_busy_o        (rec_busy),
      .rec_modifiable_o  (rec_modifiable),
      .rec_id_o          (rec_id),
      .rec_node_o        (rec_node),
      .rec_page_o        (rec_page),
      .rec_idle_o        (rec_idle),
      .tag_avail_o       (tag_avail),
      .tag_index_o       (tag_index),
      .issue_valid_i     (issue_valid_i),
      .issue_record_i    (issue_record_i),
      .issue_final_i     (issue_final_i),
      .local_done_i      (local_done_i),
      .local_record_i    (local_record_i),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_beat_i        (rsp_beat),
      .waiting_i         (waiting),
      .done_valid_o      (done_valid),
      .done_record_o     (done_record),
      .err_rsp_o         (err_rsp),
      .records_used_o    (records_used),
      .tags_used_o       (tags_used)
  );

  sw_axi_order_chain #(
      .NUM_RECORDS(WR_RECORDS),
      .ID_W       (AXI_ID_W)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_record_i(alloc_record_i),
      .alloc_id_i    (alloc_id_i),
      .done_valid_i  (done_valid),
      .done_record_i (done_record),
      .waiting_o     (waiting)
  );

  // --------------------------------------------------------------------------
  // Reference pools
  // --------------------------------------------------------------------------
  // Live records and tags as allocated and freed, the record of each tag,
  // whether a record is local and whether its last part or local drain
  // has been seen. A header taken by the unit is checked one cycle later.
  logic [WR_RECORDS-1:0]            live_rec_q;
  logic [WR_RECORDS-1:0]            local_q;
  logic [WR_RECORDS-1:0]            final_q;
  logic [   WR_TAGS-1:0]            live_tag_q;
  logic [   WR_TAGS-1:0][REC_W-1:0] owner_q;
  logic                             checking_q;
  logic [ TAG_SEL_W-1:0]            checking_tag_q;
  logic [ TAG_SEL_W-1:0]            new_tag;
  logic                             tag_freed;
  logic [ TAG_SEL_W-1:0]            freed_tag;

  assign new_tag   = tag_index[TAG_SEL_W-1:0];
  assign tag_freed = dut.answer_valid;
  assign freed_tag = dut.check_tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      pkt_active_q <= 1'b0;
      checking_q   <= 1'b0;
      live_rec_q   <= '0;
      live_tag_q   <= '0;
    end else begin
      checking_q <= rsp_valid_i && !pkt_active_q;
      if (rsp_valid_i && !pkt_active_q) begin
        owed_q[rsp_tag] <= 1'b0;
        pkt_active_q    <= 1'b1;
        checking_tag_q  <= rsp_tag;
      end else if (rsp_valid_i) begin
        pkt_active_q <= 1'b0;
      end

      if (done_valid) begin
        live_rec_q[done_record] <= 1'b0;
      end
      if (alloc_valid_i) begin
        live_rec_q[alloc_record_i] <= 1'b1;
        local_q[alloc_record_i]    <= alloc_local_i;
        final_q[alloc_record_i]    <= 1'b0;
      end
      if (issue_valid_i && issue_final_i) begin
        final_q[issue_record_i] <= 1'b1;
      end
      if (local_done_i) begin
        final_q[local_record_i] <= 1'b1;
      end

      if (tag_freed) begin
        live_tag_q[freed_tag] <= 1'b0;
      end
      if (issue_valid_i) begin
        live_tag_q[new_tag] <= 1'b1;
        owner_q[new_tag]    <= issue_record_i;
        owed_q[new_tag]     <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write requester, staging and fabric
  // --------------------------------------------------------------------------
  // The requester takes the first free record. Staging sends the parts of a
  // fabric record on a free tag until its final part, and drains a local
  // record once.
  always_comb begin
    if (!rst_ni) begin
      assume (!alloc_valid_i && !issue_valid_i && !local_done_i && !rsp_valid_i);
    end else begin
      if (alloc_valid_i) begin
        assume (rec_free_any && (alloc_record_i == rec_free_index));
      end
      if (issue_valid_i) begin
        assume (tag_avail);
        assume (32'(issue_record_i) < WR_RECORDS);
        assume (live_rec_q[issue_record_i] && !local_q[issue_record_i]);
        assume (!final_q[issue_record_i]);
      end
      if (local_done_i) begin
        assume (32'(local_record_i) < WR_RECORDS);
        assume (live_rec_q[local_record_i] && local_q[local_record_i]);
        assume (!final_q[local_record_i]);
      end
      if (rsp_valid_i && !pkt_active_q) begin
        assume (32'(rsp_tag_i) < WR_TAGS);
        assume (owed_q[rsp_tag]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // Busy flags are the live sets and the counts their sizes
      assert (dut.rec_valid_q == live_rec_q);
      assert (dut.tag_busy_q == live_tag_q);
      assert (32'(records_used) == $countones(live_rec_q));
      assert (32'(tags_used) == $countones(live_tag_q));

      // No double allocation
      if (alloc_valid_i) begin
        assert (!live_rec_q[alloc_record_i]);
      end
      if (issue_valid_i) begin
        assert (32'(tag_index) < WR_TAGS);
        assert (!live_tag_q[new_tag]);
      end

      // Freed exactly once, and a record only after its final part and
      // the responses of all of its tags
      if (done_valid) begin
        assert (32'(done_record) < WR_RECORDS);
        assert (live_rec_q[done_record]);
        assert (final_q[done_record]);
        for (int t = 0; t < WR_TAGS; t++) begin
          assert (!(live_tag_q[t] && (owner_q[t] == done_record)));
        end
      end
      if (tag_freed) begin
        assert (live_tag_q[freed_tag]);
        assert (checking_q && (freed_tag == checking_tag_q));
      end

      // Every busy tag names its own live record
      for (int t = 0; t < WR_TAGS; t++) begin
        if (live_tag_q[t]) begin
          assert (32'(owner_q[t]) < WR_RECORDS);
          assert (dut.tag_record_q[t] == owner_q[t]);
          assert (live_rec_q[owner_q[t]]);
        end
      end

      // A tag stays busy while its response is owed or being checked, so a
      // freed tag never takes a later response, and every response is taken
      for (int t = 0; t < WR_TAGS; t++) begin
        if (owed_q[t]) begin
          assert (live_tag_q[t]);
        end
      end
      if (checking_q) begin
        assert (tag_freed);
      end
      assert (!err_rsp.valid);
    end
  end

  // --------------------------------------------------------------------------
  // Induction strengthening
  // --------------------------------------------------------------------------
  // The response capture follows the packet stream, each live record counts
  // its tags in flight and keeps its kind and final flag, and a record has
  // its B flag only while its B is offered.
  logic [WR_RECORDS-1:0][WR_TAGS-1:0] owned;

  always_comb begin
    for (int r = 0; r < WR_RECORDS; r++) begin
      for (int t = 0; t < WR_TAGS; t++) begin
        owned[r][t] = live_tag_q[t] && (owner_q[t] == REC_W'(r));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (dut.rsp_in_packet_q == pkt_active_q);
      assert (dut.check_valid_q == checking_q);
      if (checking_q) begin
        assert (dut.check_tag_q == TAG_W'(checking_tag_q));
        assert (dut.check_kind_q == KIND_WR_RSP);
        assert (dut.check_len_q == '0);
        assert (live_tag_q[checking_tag_q] && !owed_q[checking_tag_q]);
      end
      for (int t = 0; t < WR_TAGS; t++) begin
        if (live_tag_q[t] && !owed_q[t]) begin
          assert (checking_q && (checking_tag_q == TAG_SEL_W'(t)));
        end
      end
      if (dut.b_valid_q) begin
        assert (32'(dut.b_record_q) < WR_RECORDS);
        assert (live_rec_q[dut.b_record_q] && final_q[dut.b_record_q]);
        assert (dut.rec_pending_q[dut.b_record_q] == '0);
      end
      for (int r = 0; r < WR_RECORDS; r++) begin
        if (live_rec_q[r]) begin
          assert (32'(dut.rec_pending_q[r]) == $countones(owned[r]));
          assert (dut.rec_issued_q[r] == final_q[r]);
          assert (dut.rec_fabric_q[r] == !local_q[r]);
          assert (dut.rec_b_sent_q[r] == (dut.b_valid_q && (dut.b_record_q == REC_W'(r))));
        end
      end
    end
  end

endmodule
