// ============================================================================
// sw_axi_wr_ind_tb.sv : write path with flat packet and error ports
// ============================================================================

module sw_axi_wr_ind_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned MX              = MAX_MX,
    parameter int unsigned MY              = MAX_MY,
    parameter int unsigned MZ              = MAX_MZ,
    parameter int unsigned NODE_LSB        = NODE_LSB_DEFAULT,
    parameter int unsigned WR_RECORDS      = WR_RECORDS_DEFAULT,
    parameter int unsigned WR_TAGS         = WR_TAGS_DEFAULT,
    parameter bit          ALLOW_UNMATCHED = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic [           3:0] s_axi_awcache_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic [           3:0] s_axi_awqos_i,
    input  logic [           3:0] s_axi_awregion_i,
    input  logic                  s_axi_awtrace_i,
    input  logic                  s_axi_awidunq_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    input  logic                  s_axi_wtrace_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [  AXI_ID_W-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,
    output logic                  s_axi_btrace_o,
    output logic                  s_axi_bidunq_o,
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output logic [AXI_DATA_W-1:0] req_data_o,
    output logic                  req_last_o,
    output logic [   COORD_W-1:0] req_node_o,
    output logic                  req_class_o,
    output logic [ PKT_LEN_W-1:0] req_len_o,
    input  logic                  rsp_valid_i,
    input  logic [AXI_DATA_W-1:0] rsp_data_i,
    input  logic                  rsp_last_i,
    input  logic [   COORD_W-1:0] rsp_node_i,
    input  logic                  rsp_class_i,
    output logic                  err_req_valid_o,
    output logic [           1:0] err_req_kind_o,
    output logic                  err_req_write_o,
    output logic [  AXI_ID_W-1:0] err_req_id_o,
    output logic [AXI_ADDR_W-1:0] err_req_addr_o,
    output logic                  err_rsp_valid_o,
    output logic [           1:0] err_rsp_kind_o,
    output logic                  err_rsp_write_o,
    output logic [  AXI_ID_W-1:0] err_rsp_id_o,
    output logic [AXI_ADDR_W-1:0] err_rsp_addr_o,
    output logic [           4:0] records_used_o,
    output logic [           5:0] tags_used_o
);

  // Hold the unit in reset until the testbench's reset has been seen, because
  // a random start state can leave rst_ni high at time zero
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign unit_rst_n = rst_ni & reset_seen;

  // The unmatched-response run sends dropped responses on purpose, which the
  // unit's own assertions report as failures, so that run turns them off
  initial begin
    if (ALLOW_UNMATCHED) begin
      $assertoff(0, u_dut);
    end
  end

  // Packet beats
  sw_axi_beat_t req_beat;
  sw_axi_beat_t rsp_beat;

  assign req_data_o = req_beat.data;
  assign req_last_o = req_beat.last;
  assign req_node_o = req_beat.node;
  assign req_class_o = req_beat.msg_class;

  assign rsp_beat = '{
          data: rsp_data_i,
          last: rsp_last_i,
          node: sw_coord_t'(rsp_node_i),
          msg_class: rsp_class_i
      };

  // Error reports
  sw_axi_err_t err_req;
  sw_axi_err_t err_rsp;

  assign err_req_valid_o = err_req.valid;
  assign err_req_kind_o  = err_req.kind;
  assign err_req_write_o = err_req.write;
  assign err_req_id_o    = err_req.id;
  assign err_req_addr_o  = err_req.addr;
  assign err_rsp_valid_o = err_rsp.valid;
  assign err_rsp_kind_o  = err_rsp.kind;
  assign err_rsp_write_o = err_rsp.write;
  assign err_rsp_id_o    = err_rsp.id;
  assign err_rsp_addr_o  = err_rsp.addr;

  sw_axi_wr_path #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .WR_RECORDS(WR_RECORDS),
      .WR_TAGS   (WR_TAGS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .s_axi_awvalid_i (s_axi_awvalid_i),
      .s_axi_awready_o (s_axi_awready_o),
      .s_axi_awid_i    (s_axi_awid_i),
      .s_axi_awaddr_i  (s_axi_awaddr_i),
      .s_axi_awlen_i   (s_axi_awlen_i),
      .s_axi_awsize_i  (s_axi_awsize_i),
      .s_axi_awburst_i (s_axi_awburst_i),
      .s_axi_awlock_i  (s_axi_awlock_i),
      .s_axi_awcache_i (s_axi_awcache_i),
      .s_axi_awprot_i  (s_axi_awprot_i),
      .s_axi_awqos_i   (s_axi_awqos_i),
      .s_axi_awregion_i(s_axi_awregion_i),
      .s_axi_awtrace_i (s_axi_awtrace_i),
      .s_axi_awidunq_i (s_axi_awidunq_i),
      .s_axi_wvalid_i  (s_axi_wvalid_i),
      .s_axi_wready_o  (s_axi_wready_o),
      .s_axi_wdata_i   (s_axi_wdata_i),
      .s_axi_wstrb_i   (s_axi_wstrb_i),
      .s_axi_wlast_i   (s_axi_wlast_i),
      .s_axi_wtrace_i  (s_axi_wtrace_i),
      .s_axi_bvalid_o  (s_axi_bvalid_o),
      .s_axi_bready_i  (s_axi_bready_i),
      .s_axi_bid_o     (s_axi_bid_o),
      .s_axi_bresp_o   (s_axi_bresp_o),
      .s_axi_btrace_o  (s_axi_btrace_o),
      .s_axi_bidunq_o  (s_axi_bidunq_o),
      .req_valid_o     (req_valid_o),
      .req_ready_i     (req_ready_i),
      .req_beat_o      (req_beat),
      .req_len_o       (req_len_o),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_beat_i      (rsp_beat),
      .err_req_o       (err_req),
      .err_rsp_o       (err_rsp),
      .records_used_o  (records_used_o),
      .tags_used_o     (tags_used_o)
  );

endmodule
