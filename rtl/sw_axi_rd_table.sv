// ============================================================================
// sw_axi_rd_table.sv : read records and read tags
// ============================================================================

`include "sw_assert.svh"

module sw_axi_rd_table
  import sw_pkg::*;
  import sw_axi_pkg::*;
  import sw_axi_rd_pkg::*;
#(
    parameter int unsigned RD_RECORDS = RD_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS    = RD_TAGS_DEFAULT
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     rec_alloc_valid_i,
    input  logic                 [ REC_IDX_W-1:0]                    rec_alloc_index_i,
    input  sw_axi_rd_rec_t                                           rec_alloc_i,
    input  sw_axi_rd_part_t                                          part_i,
    input  sw_axi_rd_hdr_event_t                                     hdr_i,
    input  logic                                                     beat_valid_i,
    input  logic                 [     TAG_W-1:0]                    beat_tag_i,
    input  logic                                                     tail_valid_i,
    input  logic                 [     TAG_W-1:0]                    tail_tag_i,
    input  logic                                                     taken_valid_i,
    input  logic                 [ REC_IDX_W-1:0]                    taken_rec_i,
    input  logic                                                     tag_free_valid_i,
    input  logic                 [     TAG_W-1:0]                    tag_free_i,
    input  logic                                                     rec_free_valid_i,
    input  logic                 [ REC_IDX_W-1:0]                    rec_free_i,
    output logic                 [RD_RECORDS-1:0]                    rec_busy_o,
    output sw_axi_rd_rec_t       [RD_RECORDS-1:0]                    rec_o,
    output logic                 [RD_RECORDS-1:0]                    rec_open_o,
    output logic                 [RD_RECORDS-1:0]                    rec_ready_o,
    output logic                 [   RD_TAGS-1:0]                    tag_busy_o,
    output logic                 [   RD_TAGS-1:0]                    tag_seen_o,
    output logic                 [   RD_TAGS-1:0][    REC_IDX_W-1:0] tag_rec_o,
    output logic                 [   RD_TAGS-1:0][   PART_IDX_W-1:0] tag_seq_o,
    output logic                 [   RD_TAGS-1:0][   PART_LEN_W-1:0] tag_len_o,
    output logic                 [   RD_TAGS-1:0][       BEAT_W-1:0] tag_count_o,
    output sw_axi_resp_e         [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_resp_o,
    output logic                 [   RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_trace_o,
    output logic                 [           4:0]                    records_used_o,
    output logic                 [           5:0]                    tags_used_o
);

  localparam int unsigned REC_SEL_W = $clog2(RD_RECORDS);
  localparam int unsigned TAG_SEL_W = $clog2(RD_TAGS);

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  logic           [RD_RECORDS-1:0]                 rec_busy_q;
  sw_axi_rd_rec_t [RD_RECORDS-1:0]                 rec_q;
  logic           [RD_RECORDS-1:0]                 rec_cut_done_q;
  logic           [RD_RECORDS-1:0][PART_IDX_W-1:0] rec_sent_q;
  logic           [RD_RECORDS-1:0][PART_IDX_W-1:0] rec_answered_q;
  logic           [RD_RECORDS-1:0]                 rec_started_q;
  logic           [RD_RECORDS-1:0]                 rec_taken_q;

  // Record of the tag whose header arrived, and whether it is the first part
  logic           [ REC_IDX_W-1:0]                 hdr_rec;
  logic                                            hdr_first;
  logic           [ REC_IDX_W-1:0]                 tail_rec;

  assign hdr_rec   = tag_rec_o[hdr_i.tag[TAG_SEL_W-1:0]];
  assign hdr_first = (tag_seq_o[hdr_i.tag[TAG_SEL_W-1:0]] == '0);
  assign tail_rec  = tag_rec_o[tail_tag_i[TAG_SEL_W-1:0]];

  // Events carry tags and records at the widest size
  logic unused_index_bits;
  assign unused_index_bits = ^{tail_tag_i, hdr_i.tag, beat_tag_i, tag_free_i, rec_free_i};

  for (genvar r = 0; r < RD_RECORDS; r++) begin : g_rec
    logic alloc;
    logic sent;
    logic answered;

    assign alloc    = rec_alloc_valid_i && (rec_alloc_index_i == REC_IDX_W'(r));
    assign sent     = part_i.valid && (part_i.rec == REC_IDX_W'(r));
    assign answered = tail_valid_i && (tail_rec == REC_IDX_W'(r));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_busy_q[r]     <= 1'b0;
        rec_cut_done_q[r] <= 1'b0;
        rec_sent_q[r]     <= '0;
        rec_answered_q[r] <= '0;
        rec_started_q[r]  <= 1'b0;
        rec_taken_q[r]    <= 1'b0;
      end else begin
        if (alloc) begin
          rec_busy_q[r]     <= 1'b1;
          rec_cut_done_q[r] <= rec_alloc_i.local_err;
          rec_sent_q[r]     <= '0;
          rec_answered_q[r] <= '0;
          rec_started_q[r]  <= 1'b0;
          rec_taken_q[r]    <= 1'b0;
        end else begin
          if (rec_free_valid_i && (rec_free_i == REC_IDX_W'(r))) begin
            rec_busy_q[r] <= 1'b0;
          end
          if (sent) begin
            rec_sent_q[r] <= rec_sent_q[r] + 1'b1;
            if (part_i.last) begin
              rec_cut_done_q[r] <= 1'b1;
            end
          end
          if (answered) begin
            rec_answered_q[r] <= rec_answered_q[r] + 1'b1;
          end
          if (hdr_i.valid && hdr_first && (hdr_rec == REC_IDX_W'(r))) begin
            rec_started_q[r] <= 1'b1;
          end
          if (taken_valid_i && (taken_rec_i == REC_IDX_W'(r))) begin
            rec_taken_q[r] <= 1'b1;
          end
        end
      end
    end

    // Contents change only at allocation, so they need no reset
    always_ff @(posedge clk_i) begin
      if (alloc) begin
        rec_q[r] <= rec_alloc_i;
      end
    end

    // Open until the last response packet of every part has arrived
    assign rec_open_o[r] = rec_busy_q[r] && !rec_q[r].local_err &&
        !(rec_cut_done_q[r] && (rec_sent_q[r] == rec_answered_q[r]));
    assign rec_ready_o[r] = rec_busy_q[r] && !rec_taken_q[r] &&
        (rec_started_q[r] || rec_q[r].local_err);
  end

  assign rec_busy_o = rec_busy_q;
  assign rec_o      = rec_q;

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  logic         [RD_TAGS-1:0]                    tag_busy_q;
  logic         [RD_TAGS-1:0]                    tag_seen_q;
  logic         [RD_TAGS-1:0][       BEAT_W-1:0] tag_count_q;
  logic         [RD_TAGS-1:0][    REC_IDX_W-1:0] tag_rec_q;
  logic         [RD_TAGS-1:0][   PART_IDX_W-1:0] tag_seq_q;
  logic         [RD_TAGS-1:0][   PART_LEN_W-1:0] tag_len_q;
  sw_axi_resp_e [RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_resp_q;
  logic         [RD_TAGS-1:0][RD_PART_BEATS-1:0] tag_trace_q;

  for (genvar t = 0; t < RD_TAGS; t++) begin : g_tag
    logic alloc;
    logic header;

    assign alloc  = part_i.valid && (part_i.tag == TAG_W'(t));
    assign header = hdr_i.valid && (hdr_i.tag == TAG_W'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q[t]  <= 1'b0;
        tag_seen_q[t]  <= 1'b0;
        tag_count_q[t] <= '0;
      end else begin
        if (alloc) begin
          tag_busy_q[t]  <= 1'b1;
          tag_seen_q[t]  <= 1'b0;
          tag_count_q[t] <= '0;
        end else begin
          if (tag_free_valid_i && (tag_free_i == TAG_W'(t))) begin
            tag_busy_q[t] <= 1'b0;
          end
          if (header) begin
            tag_seen_q[t] <= 1'b1;
          end
          if (beat_valid_i && (beat_tag_i == TAG_W'(t))) begin
            tag_count_q[t] <= tag_count_q[t] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) begin
        tag_rec_q[t] <= part_i.rec;
        tag_seq_q[t] <= part_i.seq;
        tag_len_q[t] <= part_i.len;
      end
      if (header) begin
        tag_resp_q[t]  <= hdr_i.resp;
        tag_trace_q[t] <= hdr_i.trace;
      end
    end
  end

  assign tag_busy_o  = tag_busy_q;
  assign tag_seen_o  = tag_seen_q;
  assign tag_count_o = tag_count_q;
  assign tag_rec_o   = tag_rec_q;
  assign tag_seq_o   = tag_seq_q;
  assign tag_len_o   = tag_len_q;
  assign tag_resp_o  = tag_resp_q;
  assign tag_trace_o = tag_trace_q;

  // --------------------------------------------------------------------------
  // Pool occupancy
  // --------------------------------------------------------------------------
  logic [4:0] records_used_q;
  logic [5:0] tags_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_used_q <= '0;
      tags_used_q    <= '0;
    end else begin
      records_used_q <= records_used_q + 5'(rec_alloc_valid_i) - 5'(rec_free_valid_i);
      tags_used_q    <= tags_used_q + 6'(part_i.valid) - 6'(tag_free_valid_i);
    end
  end

  assign records_used_o = records_used_q;
  assign tags_used_o    = tags_used_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_rec_alloc_free, rec_alloc_valid_i |-> !rec_busy_q[rec_alloc_index_i[REC_SEL_W-1:0]])
  `SW_ASSERT(a_rec_alloc_range, rec_alloc_valid_i |-> (32'(rec_alloc_index_i) < RD_RECORDS))
  `SW_ASSERT(a_tag_alloc_free, part_i.valid |-> !tag_busy_q[part_i.tag[TAG_SEL_W-1:0]])
  `SW_ASSERT(a_tag_alloc_range, part_i.valid |-> (32'(part_i.tag) < RD_TAGS))
  `SW_ASSERT(a_part_of_busy_record, part_i.valid |-> rec_busy_q[part_i.rec[REC_SEL_W-1:0]])
  `SW_ASSERT(a_rec_free_busy, rec_free_valid_i |-> rec_busy_q[rec_free_i[REC_SEL_W-1:0]])
  `SW_ASSERT(a_tag_free_busy, tag_free_valid_i |-> tag_busy_q[tag_free_i[TAG_SEL_W-1:0]])
  `SW_ASSERT(
      a_tag_free_complete,
      tag_free_valid_i |-> tag_seen_q[tag_free_i[TAG_SEL_W-1:0]] && (tag_count_q[tag_free_i[TAG_SEL_W-1:0]] == BEAT_W'(tag_len_q[tag_free_i[TAG_SEL_W-1:0]]) + 1'b1))
  `SW_ASSERT(
      a_hdr_busy,
      hdr_i.valid |-> tag_busy_q[hdr_i.tag[TAG_SEL_W-1:0]] && !tag_seen_q[hdr_i.tag[TAG_SEL_W-1:0]])
  `SW_ASSERT(
      a_beat_after_hdr,
      beat_valid_i |-> tag_busy_q[beat_tag_i[TAG_SEL_W-1:0]] && tag_seen_q[beat_tag_i[TAG_SEL_W-1:0]])
  `SW_ASSERT(
      a_answer_not_over,
      tail_valid_i |-> rec_sent_q[tail_rec[REC_SEL_W-1:0]] != rec_answered_q[tail_rec[REC_SEL_W-1:0]])
  `SW_ASSERT(a_records_count, 32'(records_used_q) == $countones(rec_busy_q))
  `SW_ASSERT(a_tags_count, 32'(tags_used_q) == $countones(tag_busy_q))
  `SW_ASSERT(
      a_free_after_answer,
      rec_free_valid_i |-> rec_cut_done_q[rec_free_i[REC_SEL_W-1:0]] && (rec_sent_q[rec_free_i[REC_SEL_W-1:0]] == rec_answered_q[rec_free_i[REC_SEL_W-1:0]]))
  `SW_ASSERT(
      a_tail_busy,
      tail_valid_i |-> tag_busy_q[tail_tag_i[TAG_SEL_W-1:0]] && tag_seen_q[tail_tag_i[TAG_SEL_W-1:0]])
  `SW_ASSERT(
      a_tail_on_last_beat,
      tail_valid_i == (beat_valid_i && (beat_tag_i == tail_tag_i) && (tag_count_q[beat_tag_i[TAG_SEL_W-1:0]] == BEAT_W'(tag_len_q[beat_tag_i[TAG_SEL_W-1:0]]))))
  `SW_ASSERT(a_part_len, part_i.valid |-> 32'(part_i.len) < RD_PART_BEATS)
  `SW_ASSERT(a_part_open, part_i.valid |-> !rec_cut_done_q[part_i.rec[REC_SEL_W-1:0]])
  `SW_ASSERT(a_part_seq, part_i.valid |-> part_i.seq == rec_sent_q[part_i.rec[REC_SEL_W-1:0]])

`ifndef SYNTHESIS
  // Every busy tag names a live record, which is freed only with or after
  // its last tag
  for (genvar t = 0; t < RD_TAGS; t++) begin : g_tag_check
    logic freed_now;
    assign freed_now = tag_free_valid_i && (tag_free_i == TAG_W'(t));

    `SW_ASSERT(a_tag_live_record, tag_busy_q[t] |-> rec_busy_q[tag_rec_q[t][REC_SEL_W-1:0]])
    `SW_ASSERT(a_rec_free_tags_free,
               rec_free_valid_i && tag_busy_q[t] && !freed_now |-> tag_rec_q[t] != rec_free_i)
  end

  // Beats of a record not yet given to a part, so the parts add up to it
  int unsigned beats_left_q[RD_RECORDS];

  always_ff @(posedge clk_i) begin
    if (rec_alloc_valid_i) begin
      beats_left_q[rec_alloc_index_i[REC_SEL_W-1:0]] <= int'(rec_alloc_i.len) + 1;
    end
    if (part_i.valid) begin
      beats_left_q[part_i.rec[REC_SEL_W-1:0]] <=
          beats_left_q[part_i.rec[REC_SEL_W-1:0]] - (int'(part_i.len) + 1);
    end
  end

  `SW_ASSERT(a_part_beats,
             part_i.valid |-> int'(part_i.len) + 1 <= beats_left_q[part_i.rec[REC_SEL_W-1:0]])
  `SW_ASSERT(
      a_part_last,
      part_i.valid |-> part_i.last == (int'(part_i.len) + 1 == beats_left_q[part_i.rec[REC_SEL_W-1:0]]))
`endif

endmodule
