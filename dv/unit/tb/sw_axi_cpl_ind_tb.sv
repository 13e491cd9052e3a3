// ============================================================================
// sw_axi_cpl_ind_tb.sv : completer with flat packet beat ports
// ============================================================================

module sw_axi_cpl_ind_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  CPL_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [AXI_SIZE_W-1:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic [           3:0] m_axi_awregion_o,
    output logic                  m_axi_awtrace_o,
    output logic                  m_axi_awidunq_o,
    output logic                  m_axi_awakeup_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wtrace_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [  CPL_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_btrace_i,
    input  logic                  m_axi_bidunq_i,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  CPL_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [AXI_SIZE_W-1:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arqos_o,
    output logic [           3:0] m_axi_arregion_o,
    output logic                  m_axi_artrace_o,
    output logic                  m_axi_aridunq_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  CPL_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rtrace_i,
    input  logic                  m_axi_ridunq_i,
    input  logic                  req_valid_i,
    input  logic [AXI_DATA_W-1:0] req_data_i,
    input  logic                  req_last_i,
    input  logic [   COORD_W-1:0] req_node_i,
    input  logic                  req_class_i,
    output logic                  class0_ready_o,
    output logic                  rsp_valid_o,
    input  logic                  rsp_ready_i,
    output logic [AXI_DATA_W-1:0] rsp_data_o,
    output logic                  rsp_last_o,
    output logic [   COORD_W-1:0] rsp_node_o,
    output logic                  rsp_class_o,
    output logic [ PKT_LEN_W-1:0] rsp_len_o,
    output logic [           4:0] entries_used_o
);

  // A random start state can leave rst_ni high at time zero, so the unit is
  // held in reset until the testbench's own reset has been seen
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

  sw_axi_beat_t req_beat;
  sw_axi_beat_t rsp_beat;

  assign req_beat = '{
          data: req_data_i,
          last: req_last_i,
          node: sw_coord_t'(req_node_i),
          msg_class: req_class_i
      };

  assign rsp_data_o = rsp_beat.data;
  assign rsp_last_o = rsp_beat.last;
  assign rsp_node_o = rsp_beat.node;
  assign rsp_class_o = rsp_beat.msg_class;

  sw_axi_cpl #(
      .CPL_ENTRIES(CPL_ENTRIES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awregion_o(m_axi_awregion_o),
      .m_axi_awtrace_o (m_axi_awtrace_o),
      .m_axi_awidunq_o (m_axi_awidunq_o),
      .m_axi_awakeup_o (m_axi_awakeup_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wtrace_o  (m_axi_wtrace_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_btrace_i  (m_axi_btrace_i),
      .m_axi_bidunq_i  (m_axi_bidunq_i),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_arregion_o(m_axi_arregion_o),
      .m_axi_artrace_o (m_axi_artrace_o),
      .m_axi_aridunq_o (m_axi_aridunq_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rtrace_i  (m_axi_rtrace_i),
      .m_axi_ridunq_i  (m_axi_ridunq_i),
      .req_valid_i     (req_valid_i),
      .req_beat_i      (req_beat),
      .class0_ready_o  (class0_ready_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_beat_o      (rsp_beat),
      .rsp_len_o       (rsp_len_o),
      .entries_used_o  (entries_used_o)
  );

endmodule
