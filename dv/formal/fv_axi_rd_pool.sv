// ============================================================================
// fv_axi_rd_pool.sv : read record and tag pool proof harness
// ============================================================================

module fv_axi_rd_pool
  import sw_pkg::*;
  import sw_axi_pkg::*;
  import sw_axi_rd_pkg::*;
#(
    parameter int unsigned RD_RECORDS = 2,
    parameter int unsigned RD_TAGS    = 3,
    parameter bit          WITH_RET   = 1'b0
) (
    input logic                                     clk_i,
    input logic                                     rec_alloc_valid_i,
    input logic                 [    REC_IDX_W-1:0] rec_alloc_index_i,
    input sw_axi_rd_rec_t                           rec_alloc_i,
    input sw_axi_rd_part_t                          part_i,
    input logic                                     rsp_valid_i,
    input logic                 [        TAG_W-1:0] rsp_tag_i,
    input sw_axi_resp_e         [RD_PART_BEATS-1:0] rsp_resp_i,
    input logic                 [RD_PART_BEATS-1:0] rsp_trace_i,
    input logic                                     s_axi_rready_i,
    input sw_axi_rd_hdr_event_t                     any_hdr_i,
    input logic                                     any_beat_valid_i,
    input logic                 [        TAG_W-1:0] any_beat_tag_i,
    input logic                                     any_tail_valid_i,
    input logic                                     any_tag_free_valid_i,
    input logic                 [        TAG_W-1:0] any_tag_free_i,
    input logic                                     any_rec_free_valid_i,
    input logic                 [    REC_IDX_W-1:0] any_rec_free_i
);

  localparam int unsigned REC_SEL_W = $clog2(RD_RECORDS);
  localparam int unsigned TAG_SEL_W = $clog2(RD_TAGS);
  localparam int unsigned LEFT_W = AXI_LEN_W + 1;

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
  // Every sub-read gets one response packet: a header beat naming its tag
  // and length, then one data beat per beat of the sub-read. Packets of
  // different tags come in any order, each one whole.
  logic            [  RD_TAGS-1:0]                 owed_q;
  logic            [  RD_TAGS-1:0][PART_LEN_W-1:0] owed_len_q;
  logic                                            pkt_active_q;
  logic            [TAG_SEL_W-1:0]                 pkt_tag_q;
  logic            [   BEAT_W-1:0]                 pkt_left_q;
  logic            [  RD_TAGS-1:0]                 arriving;
  logic            [TAG_SEL_W-1:0]                 rsp_tag;
  sw_axi_rsp_hdr_t                                 rsp_hdr;
  sw_axi_beat_t                                    rsp_beat;

  assign rsp_tag = rsp_tag_i[TAG_SEL_W-1:0];

  always_comb begin
    rsp_hdr            = '0;
    rsp_hdr.kind       = KIND_RD_RSP;
    rsp_hdr.tag        = rsp_tag_i;
    rsp_hdr.len        = owed_len_q[rsp_tag];
    rsp_hdr.resp       = rsp_resp_i;
    rsp_hdr.trace      = rsp_trace_i;

    rsp_beat           = '0;
    rsp_beat.msg_class = CLASS_RSP;
    rsp_beat.data      = pkt_active_q ? '0 : AXI_DATA_W'(rsp_hdr);
    rsp_beat.last      = pkt_active_q && (pkt_left_q == BEAT_W'(1));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      pkt_active_q <= 1'b0;
    end else begin
      if (part_i.valid) begin
        owed_q[part_i.tag[TAG_SEL_W-1:0]]     <= 1'b1;
        owed_len_q[part_i.tag[TAG_SEL_W-1:0]] <= part_i.len;
      end
      if (rsp_valid_i && !pkt_active_q) begin
        owed_q[rsp_tag] <= 1'b0;
        pkt_active_q    <= 1'b1;
        pkt_tag_q       <= rsp_tag;
        pkt_left_q      <= BEAT_W'(owed_len_q[rsp_tag]) + BEAT_W'(1);
      end else if (rsp_valid_i) begin
        pkt_left_q <= pkt_left_q - BEAT_W'(1);
        if (pkt_left_q == BEAT_W'(1)) begin
          pkt_active_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < RD_TAGS; t++) begin
      arriving[t] = pkt_active_q && (pkt_tag_q == TAG_SEL_W'(t));
    end
  end

  // --------------------------------------------------------------------------
  // Units under proof, wired as in the read path
  // --------------------------------------------------------------------------
  sw_axi_rd_hdr_event_t                                     hdr_event;
  logic                                                     beat_valid;
  logic                 [     TAG_W-1:0]                    beat_tag;
  logic                                                     tail_valid;
  logic                 [     TAG_W-1:0]                    tail_tag;
  logic                                                     taken_valid;
  logic                 [ REC_IDX_W-1:0]                    taken_rec;
  logic                                                     tag_free_valid;
  logic                 [     TAG_W-1:0]                    tag_free;
  logic                                                     rec_free_valid;
  logic                 [ REC_IDX_W-1:0]                    rec_free;
  logic                 [RD_RECORDS-1:0]                    rec_busy;
  sw_axi_rd_rec_t       [RD_RECORDS-1:0]                    rec;
  logic                 [RD_RECORDS-1:0]                    rec_open;
  logic                 [RD_RECORDS-1:0]                    rec_ready;
  logic                 [RD_RECORDS-1:0]                    waiting;
  logic                 [   RD_TAGS-1:0]                    tag_busy;
  logic                 [   RD_TAGS-1:0]                    tag_seen;
  logic                 [   RD_TAGS-1:0][    REC_IDX_W-1:0] tag_rec;
  logic                 [   RD_TAGS-1:0][   PART_IDX_W-1:0] tag_seq;
  logic                 [   RD_TAGS-1:0][   PART_LEN_W-1:0] tag_len;
  logic                 [   RD_TAGS-1:0][       BEAT_W-1:0] tag_count;
  sw_axi_resp_e         [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_resp;
  logic                 [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_trace;
  logic                 [           4:0]                    records_used;
  logic                 [           5:0]                    tags_used;
  logic                                                     rvalid;
  logic                 [  AXI_ID_W-1:0]                    rid;
  logic                 [AXI_DATA_W-1:0]                    rdata;
  logic                 [           1:0]                    rresp;
  logic                                                     rlast;
  logic                                                     rtrace;
  logic                                                     ridunq;
  sw_axi_err_t                                              err_rsp;

  sw_axi_rd_table #(
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rec_alloc_valid_i(rec_alloc_valid_i),
      .rec_alloc_index_i(rec_alloc_index_i),
      .rec_alloc_i      (rec_alloc_i),
      .part_i           (part_i),
      .hdr_i            (hdr_event),
      .beat_valid_i     (beat_valid),
      .beat_tag_i       (beat_tag),
      .tail_valid_i     (tail_valid),
      .tail_tag_i       (tail_tag),
      .taken_valid_i    (taken_valid),
      .taken_rec_i      (taken_rec),
      .tag_free_valid_i (tag_free_valid),
      .tag_free_i       (tag_free),
      .rec_free_valid_i (rec_free_valid),
      .rec_free_i       (rec_free),
      .rec_busy_o       (rec_busy),
      .rec_o            (rec),
      .rec_open_o       (rec_open),
      .rec_ready_o      (rec_ready),
      .tag_busy_o       (tag_busy),
      .tag_seen_o       (tag_seen),
      .tag_rec_o        (tag_rec),
      .tag_seq_o        (tag_seq),
      .tag_len_o        (tag_len),
      .tag_count_o      (tag_count),
      .tag_resp_o       (tag_resp),
      .tag_trace_o      (tag_trace),
      .records_used_o   (records_used),
      .tags_used_o      (tags_used)
  );

  // The table's events come from the read return and the order chain, or,
  // for the table alone, from free inputs held to the return's guarantees.
  if (WITH_RET) begin : g_ret
    sw_axi_order_chain #(
        .NUM_RECORDS(RD_RECORDS),
        .ID_W       (AXI_ID_W)
    ) u_chain (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_valid_i (rec_alloc_valid_i),
        .alloc_record_i(REC_SEL_W'(rec_alloc_index_i)),
        .alloc_id_i    (rec_alloc_i.id),
        .done_valid_i  (rec_free_valid),
        .done_record_i (REC_SEL_W'(rec_free)),
        .waiting_o     (waiting)
    );

    sw_axi_rd_ret #(
        .RD_RECORDS(RD_RECORDS),
        .RD_TAGS   (RD_TAGS)
    ) u_ret (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rsp_valid_i     (rsp_valid_i),
        .rsp_beat_i      (rsp_beat),
        .rec_i           (rec),
        .rec_ready_i     (rec_ready),
        .waiting_i       (waiting),
        .tag_busy_i      (tag_busy),
        .tag_seen_i      (tag_seen),
        .tag_rec_i       (tag_rec),
        .tag_seq_i       (tag_seq),
        .tag_len_i       (tag_len),
        .tag_count_i     (tag_count),
        .tag_resp_i      (tag_resp),
        .tag_trace_i     (tag_trace),
        .hdr_o           (hdr_event),
        .beat_valid_o    (beat_valid),
        .beat_tag_o      (beat_tag),
        .tail_valid_o    (tail_valid),
        .tail_tag_o      (tail_tag),
        .taken_valid_o   (taken_valid),
        .taken_rec_o     (taken_rec),
        .tag_free_valid_o(tag_free_valid),
        .tag_free_o      (tag_free),
        .rec_free_valid_o(rec_free_valid),
        .rec_free_o      (rec_free),
        .s_axi_rvalid_o  (rvalid),
        .s_axi_rready_i  (s_axi_rready_i),
        .s_axi_rid_o     (rid),
        .s_axi_rdata_o   (rdata),
        .s_axi_rresp_o   (rresp),
        .s_axi_rlast_o   (rlast),
        .s_axi_rtrace_o  (rtrace),
        .s_axi_ridunq_o  (ridunq),
        .err_rsp_o       (err_rsp)
    );
  end else begin : g_free_events
    assign hdr_event      = any_hdr_i;
    assign beat_valid     = any_beat_valid_i;
    assign beat_tag       = any_beat_tag_i;
    assign tail_valid     = any_tail_valid_i;
    assign tail_tag       = any_beat_tag_i;
    assign taken_valid    = 1'b0;
    assign taken_rec      = '0;
    assign tag_free_valid = any_tag_free_valid_i;
    assign tag_free       = any_tag_free_i;
    assign rec_free_valid = any_rec_free_valid_i;
    assign rec_free       = any_rec_free_i;
    assign err_rsp        = '0;
  end

  // --------------------------------------------------------------------------
  // Reference pools
  // --------------------------------------------------------------------------
  // Live records and tags as allocated and freed, the record of each tag,
  // and per record the parts sent and the beats not yet given to a part.
  logic [RD_RECORDS-1:0]                 live_rec_q;
  logic [RD_RECORDS-1:0]                 cutting_q;
  logic [RD_RECORDS-1:0][PART_IDX_W-1:0] parts_q;
  logic [RD_RECORDS-1:0][    LEFT_W-1:0] left_q;
  logic [   RD_TAGS-1:0]                 live_tag_q;
  logic [   RD_TAGS-1:0][ REC_SEL_W-1:0] owner_q;
  logic [ REC_SEL_W-1:0]                 alloc_rec;
  logic [ REC_SEL_W-1:0]                 part_rec;
  logic [ TAG_SEL_W-1:0]                 part_tag;
  logic [ REC_SEL_W-1:0]                 free_rec;
  logic [ TAG_SEL_W-1:0]                 free_tag;
  logic [    LEFT_W-1:0]                 part_beats;

  assign alloc_rec  = rec_alloc_index_i[REC_SEL_W-1:0];
  assign part_rec   = part_i.rec[REC_SEL_W-1:0];
  assign part_tag   = part_i.tag[TAG_SEL_W-1:0];
  assign free_rec   = rec_free[REC_SEL_W-1:0];
  assign free_tag   = tag_free[TAG_SEL_W-1:0];
  assign part_beats = LEFT_W'(part_i.len) + LEFT_W'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_rec_q <= '0;
      cutting_q  <= '0;
      live_tag_q <= '0;
    end else begin
      if (rec_free_valid) begin
        live_rec_q[free_rec] <= 1'b0;
      end
      if (rec_alloc_valid_i) begin
        live_rec_q[alloc_rec] <= 1'b1;
        cutting_q[alloc_rec]  <= !rec_alloc_i.local_err;
        parts_q[alloc_rec]    <= '0;
        left_q[alloc_rec]     <= LEFT_W'(rec_alloc_i.len) + LEFT_W'(1);
      end
      if (part_i.valid) begin
        parts_q[part_rec] <= parts_q[part_rec] + PART_IDX_W'(1);
        left_q[part_rec]  <= left_q[part_rec] - part_beats;
        if (part_i.last) begin
          cutting_q[part_rec] <= 1'b0;
        end
      end
      if (tag_free_valid) begin
        live_tag_q[free_tag] <= 1'b0;
      end
      if (part_i.valid) begin
        live_tag_q[part_tag] <= 1'b1;
        owner_q[part_tag]    <= part_rec;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read requester and fabric
  // --------------------------------------------------------------------------
  // The requester takes a free record and a free tag, sends the parts of a
  // record in order until the last, and gives them the record's beats.
  always_comb begin
    if (!rst_ni) begin
      assume (!rec_alloc_valid_i && !part_i.valid && !rsp_valid_i);
    end else begin
      if (rec_alloc_valid_i) begin
        assume (32'(rec_alloc_index_i) < RD_RECORDS);
        assume (!rec_busy[alloc_rec]);
      end
      if (part_i.valid) begin
        assume (32'(part_i.tag) < RD_TAGS);
        assume (!tag_busy[part_tag]);
        assume (32'(part_i.rec) < RD_RECORDS);
        assume (cutting_q[part_rec]);
        assume (part_i.seq == parts_q[part_rec]);
        assume (32'(part_i.seq) < RD_MAX_PARTS);
        assume (32'(part_i.len) < RD_PART_BEATS);
        assume (part_beats <= left_q[part_rec]);
        assume (part_i.last == (part_beats == left_q[part_rec]));
      end
      if (rsp_valid_i && !pkt_active_q) begin
        assume (32'(rsp_tag_i) < RD_TAGS);
        assume (owed_q[rsp_tag]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read return, for the table alone
  // --------------------------------------------------------------------------
  // A header takes a busy tag that has none yet, data beats follow it up to
  // the sub-read's length with the tail on the last, a tag is freed once its
  // data is complete, and a record once it is answered and has no other busy
  // tag. The table's own assertions check each of these on the real return.
  logic [TAG_SEL_W-1:0] any_hdr_tag;
  logic [TAG_SEL_W-1:0] any_beat_tag;
  logic [TAG_SEL_W-1:0] any_free_tag;
  logic [REC_SEL_W-1:0] any_free_rec;

  assign any_hdr_tag  = any_hdr_i.tag[TAG_SEL_W-1:0];
  assign any_beat_tag = any_beat_tag_i[TAG_SEL_W-1:0];
  assign any_free_tag = any_tag_free_i[TAG_SEL_W-1:0];
  assign any_free_rec = any_rec_free_i[REC_SEL_W-1:0];

  always_comb begin
    if (!WITH_RET) begin
      if (!rst_ni) begin
        assume (!any_hdr_i.valid && !any_beat_valid_i && !any_tail_valid_i);
        assume (!any_tag_free_valid_i && !any_rec_free_valid_i);
      end else begin
        if (any_hdr_i.valid) begin
          assume (32'(any_hdr_i.tag) < RD_TAGS);
          assume (tag_busy[any_hdr_tag] && !tag_seen[any_hdr_tag]);
        end
        if (any_beat_valid_i) begin
          assume (32'(any_beat_tag_i) < RD_TAGS);
          assume (tag_busy[any_beat_tag] && tag_seen[any_beat_tag]);
          assume (tag_count[any_beat_tag] <= BEAT_W'(tag_len[any_beat_tag]));
        end
        assume (any_tail_valid_i == (any_beat_valid_i &&
                (tag_count[any_beat_tag] == BEAT_W'(tag_len[any_beat_tag]))));
        if (any_tag_free_valid_i) begin
          assume (32'(any_tag_free_i) < RD_TAGS);
          assume (tag_busy[any_free_tag] && tag_seen[any_free_tag]);
          assume (tag_count[any_free_tag] == BEAT_W'(tag_len[any_free_tag]) + BEAT_W'(1));
        end
        if (any_rec_free_valid_i) begin
          assume (32'(any_rec_free_i) < RD_RECORDS);
          assume (rec_busy[any_free_rec]);
          assume (u_table.rec_cut_done_q[any_free_rec]);
          assume (u_table.rec_sent_q[any_free_rec] == u_table.rec_answered_q[any_free_rec]);
          for (int t = 0; t < RD_TAGS; t++) begin
            if (tag_busy[t] && (tag_rec[t] == any_rec_free_i)) begin
              assume (any_tag_free_valid_i && (any_free_tag == TAG_SEL_W'(t)));
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // Busy flags are the live sets and the counts their sizes
      assert (rec_busy == live_rec_q);
      assert (tag_busy == live_tag_q);
      assert (32'(records_used) == $countones(live_rec_q));
      assert (32'(tags_used) == $countones(live_tag_q));

      // No double allocation
      if (rec_alloc_valid_i) begin
        assert (!live_rec_q[alloc_rec]);
      end
      if (part_i.valid) begin
        assert (!live_tag_q[part_tag]);
      end

      // Freed exactly once, and a record only after all of its tags
      if (rec_free_valid) begin
        assert (32'(rec_free) < RD_RECORDS);
        assert (live_rec_q[free_rec]);
        assert (!cutting_q[free_rec]);
        for (int t = 0; t < RD_TAGS; t++) begin
          if (live_tag_q[t] && (owner_q[t] == free_rec)) begin
            assert (tag_free_valid && (free_tag == TAG_SEL_W'(t)));
          end
        end
      end
      if (tag_free_valid) begin
        assert (32'(tag_free) < RD_TAGS);
        assert (live_tag_q[free_tag]);
        assert (!WITH_RET || (!owed_q[free_tag] && !arriving[free_tag]));
      end

      // Every busy tag names its own live record
      for (int t = 0; t < RD_TAGS; t++) begin
        if (live_tag_q[t]) begin
          assert (tag_rec[t] == REC_IDX_W'(owner_q[t]));
          assert (live_rec_q[owner_q[t]]);
        end
      end

      // A tag stays busy while its response is owed or arriving, so a freed
      // tag never takes a later response, and every response is taken
      if (WITH_RET) begin
        for (int t = 0; t < RD_TAGS; t++) begin
          if (owed_q[t] || arriving[t]) begin
            assert (live_tag_q[t]);
          end
        end
        assert (!err_rsp.valid);
      end
      if (hdr_event.valid) begin
        assert (live_tag_q[hdr_event.tag[TAG_SEL_W-1:0]]);
      end
      if (beat_valid) begin
        assert (live_tag_q[beat_tag[TAG_SEL_W-1:0]]);
      end

      // A record is answered at most once per part
      if (tail_valid) begin
        assert (u_table.rec_sent_q[tag_rec[tail_tag[TAG_SEL_W-1:0]]]
                != u_table.rec_answered_q[tag_rec[tail_tag[TAG_SEL_W-1:0]]]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction strengthening
  // --------------------------------------------------------------------------
  // Per live record, the table's part counts follow the reference, and the
  // parts sent and not answered are the live tags still without their tail.
  logic [RD_RECORDS-1:0][RD_TAGS-1:0] untailed;

  always_comb begin
    for (int r = 0; r < RD_RECORDS; r++) begin
      for (int t = 0; t < RD_TAGS; t++) begin
        untailed[r][t] = live_tag_q[t] && (owner_q[t] == REC_SEL_W'(r)) &&
            (tag_count[t] <= BEAT_W'(tag_len[t]));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int t = 0; t < RD_TAGS; t++) begin
        if (live_tag_q[t]) begin
          assert (32'(owner_q[t]) < RD_RECORDS);
          assert (32'(tag_len[t]) < RD_PART_BEATS);
          assert (tag_count[t] <= BEAT_W'(tag_len[t]) + BEAT_W'(1));
          assert (tag_seen[t] || (tag_count[t] == '0));
          assert (tag_seq[t] < parts_q[owner_q[t]]);
        end
      end
      for (int r = 0; r < RD_RECORDS; r++) begin
        if (cutting_q[r]) begin
          assert (live_rec_q[r]);
        end
        if (live_rec_q[r]) begin
          assert (u_table.rec_sent_q[r] == parts_q[r]);
          assert (u_table.rec_cut_done_q[r] == !cutting_q[r]);
          assert (32'(u_table.rec_sent_q[r] - u_table.rec_answered_q[r]) == $countones(
              untailed[r]
          ));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read return strengthening
  // --------------------------------------------------------------------------
  // The beats between the buffer read and R are held in slots, oldest first:
  // the queue entries from the read pointer, then the beat of the read in
  // flight. A slot with tag_release frees its tag as it leaves on R, and a
  // slot with last frees its record.
  if (WITH_RET) begin : g_ret_check
    localparam int unsigned QUEUE_DEPTH = 3;
    localparam int unsigned SLOTS = QUEUE_DEPTH + 1;

    // Return and chain state
    logic                                  in_valid;
    logic                                  in_packet;
    logic                                  in_last;
    sw_axi_rsp_hdr_t                       in_header;
    logic                                  keep;
    logic                 [     TAG_W-1:0] cap_tag_index;
    logic                 [PART_LEN_W-1:0] cap_len;
    logic                 [    BEAT_W-1:0] cap_beat;
    logic                                  cur_valid;
    logic                 [ REC_IDX_W-1:0] cur_rec_index;
    logic                                  cur_local;
    logic                 [PART_IDX_W-1:0] cur_part;
    logic                 [    BEAT_W-1:0] cur_beat;
    logic                 [ AXI_LEN_W-1:0] cur_left;
    logic                                  next_valid;
    logic                 [ REC_IDX_W-1:0] next_rec_index;
    logic                 [           1:0] queue_count;
    logic                 [           1:0] queue_rd;
    logic                 [           1:0] queue_wr;
    sw_axi_rd_beat_info_t                  queue_info     [QUEUE_DEPTH];
    logic                 [RD_RECORDS-1:0] chain_live;

    assign in_valid       = g_ret.u_ret.in_valid_q;
    assign in_packet      = g_ret.u_ret.in_packet_q;
    assign in_last        = g_ret.u_ret.in_beat_q.last;
    assign in_header      = sw_axi_rsp_hdr_t'(g_ret.u_ret.in_beat_q.data);
    assign keep           = g_ret.u_ret.keep_q;
    assign cap_tag_index  = g_ret.u_ret.cap_tag_q;
    assign cap_len        = g_ret.u_ret.cap_len_q;
    assign cap_beat       = g_ret.u_ret.cap_beat_q;
    assign cur_valid      = g_ret.u_ret.cur_valid_q;
    assign cur_rec_index  = g_ret.u_ret.cur_rec_q;
    assign cur_local      = g_ret.u_ret.cur_local_q;
    assign cur_part       = g_ret.u_ret.cur_part_q;
    assign cur_beat       = g_ret.u_ret.cur_beat_q;
    assign cur_left       = g_ret.u_ret.cur_left_q;
    assign next_valid     = g_ret.u_ret.next_valid_q;
    assign next_rec_index = g_ret.u_ret.next_rec_q;
    assign queue_count    = g_ret.u_ret.queue_count_q;
    assign queue_rd       = g_ret.u_ret.queue_rd_q;
    assign queue_wr       = g_ret.u_ret.queue_wr_q;
    assign chain_live     = g_ret.u_chain.live_q;

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      assign queue_info[entry] = g_ret.u_ret.queue_info_q[entry];
    end

    // Slots, and the tags and records they free
    logic                 [     SLOTS-1:0]                slot_valid;
    sw_axi_rd_beat_info_t [     SLOTS-1:0]                slot;
    logic                 [     SLOTS-1:0]                slot_release;
    logic                 [     SLOTS-1:0]                slot_last;
    logic                 [     SLOTS-1:0][TAG_SEL_W-1:0] slot_tag;
    logic                 [     SLOTS-1:0][REC_SEL_W-1:0] slot_rec;
    logic                 [   RD_TAGS-1:0]                released;
    logic                 [RD_RECORDS-1:0]                finished;
    logic                 [RD_RECORDS-1:0]                in_slots;

    function automatic int unsigned queue_index(int unsigned position);
      return (position >= QUEUE_DEPTH) ? position - QUEUE_DEPTH : position;
    endfunction

    always_comb begin
      released = '0;
      finished = '0;
      in_slots = '0;

      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        slot_valid[k] = k < int'(queue_count);
        slot[k]       = queue_info[queue_index(int'(queue_rd)+k)];
      end
      slot_valid[QUEUE_DEPTH] = g_ret.u_ret.s1_valid_q;
      slot[QUEUE_DEPTH]       = g_ret.u_ret.s1_info_q;

      for (int k = 0; k < SLOTS; k++) begin
        slot_release[k] = slot_valid[k] && slot[k].tag_release;
        slot_last[k]    = slot_valid[k] && slot[k].last;
        slot_tag[k]     = slot[k].tag[TAG_SEL_W-1:0];
        slot_rec[k]     = slot[k].rec[REC_SEL_W-1:0];
        if (slot_release[k]) begin
          released[slot_tag[k]] = 1'b1;
        end
        if (slot_last[k]) begin
          finished[slot_rec[k]] = 1'b1;
        end
        if (slot_valid[k]) begin
          in_slots[slot_rec[k]] = 1'b1;
        end
      end
    end

    // Beats and parts held by live tags, per record and ahead of R
    logic        [ REC_SEL_W-1:0] cur_rec;
    logic        [ REC_SEL_W-1:0] next_rec;
    logic        [ TAG_SEL_W-1:0] head_tag;
    logic        [ TAG_SEL_W-1:0] cap_tag;
    logic                         head;
    logic        [   RD_TAGS-1:0] tag_full;
    logic        [RD_RECORDS-1:0] is_cur;
    logic        [RD_RECORDS-1:0] is_next;
    int unsigned                  held_beats  [RD_RECORDS];
    int unsigned                  held_parts  [RD_RECORDS];
    int unsigned                  ahead_beats;
    int unsigned                  ahead_parts;
    logic                         hit_found;
    logic        [ TAG_SEL_W-1:0] hit_tag;

    assign cur_rec  = cur_rec_index[REC_SEL_W-1:0];
    assign next_rec = next_rec_index[REC_SEL_W-1:0];
    assign head     = in_valid && !in_packet;
    assign head_tag = in_header.tag[TAG_SEL_W-1:0];
    assign cap_tag  = cap_tag_index[TAG_SEL_W-1:0];

    always_comb begin
      for (int t = 0; t < RD_TAGS; t++) begin
        tag_full[t] = tag_count[t] == BEAT_W'(tag_len[t]) + BEAT_W'(1);
      end
      for (int r = 0; r < RD_RECORDS; r++) begin
        is_cur[r]     = cur_valid && (cur_rec == REC_SEL_W'(r));
        is_next[r]    = next_valid && (next_rec == REC_SEL_W'(r));
        held_beats[r] = 0;
        held_parts[r] = 0;
        for (int t = 0; t < RD_TAGS; t++) begin
          if (live_tag_q[t] && (owner_q[t] == REC_SEL_W'(r))) begin
            held_beats[r] += int'(tag_len[t]) + 1;
            held_parts[r] += 1;
          end
        end
      end

      ahead_beats = 0;
      ahead_parts = 0;
      hit_found   = 1'b0;
      hit_tag     = '0;
      for (int t = 0; t < RD_TAGS; t++) begin
        if (live_tag_q[t] && (owner_q[t] == cur_rec) && (tag_seq[t] >= cur_part)) begin
          ahead_beats += int'(tag_len[t]) + 1;
          ahead_parts += 1;
        end
        if (live_tag_q[t] && (owner_q[t] == cur_rec) && (tag_seq[t] == cur_part)) begin
          hit_found = 1'b1;
          hit_tag   = TAG_SEL_W'(t);
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        // Order chain inputs as its own proof assumes them
        assert (chain_live == live_rec_q);
        if (rec_free_valid) begin
          assert (!waiting[free_rec]);
        end
        if (cur_valid) begin
          assert (!waiting[cur_rec]);
        end
        for (int r = 0; r < RD_RECORDS; r++) begin
          if (live_rec_q[r] && u_table.rec_taken_q[r]) begin
            assert (!waiting[r]);
          end
        end

        // A tag is owed, has its header in the input register, takes data,
        // or holds all of its data
        for (int t = 0; t < RD_TAGS; t++) begin
          if (owed_q[t]) begin
            assert (!tag_seen[t] && (tag_count[t] == '0));
            assert (owed_len_q[t] == tag_len[t]);
            assert (!arriving[t]);
            assert (!(head && (head_tag == TAG_SEL_W'(t))));
          end
          if (live_tag_q[t] && !tag_seen[t]) begin
            assert (tag_count[t] == '0);
            assert (owed_q[t] || (head && (head_tag == TAG_SEL_W'(t))));
          end
          if (live_tag_q[t] && tag_seen[t]) begin
            assert (tag_full[t] || (in_packet && (cap_tag == TAG_SEL_W'(t))));
          end
        end

        // Input register and capture against the fabric's packet
        if (head) begin
          assert (!in_last);
          assert (in_header.kind == KIND_RD_RSP);
          assert (32'(in_header.tag) < RD_TAGS);
          assert (live_tag_q[head_tag] && !tag_seen[head_tag]);
          assert (in_header.len == tag_len[head_tag]);
          assert (pkt_active_q && (pkt_tag_q == head_tag));
          assert (pkt_left_q == BEAT_W'(in_header.len) + BEAT_W'(1));
        end
        if (in_packet) begin
          assert (keep);
          assert (32'(cap_tag_index) < RD_TAGS);
          assert (live_tag_q[cap_tag] && tag_seen[cap_tag] && !owed_q[cap_tag]);
          assert (cap_len == tag_len[cap_tag]);
          assert (tag_count[cap_tag] == cap_beat);
          assert (cap_beat <= BEAT_W'(cap_len));
          if (in_valid) begin
            assert (in_last == (cap_beat == BEAT_W'(cap_len)));
            if (in_last) begin
              assert (!pkt_active_q);
            end else begin
              assert (pkt_active_q && (pkt_tag_q == cap_tag));
              assert (pkt_left_q == BEAT_W'(cap_len) - cap_beat);
            end
          end else begin
            assert (pkt_active_q && (pkt_tag_q == cap_tag));
            assert (pkt_left_q == BEAT_W'(cap_len) + BEAT_W'(1) - cap_beat);
          end
        end else if (!in_valid) begin
          assert (!pkt_active_q);
        end

        // A local record has no parts, a cut one holds its beats in tags
        // until R takes it
        for (int r = 0; r < RD_RECORDS; r++) begin
          if (live_rec_q[r]) begin
            assert (left_q[r] <= LEFT_W'(rec[r].len) + LEFT_W'(1));
            if (rec[r].local_err) begin
              assert (!cutting_q[r] && (parts_q[r] == '0));
              assert (left_q[r] == LEFT_W'(rec[r].len) + LEFT_W'(1));
            end else begin
              assert (cutting_q[r] == (left_q[r] != '0));
            end
            if (!u_table.rec_taken_q[r] || is_next[r]) begin
              assert (held_beats[r] + int'(left_q[r]) == int'(rec[r].len) + 1);
              assert (held_parts[r] == int'(parts_q[r]));
              assert (!in_slots[r]);
            end else begin
              assert (is_cur[r] || is_next[r] || finished[r]);
            end
          end
        end
        for (int t = 0; t < RD_TAGS; t++) begin
          if (live_tag_q[t]) begin
            assert (!rec[owner_q[t]].local_err);
            if (!is_cur[owner_q[t]]) begin
              assert (released[t] == finished[owner_q[t]]);
            end
            for (int u = t + 1; u < RD_TAGS; u++) begin
              if (live_tag_q[u] && (owner_q[u] == owner_q[t])) begin
                assert (tag_seq[u] != tag_seq[t]);
              end
            end
          end
        end

        // Current and next transaction on R
        if (next_valid) begin
          assert (cur_valid);
          assert (32'(next_rec_index) < RD_RECORDS);
          assert (next_rec_index != cur_rec_index);
          assert (live_rec_q[next_rec] && u_table.rec_taken_q[next_rec]);
        end
        if (cur_valid) begin
          assert (32'(cur_rec_index) < RD_RECORDS);
          assert (live_rec_q[cur_rec] && u_table.rec_taken_q[cur_rec]);
          assert (cur_local == rec[cur_rec].local_err);
          assert (!finished[cur_rec]);
          assert (cur_left <= rec[cur_rec].len);
        end
        if (cur_valid && !cur_local) begin
          assert (cur_part <= parts_q[cur_rec]);
          assert (ahead_parts == int'(parts_q[cur_rec] - cur_part));
          assert (int'(cur_left) + 1 + int'(cur_beat) == ahead_beats + int'(left_q[cur_rec]));
          if (hit_found) begin
            assert (cur_beat <= BEAT_W'(tag_len[hit_tag]));
            assert (cur_beat <= tag_count[hit_tag]);
          end else begin
            assert (cur_beat == '0);
          end
          for (int t = 0; t < RD_TAGS; t++) begin
            if (live_tag_q[t] && (owner_q[t] == cur_rec)) begin
              assert (released[t] == (tag_seq[t] < cur_part));
            end
          end
        end

        // Slots
        assert (32'(queue_count) + 32'(g_ret.u_ret.s1_valid_q) <= QUEUE_DEPTH);
        assert (32'(queue_rd) < QUEUE_DEPTH);
        assert (32'(queue_wr) == queue_index(int'(queue_rd) + int'(queue_count)));
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_valid[k]) begin
            assert (32'(slot[k].rec) < RD_RECORDS);
            assert (live_rec_q[slot_rec[k]] && u_table.rec_taken_q[slot_rec[k]]);
            assert (slot[k].local_err == rec[slot_rec[k]].local_err);
            if (slot[k].local_err) begin
              assert (!slot[k].tag_release);
            end else if (slot[k].last) begin
              assert (slot[k].tag_release);
            end
            if (!slot[k].last) begin
              assert (is_cur[slot_rec[k]] || finished[slot_rec[k]]);
            end
          end
          if (slot_release[k]) begin
            assert (32'(slot[k].tag) < RD_TAGS);
            assert (live_tag_q[slot_tag[k]] && tag_full[slot_tag[k]]);
            assert (owner_q[slot_tag[k]] == slot_rec[k]);
            for (int j = k + 1; j < SLOTS; j++) begin
              if (slot_release[j]) begin
                assert (slot_tag[j] != slot_tag[k]);
              end
            end
          end
          if (slot_last[k]) begin
            assert (!cutting_q[slot_rec[k]]);
            for (int t = 0; t < RD_TAGS; t++) begin
              if (live_tag_q[t] && (owner_q[t] == slot_rec[k])) begin
                assert (released[t]);
              end
            end
            for (int j = k + 1; j < SLOTS; j++) begin
              if (slot_valid[j]) begin
                assert (slot_rec[j] != slot_rec[k]);
              end
            end
          end
        end
      end
    end
  end

endmodule
