// ============================================================================
// sw_axi_rd_path.sv : AXI5 NI read requester and read return
// ============================================================================

`include "sw_assert.svh"

module sw_axi_rd_path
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
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          s_axi_arvalid_i,
    output logic                          s_axi_arready_o,
    input  logic         [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic         [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic         [           7:0] s_axi_arlen_i,
    input  logic         [           2:0] s_axi_arsize_i,
    input  logic         [           1:0] s_axi_arburst_i,
    input  logic                          s_axi_arlock_i,
    input  logic         [           3:0] s_axi_arcache_i,
    input  logic         [           2:0] s_axi_arprot_i,
    input  logic         [           3:0] s_axi_arqos_i,
    input  logic         [           3:0] s_axi_arregion_i,
    input  logic                          s_axi_artrace_i,
    input  logic                          s_axi_aridunq_i,
    output logic                          s_axi_rvalid_o,
    input  logic                          s_axi_rready_i,
    output logic         [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic         [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic         [           1:0] s_axi_rresp_o,
    output logic                          s_axi_rlast_o,
    output logic                          s_axi_rtrace_o,
    output logic                          s_axi_ridunq_o,
    output logic                          req_valid_o,
    input  logic                          req_ready_i,
    output sw_axi_beat_t                  req_beat_o,
    output logic         [ PKT_LEN_W-1:0] req_len_o,
    input  logic                          rsp_valid_i,
    input  sw_axi_beat_t                  rsp_beat_i,
    output sw_axi_err_t                   err_req_o,
    output sw_axi_err_t                   err_rsp_o,
    output logic         [           4:0] records_used_o,
    output logic         [           5:0] tags_used_o
);

  localparam int unsigned CHAIN_REC_W = (RD_RECORDS > 1) ? $clog2(RD_RECORDS) : 1;

  // --------------------------------------------------------------------------
  // Records and tags
  // --------------------------------------------------------------------------
  logic                                                     rec_alloc_valid;
  logic                 [ REC_IDX_W-1:0]                    rec_alloc_index;
  sw_axi_rd_rec_t                                           rec_alloc;
  sw_axi_rd_part_t                                          part;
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

  sw_axi_rd_table #(
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rec_alloc_valid_i(rec_alloc_valid),
      .rec_alloc_index_i(rec_alloc_index),
      .rec_alloc_i      (rec_alloc),
      .part_i           (part),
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
      .records_used_o   (records_used_o),
      .tags_used_o      (tags_used_o)
  );

  // --------------------------------------------------------------------------
  // Per-ID order
  // --------------------------------------------------------------------------
  sw_axi_order_chain #(
      .NUM_RECORDS(RD_RECORDS),
      .ID_W       (AXI_ID_W)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (rec_alloc_valid),
      .alloc_record_i(CHAIN_REC_W'(rec_alloc_index)),
      .alloc_id_i    (rec_alloc.id),
      .done_valid_i  (rec_free_valid),
      .done_record_i (CHAIN_REC_W'(rec_free)),
      .waiting_o     (waiting)
  );

  // --------------------------------------------------------------------------
  // Requester
  // --------------------------------------------------------------------------
  sw_axi_rd_req #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axi_arvalid_i  (s_axi_arvalid_i),
      .s_axi_arready_o  (s_axi_arready_o),
      .s_axi_arid_i     (s_axi_arid_i),
      .s_axi_araddr_i   (s_axi_araddr_i),
      .s_axi_arlen_i    (s_axi_arlen_i),
      .s_axi_arsize_i   (s_axi_arsize_i),
      .s_axi_arburst_i  (s_axi_arburst_i),
      .s_axi_arcache_i  (s_axi_arcache_i),
      .s_axi_arprot_i   (s_axi_arprot_i),
      .s_axi_arqos_i    (s_axi_arqos_i),
      .s_axi_arregion_i (s_axi_arregion_i),
      .s_axi_artrace_i  (s_axi_artrace_i),
      .s_axi_aridunq_i  (s_axi_aridunq_i),
      .rec_busy_i       (rec_busy),
      .rec_i            (rec),
      .rec_open_i       (rec_open),
      .tag_busy_i       (tag_busy),
      .rec_alloc_valid_o(rec_alloc_valid),
      .rec_alloc_index_o(rec_alloc_index),
      .rec_alloc_o      (rec_alloc),
      .part_o           (part),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_beat_o       (req_beat_o),
      .req_len_o        (req_len_o),
      .err_req_o        (err_req_o)
  );

  // Exclusive accesses complete as normal accesses
  logic unused_lock;
  assign unused_lock = s_axi_arlock_i;

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  sw_axi_rd_ret #(
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_ret (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_beat_i      (rsp_beat_i),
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
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .s_axi_rtrace_o  (s_axi_rtrace_o),
      .s_axi_ridunq_o  (s_axi_ridunq_o),
      .err_rsp_o       (err_rsp_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(
      a_params,
      (RD_TAGS >= 2) && (RD_TAGS <= MAX_TAGS) && (RD_RECORDS >= 2) && (RD_RECORDS <= MAX_RECORDS))
  `SW_ASSERT(a_r_after_record, s_axi_rvalid_o |-> records_used_o != '0)

`ifndef SYNTHESIS
  // Issue order per ID, numbered at acceptance and checked at RLAST
  localparam int unsigned NUM_IDS = 2 ** AXI_ID_W;

  int unsigned order_issued_q[   NUM_IDS];
  int unsigned order_done_q  [   NUM_IDS];
  int unsigned order_rec_q   [RD_RECORDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        order_issued_q[i] <= 0;
        order_done_q[i]   <= 0;
      end
      for (int r = 0; r < RD_RECORDS; r++) begin
        order_rec_q[r] <= 0;
      end
    end else begin
      if (rec_alloc_valid) begin
        order_issued_q[rec_alloc.id]                  <= order_issued_q[rec_alloc.id] + 1;
        order_rec_q[rec_alloc_index[CHAIN_REC_W-1:0]] <= order_issued_q[rec_alloc.id];
      end
      if (rec_free_valid) begin
        order_done_q[s_axi_rid_o] <= order_done_q[s_axi_rid_o] + 1;
      end
    end
  end

  `SW_ASSERT(a_id_order,
             rec_free_valid |-> order_rec_q[rec_free[CHAIN_REC_W-1:0]] == order_done_q[s_axi_rid_o])
  `SW_ASSERT(a_rid_of_record,
             s_axi_rvalid_o && s_axi_rlast_o |-> s_axi_rid_o == rec[rec_free[CHAIN_REC_W-1:0]].id)
`endif

endmodule
