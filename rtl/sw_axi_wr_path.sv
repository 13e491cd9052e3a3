// ============================================================================
// sw_axi_wr_path.sv : write requester and write return
// ============================================================================

`include "sw_assert.svh"

module sw_axi_wr_path
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned MX         = MAX_MX,
    parameter int unsigned MY         = MAX_MY,
    parameter int unsigned MZ         = MAX_MZ,
    parameter int unsigned NODE_LSB   = NODE_LSB_DEFAULT,
    parameter int unsigned WR_RECORDS = WR_RECORDS_DEFAULT,
    parameter int unsigned WR_TAGS    = WR_TAGS_DEFAULT
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AW
    input  logic                          s_axi_awvalid_i,
    output logic                          s_axi_awready_o,
    input  logic         [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic         [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic         [           7:0] s_axi_awlen_i,
    input  logic         [           2:0] s_axi_awsize_i,
    input  logic         [           1:0] s_axi_awburst_i,
    input  logic                          s_axi_awlock_i,
    input  logic         [           3:0] s_axi_awcache_i,
    input  logic         [           2:0] s_axi_awprot_i,
    input  logic         [           3:0] s_axi_awqos_i,
    input  logic         [           3:0] s_axi_awregion_i,
    input  logic                          s_axi_awtrace_i,
    input  logic                          s_axi_awidunq_i,
    // W
    input  logic                          s_axi_wvalid_i,
    output logic                          s_axi_wready_o,
    input  logic         [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic         [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                          s_axi_wlast_i,
    input  logic                          s_axi_wtrace_i,
    // B
    output logic                          s_axi_bvalid_o,
    input  logic                          s_axi_bready_i,
    output logic         [  AXI_ID_W-1:0] s_axi_bid_o,
    output logic         [           1:0] s_axi_bresp_o,
    output logic                          s_axi_btrace_o,
    output logic                          s_axi_bidunq_o,
    // request packets to injection
    output logic                          req_valid_o,
    input  logic                          req_ready_i,
    output sw_axi_beat_t                  req_beat_o,
    output logic         [ PKT_LEN_W-1:0] req_len_o,
    // write response beats from ejection
    input  logic                          rsp_valid_i,
    input  sw_axi_beat_t                  rsp_beat_i,
    // register block
    output sw_axi_err_t                   err_req_o,
    output sw_axi_err_t                   err_rsp_o,
    output logic         [           4:0] records_used_o,
    output logic         [           5:0] tags_used_o
);

  localparam int unsigned REC_W = (WR_RECORDS > 1) ? $clog2(WR_RECORDS) : 1;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_LSB;

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  logic                                           rec_free_any;
  logic            [     REC_W-1:0]               rec_free_index;
  logic            [WR_RECORDS-1:0]               rec_busy;
  logic            [           4:0]               records_used;
  logic            [WR_RECORDS-1:0]               rec_modifiable;
  logic            [WR_RECORDS-1:0][AXI_ID_W-1:0] rec_id;
  sw_coord_t       [WR_RECORDS-1:0]               rec_node;
  logic            [WR_RECORDS-1:0][  PAGE_W-1:0] rec_page;
  logic            [WR_RECORDS-1:0]               rec_idle;
  logic                                           alloc_valid;
  logic            [     REC_W-1:0]               alloc_record;
  logic            [  AXI_ID_W-1:0]               alloc_id;
  logic                                           alloc_idunq;
  logic                                           alloc_trace;
  sw_coord_t                                      alloc_node;
  logic            [    PAGE_W-1:0]               alloc_page;
  logic                                           alloc_modifiable;
  logic                                           alloc_local;
  sw_axi_resp_e                                   alloc_resp;
  logic                                           part_valid;
  sw_axi_req_hdr_t                                part_hdr;
  sw_coord_t                                      part_node;
  logic            [     REC_W-1:0]               part_record;
  logic            [ AXI_LEN_W-1:0]               part_len;
  logic                                           part_local;
  logic                                           part_after;
  logic                                           part_final;
  logic                                           part_done;
  logic                                           local_done;
  logic            [     REC_W-1:0]               local_record;
  logic                                           tag_avail;
  logic            [     TAG_W-1:0]               tag_index;
  logic                                           issue_valid;
  logic            [     REC_W-1:0]               issue_record;
  logic                                           issue_final;
  logic            [WR_RECORDS-1:0]               waiting;
  logic                                           done_valid;
  logic            [     REC_W-1:0]               done_record;

  // --------------------------------------------------------------------------
  // AW decode and cutting
  // --------------------------------------------------------------------------
  sw_axi_wr_req #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .WR_RECORDS(WR_RECORDS)
  ) u_req (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axi_awvalid_i   (s_axi_awvalid_i),
      .s_axi_awready_o   (s_axi_awready_o),
      .s_axi_awid_i      (s_axi_awid_i),
      .s_axi_awaddr_i    (s_axi_awaddr_i),
      .s_axi_awlen_i     (s_axi_awlen_i),
      .s_axi_awsize_i    (s_axi_awsize_i),
      .s_axi_awburst_i   (s_axi_awburst_i),
      .s_axi_awlock_i    (s_axi_awlock_i),
      .s_axi_awcache_i   (s_axi_awcache_i),
      .s_axi_awprot_i    (s_axi_awprot_i),
      .s_axi_awqos_i     (s_axi_awqos_i),
      .s_axi_awregion_i  (s_axi_awregion_i),
      .s_axi_awtrace_i   (s_axi_awtrace_i),
      .s_axi_awidunq_i   (s_axi_awidunq_i),
      .rec_free_any_i    (rec_free_any),
      .rec_free_index_i  (rec_free_index),
      .rec_busy_i        (rec_busy),
      .rec_used_i        (records_used),
      .rec_modifiable_i  (rec_modifiable),
      .rec_id_i          (rec_id),
      .rec_node_i        (rec_node),
      .rec_page_i        (rec_page),
      .alloc_valid_o     (alloc_valid),
      .alloc_record_o    (alloc_record),
      .alloc_id_o        (alloc_id),
      .alloc_idunq_o     (alloc_idunq),
      .alloc_trace_o     (alloc_trace),
      .alloc_node_o      (alloc_node),
      .alloc_page_o      (alloc_page),
      .alloc_modifiable_o(alloc_modifiable),
      .alloc_local_o     (alloc_local),
      .alloc_resp_o      (alloc_resp),
      .part_valid_o      (part_valid),
      .part_hdr_o        (part_hdr),
      .part_node_o       (part_node),
      .part_record_o     (part_record),
      .part_len_o        (part_len),
      .part_local_o      (part_local),
      .part_after_o      (part_after),
      .part_final_o      (part_final),
      .part_done_i       (part_done),
      .err_req_o         (err_req_o)
  );

  // --------------------------------------------------------------------------
  // W staging and request packets
  // --------------------------------------------------------------------------
  sw_axi_wr_stage #(
      .WR_RECORDS(WR_RECORDS)
  ) u_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_axi_wvalid_i(s_axi_wvalid_i),
      .s_axi_wready_o(s_axi_wready_o),
      .s_axi_wdata_i (s_axi_wdata_i),
      .s_axi_wstrb_i (s_axi_wstrb_i),
      .s_axi_wlast_i (s_axi_wlast_i),
      .s_axi_wtrace_i(s_axi_wtrace_i),
      .part_valid_i  (part_valid),
      .part_hdr_i    (part_hdr),
      .part_node_i   (part_node),
      .part_record_i (part_record),
      .part_len_i    (part_len),
      .part_local_i  (part_local),
      .part_after_i  (part_after),
      .part_final_i  (part_final),
      .part_done_o   (part_done),
      .local_done_o  (local_done),
      .local_record_o(local_record),
      .tag_avail_i   (tag_avail),
      .tag_index_i   (tag_index),
      .rec_idle_i    (rec_idle),
      .issue_valid_o (issue_valid),
      .issue_record_o(issue_record),
      .issue_final_o (issue_final),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .req_beat_o    (req_beat_o),
      .req_len_o     (req_len_o)
  );

  // --------------------------------------------------------------------------
  // Records, tags, responses and B
  // --------------------------------------------------------------------------
  sw_axi_wr_ret #(
      .WR_RECORDS(WR_RECORDS),
      .WR_TAGS   (WR_TAGS)
  ) u_ret (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axi_bvalid_o    (s_axi_bvalid_o),
      .s_axi_bready_i    (s_axi_bready_i),
      .s_axi_bid_o       (s_axi_bid_o),
      .s_axi_bresp_o     (s_axi_bresp_o),
      .s_axi_btrace_o    (s_axi_btrace_o),
      .s_axi_bidunq_o    (s_axi_bidunq_o),
      .alloc_valid_i     (alloc_valid),
      .alloc_record_i    (alloc_record),
      .alloc_id_i        (alloc_id),
      .alloc_idunq_i     (alloc_idunq),
      .alloc_trace_i     (alloc_trace),
      .alloc_node_i      (alloc_node),
      .alloc_page_i      (alloc_page),
      .alloc_modifiable_i(alloc_modifiable),
      .alloc_local_i     (alloc_local),
      .alloc_resp_i      (alloc_resp),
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
      .issue_valid_i     (issue_valid),
      .issue_record_i    (issue_record),
      .issue_final_i     (issue_final),
      .local_done_i      (local_done),
      .local_record_i    (local_record),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_beat_i        (rsp_beat_i),
      .waiting_i         (waiting),
      .done_valid_o      (done_valid),
      .done_record_o     (done_record),
      .err_rsp_o         (err_rsp_o),
      .records_used_o    (records_used),
      .tags_used_o       (tags_used_o)
  );

  assign records_used_o = records_used;

  // --------------------------------------------------------------------------
  // Per-ID order of B
  // --------------------------------------------------------------------------
  sw_axi_order_chain #(
      .NUM_RECORDS(WR_RECORDS),
      .ID_W       (AXI_ID_W)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid),
      .alloc_record_i(alloc_record),
      .alloc_id_i    (alloc_id),
      .done_valid_i  (done_valid),
      .done_record_i (done_record),
      .waiting_o     (waiting)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_aw_hold, s_axi_awvalid_i, s_axi_awready_o, {
                       s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i,
                       s_axi_awburst_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i,
                       s_axi_awregion_i, s_axi_awtrace_i, s_axi_awidunq_i})
  `SW_ASSERT_HANDSHAKE(a_w_hold, s_axi_wvalid_i, s_axi_wready_o, {s_axi_wdata_i, s_axi_wstrb_i,
                                                                  s_axi_wlast_i, s_axi_wtrace_i})
  `SW_ASSERT_HANDSHAKE(a_b_hold, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o,
                                                                  s_axi_btrace_o, s_axi_bidunq_o})
  `SW_ASSERT(a_b_not_waiting, s_axi_bvalid_o |-> !waiting[done_record])

endmodule
