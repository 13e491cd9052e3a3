// ============================================================================
// sw_axi_cpl_tb.sv : completer with flat packet ports
// ============================================================================

// The manager port signals carry no direction suffix, so that the AXI models
// of the testbench find them by prefix.
module sw_axi_cpl_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  CPL_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic [           3:0] m_axi_awregion,
    output logic                  m_axi_awtrace,
    output logic                  m_axi_awidunq,
    output logic                  m_axi_awakeup,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wtrace,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  CPL_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_btrace,
    input  logic                  m_axi_bidunq,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  CPL_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic [           3:0] m_axi_arregion,
    output logic                  m_axi_artrace,
    output logic                  m_axi_aridunq,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  CPL_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rtrace,
    input  logic                  m_axi_ridunq,
    input  logic                  req_valid_i,
    input  logic [AXI_DATA_W-1:0] req_data_i,
    input  logic                  req_last_i,
    input  logic [   COORD_W-1:0] req_node_i,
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

  // Hold the unit in reset until the testbench's reset is seen, because a
  // random start state may leave rst_ni high before that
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
          msg_class: CLASS_REQ
      };

  sw_axi_cpl #(
      .CPL_ENTRIES(CPL_ENTRIES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (unit_rst_n),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awlock_o  (m_axi_awlock),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awqos_o   (m_axi_awqos),
      .m_axi_awregion_o(m_axi_awregion),
      .m_axi_awtrace_o (m_axi_awtrace),
      .m_axi_awidunq_o (m_axi_awidunq),
      .m_axi_awakeup_o (m_axi_awakeup),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wtrace_o  (m_axi_wtrace),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_btrace_i  (m_axi_btrace),
      .m_axi_bidunq_i  (m_axi_bidunq),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arlock_o  (m_axi_arlock),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_arqos_o   (m_axi_arqos),
      .m_axi_arregion_o(m_axi_arregion),
      .m_axi_artrace_o (m_axi_artrace),
      .m_axi_aridunq_o (m_axi_aridunq),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rtrace_i  (m_axi_rtrace),
      .m_axi_ridunq_i  (m_axi_ridunq),
      .req_valid_i     (req_valid_i),
      .req_beat_i      (req_beat),
      .class0_ready_o  (class0_ready_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_beat_o      (rsp_beat),
      .rsp_len_o       (rsp_len_o),
      .entries_used_o  (entries_used_o)
  );

  assign rsp_data_o  = rsp_beat.data;
  assign rsp_last_o  = rsp_beat.last;
  assign rsp_node_o  = rsp_beat.node;
  assign rsp_class_o = rsp_beat.msg_class;

endmodule
