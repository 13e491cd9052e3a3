// ============================================================================
// sw_axi_rd_ret.sv : read response capture, data buffer and R
// ============================================================================

`include "sw_assert.svh"

module sw_axi_rd_ret
  import sw_pkg::*;
  import sw_axi_pkg::*;
  import sw_axi_rd_pkg::*;
#(
    parameter int unsigned RD_RECORDS = RD_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS    = RD_TAGS_DEFAULT
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     rsp_valid_i,
    input  sw_axi_beat_t                                             rsp_beat_i,
    input  sw_axi_rd_rec_t       [RD_RECORDS-1:0]                    rec_i,
    input  logic                 [RD_RECORDS-1:0]                    rec_ready_i,
    input  logic                 [RD_RECORDS-1:0]                    waiting_i,
    input  logic                 [   RD_TAGS-1:0]                    tag_busy_i,
    input  logic                 [   RD_TAGS-1:0]                    tag_seen_i,
    input  logic                 [   RD_TAGS-1:0][    REC_IDX_W-1:0] tag_rec_i,
    input  logic                 [   RD_TAGS-1:0][   PART_IDX_W-1:0] tag_seq_i,
    input  logic                 [   RD_TAGS-1:0][   PART_LEN_W-1:0] tag_len_i,
    input  logic                 [   RD_TAGS-1:0][       BEAT_W-1:0] tag_count_i,
    input  sw_axi_resp_e         [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_resp_i,
    input  logic                 [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_trace_i,
    output sw_axi_rd_hdr_event_t                                     hdr_o,
    output logic                                                     beat_valid_o,
    output logic                 [     TAG_W-1:0]                    beat_tag_o,
    output logic                                                     tail_valid_o,
    output logic                 [     TAG_W-1:0]                    tail_tag_o,
    output logic                                                     taken_valid_o,
    output logic                 [ REC_IDX_W-1:0]                    taken_rec_o,
    output logic                                                     tag_free_valid_o,
    output logic                 [     TAG_W-1:0]                    tag_free_o,
    output logic                                                     rec_free_valid_o,
    output logic                 [ REC_IDX_W-1:0]                    rec_free_o,
    output logic                                                     s_axi_rvalid_o,
    input  logic                                                     s_axi_rready_i,
    output logic                 [  AXI_ID_W-1:0]                    s_axi_rid_o,
    output logic                 [AXI_DATA_W-1:0]                    s_axi_rdata_o,
    output logic                 [           1:0]                    s_axi_rresp_o,
    output logic                                                     s_axi_rlast_o,
    output logic                                                     s_axi_rtrace_o,
    output logic                                                     s_axi_ridunq_o,
    output sw_axi_err_t                                              err_rsp_o
);

  localparam int unsigned TAG_IDX_W = $clog2(RD_TAGS);
  localparam int unsigned REC_SEL_W = $clog2(RD_RECORDS);
  localparam int unsigned BUF_DEPTH = ((RD_TAGS * REGION_BEATS + 127) / 128) * 128;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_IDX_W = 2;

  // --------------------------------------------------------------------------
  // Response input register
  // --------------------------------------------------------------------------
  logic         in_valid_q;
  sw_axi_beat_t in_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      in_beat_q <= rsp_beat_i;
    end
  end

  // --------------------------------------------------------------------------
  // Header match
  // --------------------------------------------------------------------------
  logic                             in_packet_q;
  logic                             keep_q;
  logic            [     TAG_W-1:0] cap_tag_q;
  logic            [PART_LEN_W-1:0] cap_len_q;
  logic            [    BEAT_W-1:0] cap_beat_q;

  sw_axi_rsp_hdr_t                  in_header;
  logic                             head;
  logic                             body;
  logic            [ TAG_IDX_W-1:0] head_tag;
  logic                             tag_in_range;
  logic                             matched;

  assign in_header = sw_axi_rsp_hdr_t'(in_beat_q.data);
  assign head = in_valid_q && !in_packet_q;
  assign body = in_valid_q && in_packet_q;
  assign head_tag = in_header.tag[TAG_IDX_W-1:0];
  assign tag_in_range = (32'(in_header.tag) < RD_TAGS);
  assign matched = tag_in_range && tag_busy_i[head_tag] && !tag_seen_i[head_tag] &&
      (in_header.kind == KIND_RD_RSP) && (in_header.len == tag_len_i[head_tag]) &&
      !in_beat_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      keep_q      <= 1'b0;
      cap_beat_q  <= '0;
    end else if (in_valid_q) begin
      in_packet_q <= !in_beat_q.last;
      if (head) begin
        keep_q     <= matched;
        cap_beat_q <= '0;
      end else begin
        cap_beat_q <= cap_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head) begin
      cap_tag_q <= in_header.tag;
      cap_len_q <= in_header.len;
    end
  end

  logic unused_header;
  assign unused_header = ^{in_header.reserved, in_beat_q.msg_class};

  assign hdr_o.valid   = head && matched;
  assign hdr_o.tag     = in_header.tag;
  assign hdr_o.resp    = in_header.resp;
  assign hdr_o.trace   = in_header.trace;

  // Unmatched packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rsp_o <= '0;
    end else begin
      err_rsp_o.valid <= head && !matched;
      err_rsp_o.kind  <= ERR_UNMATCHED;
      err_rsp_o.write <= 1'b0;
      err_rsp_o.id    <= AXI_ID_W'(in_header.tag);
      err_rsp_o.addr  <= AXI_ADDR_W'(in_beat_q.node);
    end
  end

  // --------------------------------------------------------------------------
  // Data beats into the buffer
  // --------------------------------------------------------------------------
  logic                  buf_wr_en;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic                  buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [AXI_DATA_W-1:0] buf_rd_data;

  assign buf_wr_en    = body && keep_q && (cap_beat_q <= BEAT_W'(cap_len_q));
  assign buf_wr_addr  = BUF_ADDR_W'({cap_tag_q[TAG_IDX_W-1:0], cap_beat_q});
  assign beat_valid_o = buf_wr_en;
  assign beat_tag_o   = cap_tag_q;
  assign tail_valid_o = body && keep_q && in_beat_q.last;
  assign tail_tag_o   = cap_tag_q;

  sw_axi_rf #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (buf_wr_en),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(in_beat_q.data),
      .rd_en_i  (buf_rd_en),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_data)
  );

  // --------------------------------------------------------------------------
  // Transaction pick, round-robin over records
  // --------------------------------------------------------------------------
  logic [RD_RECORDS-1:0] candidate;
  logic [RD_RECORDS-1:0] masked;
  logic [RD_RECORDS-1:0] pick_pool;
  logic [RD_RECORDS-1:0] pick_onehot;
  logic [RD_RECORDS-1:0] pick_mask_q;
  logic                  pick_valid;
  logic [ REC_IDX_W-1:0] pick_rec;
  logic                  pick_take;

  assign candidate   = rec_ready_i & ~waiting_i;
  assign masked      = candidate & pick_mask_q;
  assign pick_pool   = (|masked) ? masked : candidate;
  assign pick_onehot = pick_pool & (~pick_pool + 1'b1);
  assign pick_valid  = |candidate;

  always_comb begin
    pick_rec = '0;
    for (int r = 0; r < RD_RECORDS; r++) begin
      if (pick_onehot[r]) begin
        pick_rec = REC_IDX_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_mask_q <= '1;
    end else if (pick_take) begin
      pick_mask_q <= ~((pick_onehot << 1) - 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Current and next transaction on R
  // --------------------------------------------------------------------------
  logic                            cur_valid_q;
  logic           [ REC_IDX_W-1:0] cur_rec_q;
  logic                            cur_local_q;
  sw_axi_resp_e                    cur_resp_q;
  logic           [  AXI_ID_W-1:0] cur_id_q;
  logic                            cur_idunq_q;
  logic                            cur_trace_q;
  logic           [PART_IDX_W-1:0] cur_part_q;
  logic           [    BEAT_W-1:0] cur_beat_q;
  logic           [ AXI_LEN_W-1:0] cur_left_q;
  logic                            next_valid_q;
  logic           [ REC_IDX_W-1:0] next_rec_q;

  logic                            issue;
  logic                            part_end;
  logic                            txn_end;
  logic                            cur_free;
  logic                            load_cur;
  logic           [ REC_IDX_W-1:0] load_rec;
  sw_axi_rd_rec_t                  load_fields;

  assign cur_free      = !cur_valid_q || (issue && txn_end);
  assign load_cur      = cur_free && (next_valid_q || pick_valid);
  assign load_rec      = next_valid_q ? next_rec_q : pick_rec;
  assign pick_take     = pick_valid && (cur_free || !next_valid_q);

  assign taken_valid_o = pick_take;
  assign taken_rec_o   = pick_rec;

  always_comb begin
    load_fields = '0;
    for (int r = 0; r < RD_RECORDS; r++) begin
      if (load_rec == REC_IDX_W'(r)) begin
        load_fields = rec_i[r];
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{load_fields.node, load_fields.page, load_fields.modifiable};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (cur_free) begin
        cur_valid_q <= load_cur;
      end
      if (cur_free && next_valid_q) begin
        next_valid_q <= pick_valid;
      end else if (!next_valid_q && !cur_free) begin
        next_valid_q <= pick_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take && (next_valid_q || !cur_free)) begin
      next_rec_q <= pick_rec;
    end
    if (load_cur) begin
      cur_rec_q   <= load_rec;
      cur_local_q <= load_fields.local_err;
      cur_resp_q  <= load_fields.resp;
      cur_id_q    <= load_fields.id;
      cur_idunq_q <= load_fields.idunq;
      cur_trace_q <= load_fields.trace;
      cur_part_q  <= '0;
      cur_beat_q  <= '0;
      cur_left_q  <= load_fields.len;
    end else if (issue) begin
      cur_left_q <= cur_left_q - 1'b1;
      if (part_end) begin
        cur_part_q <= cur_part_q + 1'b1;
        cur_beat_q <= '0;
      end else begin
        cur_beat_q <= cur_beat_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tag of the current sub-read
  // --------------------------------------------------------------------------
  logic         [      RD_TAGS-1:0] hit;
  logic                             hit_any;
  logic         [    TAG_IDX_W-1:0] hit_tag;
  logic         [       BEAT_W-1:0] hit_count;
  logic         [   PART_LEN_W-1:0] hit_len;
  sw_axi_resp_e [RD_PART_BEATS-1:0] hit_resp;
  logic         [RD_PART_BEATS-1:0] hit_trace;

  for (genvar t = 0; t < RD_TAGS; t++) begin : g_hit
    assign hit[t] = tag_busy_i[t] && (tag_rec_i[t] == cur_rec_q) && (tag_seq_i[t] == cur_part_q);
  end

  assign hit_any = |hit;

  always_comb begin
    hit_tag   = '0;
    hit_count = '0;
    hit_len   = '0;
    hit_resp  = '0;
    hit_trace = '0;
    for (int t = 0; t < RD_TAGS; t++) begin
      hit_tag |= hit[t] ? TAG_IDX_W'(t) : '0;
      hit_count |= hit[t] ? tag_count_i[t] : '0;
      hit_len |= hit[t] ? tag_len_i[t] : '0;
      hit_resp |= hit[t] ? tag_resp_i[t] : '0;
      hit_trace |= hit[t] ? tag_trace_i[t] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Beat issue
  // --------------------------------------------------------------------------
  logic                   s1_valid_q;
  logic [QUEUE_IDX_W-1:0] queue_count_q;
  logic                   space;
  logic                   beat_ready;

  // Read data arrives a cycle after the issue, so the queue keeps a place
  // for the beat in flight and does not look at RREADY.
  assign space       = (queue_count_q + QUEUE_IDX_W'(s1_valid_q)) < QUEUE_IDX_W'(QUEUE_DEPTH);
  assign beat_ready  = cur_local_q || (hit_any && (hit_count > cur_beat_q));
  assign issue       = cur_valid_q && beat_ready && space;
  assign part_end    = !cur_local_q && (cur_beat_q == BEAT_W'(hit_len));
  assign txn_end     = (cur_left_q == '0);

  assign buf_rd_en   = issue && !cur_local_q;
  assign buf_rd_addr = BUF_ADDR_W'({hit_tag, cur_beat_q});

  sw_axi_rd_beat_info_t                    s1_info_q;

  // Padded to the region size, so that every beat index selects an entry
  sw_axi_resp_e         [REGION_BEATS-1:0] region_resp;
  logic                 [REGION_BEATS-1:0] region_trace;

  assign region_resp  = {RESP_OKAY, hit_resp};
  assign region_trace = {1'b0, hit_trace};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_info_q.local_err   <= cur_local_q;
      s1_info_q.resp        <= cur_local_q ? cur_resp_q : region_resp[cur_beat_q];
      s1_info_q.last        <= txn_end;
      s1_info_q.id          <= cur_id_q;
      s1_info_q.idunq       <= cur_idunq_q;
      s1_info_q.trace       <= cur_local_q ? cur_trace_q : region_trace[cur_beat_q];
      s1_info_q.tag_release <= part_end;
      s1_info_q.tag         <= TAG_W'(hit_tag);
      s1_info_q.rec         <= cur_rec_q;
    end
  end

  // --------------------------------------------------------------------------
  // R queue
  // --------------------------------------------------------------------------
  sw_axi_rd_beat_info_t                   queue_info_q[QUEUE_DEPTH];
  logic                 [ AXI_DATA_W-1:0] queue_data_q[QUEUE_DEPTH];
  logic                 [QUEUE_IDX_W-1:0] queue_wr_q;
  logic                 [QUEUE_IDX_W-1:0] queue_rd_q;
  logic                                   pop;
  sw_axi_rd_beat_info_t                   head_info;

  assign pop = s_axi_rvalid_o && s_axi_rready_i;

  function automatic logic [QUEUE_IDX_W-1:0] queue_next(logic [QUEUE_IDX_W-1:0] index);
    return (index == QUEUE_IDX_W'(QUEUE_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (s1_valid_q) begin
        queue_wr_q <= queue_next(queue_wr_q);
      end
      if (pop) begin
        queue_rd_q <= queue_next(queue_rd_q);
      end
      queue_count_q <= queue_count_q + QUEUE_IDX_W'(s1_valid_q) - QUEUE_IDX_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (s1_valid_q && (queue_wr_q == QUEUE_IDX_W'(entry))) begin
        queue_info_q[entry] <= s1_info_q;
        queue_data_q[entry] <= s1_info_q.local_err ? '0 : buf_rd_data;
      end
    end
  end

  logic [AXI_DATA_W-1:0] head_data;

  always_comb begin
    unique case (queue_rd_q)
      2'd0:    {head_info, head_data} = {queue_info_q[0], queue_data_q[0]};
      2'd1:    {head_info, head_data} = {queue_info_q[1], queue_data_q[1]};
      default: {head_info, head_data} = {queue_info_q[2], queue_data_q[2]};
    endcase
  end


  logic unused_head;
  assign unused_head      = head_info.local_err;

  assign s_axi_rvalid_o   = (queue_count_q != '0);
  assign s_axi_rid_o      = head_info.id;
  assign s_axi_rdata_o    = head_data;
  assign s_axi_rresp_o    = head_info.resp;
  assign s_axi_rlast_o    = head_info.last;
  assign s_axi_rtrace_o   = head_info.trace;
  assign s_axi_ridunq_o   = head_info.idunq;

  // Tags and records are freed as their last beat leaves on R
  assign tag_free_valid_o = pop && head_info.tag_release;
  assign tag_free_o       = head_info.tag;
  assign rec_free_valid_o = pop && head_info.last;
  assign rec_free_o       = head_info.rec;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_r_handshake, s_axi_rvalid_o, s_axi_rready_i, {
                       s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_rtrace_o,
                       s_axi_ridunq_o})
  `SW_ASSERT(a_rsp_class, rsp_valid_i |-> rsp_beat_i.msg_class == CLASS_RSP)
  `SW_ASSERT(a_rsp_length, body && keep_q |-> in_beat_q.last == (cap_beat_q == BEAT_W'(cap_len_q)))
  `SW_ASSERT(a_one_hit, $onehot0(hit))
  `SW_ASSERT(a_queue_bound, 32'(queue_count_q) <= QUEUE_DEPTH)
  `SW_ASSERT(a_queue_no_overflow, s1_valid_q |-> (queue_count_q < QUEUE_IDX_W'(QUEUE_DEPTH)) || pop)
  `SW_ASSERT(a_last_part_ends, issue && txn_end && !cur_local_q |-> part_end)
  `SW_ASSERT(a_cur_not_waiting, cur_valid_q |-> !waiting_i[cur_rec_q[REC_SEL_W-1:0]])
  `SW_ASSERT(a_next_differs, cur_valid_q && next_valid_q |-> cur_rec_q != next_rec_q)
  `SW_COVER(c_r_pause, cur_valid_q && space && !beat_ready)
  `SW_COVER(c_r_back_to_back, issue && txn_end && next_valid_q)
  `SW_COVER(c_unmatched, head && !matched)
  `SW_ASSERT_KNOWN(a_rvalid_known, s_axi_rvalid_o)
  `SW_ASSERT_KNOWN(a_issue_known, issue)
`ifndef SW_AXI_ALLOW_UNMATCHED
  // Tests that inject unmatched responses define SW_AXI_ALLOW_UNMATCHED
  `SW_ASSERT(a_rsp_matched, head |-> matched)
`endif

endmodule
