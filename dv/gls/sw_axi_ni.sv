// ============================================================================
// sw_axi_ni.sv : gate-level stand-in for the AXI5 network interface
// ============================================================================

// Compiled in place of the RTL interface, so the unchanged AXI5 mesh testbench
// builds the tiles of GATE_TILES from the synthesized netlist (module
// sw_axi_ni_gate). The netlist keeps the register-file macros as cells, which
// the project's macro model simulates.

module sw_axi_ni
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned MX          = MAX_MX,
    parameter int unsigned MY          = MAX_MY,
    parameter int unsigned MZ          = MAX_MZ,
    parameter int unsigned NODE_LSB    = NODE_LSB_DEFAULT,
    parameter int unsigned RD_RECORDS  = RD_RECORDS_DEFAULT,
    parameter int unsigned WR_RECORDS  = WR_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS     = RD_TAGS_DEFAULT,
    parameter int unsigned WR_TAGS     = WR_TAGS_DEFAULT,
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic irq_o,

    // Subordinate port, write address
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [ AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic [AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic                  s_axi_awlock_i,
    input  logic [           3:0] s_axi_awcache_i,
    input  logic [           2:0] s_axi_awprot_i,
    input  logic [           3:0] s_axi_awqos_i,
    input  logic [           3:0] s_axi_awregion_i,
    input  logic                  s_axi_awtrace_i,
    input  logic                  s_axi_awidunq_i,
    input  logic                  s_axi_awakeup_i,

    // Subordinate port, write data
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    input  logic                  s_axi_wtrace_i,

    // Subordinate port, write response
    output logic                s_axi_bvalid_o,
    input  logic                s_axi_bready_i,
    output logic [AXI_ID_W-1:0] s_axi_bid_o,
    output logic [         1:0] s_axi_bresp_o,
    output logic                s_axi_btrace_o,
    output logic                s_axi_bidunq_o,

    // Subordinate port, read address
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic [AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    input  logic                  s_axi_arlock_i,
    input  logic [           3:0] s_axi_arcache_i,
    input  logic [           2:0] s_axi_arprot_i,
    input  logic [           3:0] s_axi_arqos_i,
    input  logic [           3:0] s_axi_arregion_i,
    input  logic                  s_axi_artrace_i,
    input  logic                  s_axi_aridunq_i,

    // Subordinate port, read data
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_rtrace_o,
    output logic                  s_axi_ridunq_o,

    // Manager port, write address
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

    // Manager port, write data
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wtrace_o,

    // Manager port, write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [CPL_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_btrace_i,
    input  logic                m_axi_bidunq_i,

    // Manager port, read address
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

    // Manager port, read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  CPL_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rtrace_i,
    input  logic                  m_axi_ridunq_i,

    // Node ingress
    output logic                                node_tx_tvalid_o,
    input  logic                                node_tx_tready_i,
    output logic [ AXI_DATA_W-1:0]              node_tx_tdata_o,
    output logic                                node_tx_tlast_o,
    output logic [    COORD_W-1:0]              node_tx_tdest_o,
    output logic                                node_tx_tuser_o,
    input  logic [NUM_CLASSES-1:0][SPACE_W-1:0] node_tx_space_i,

    // Node egress
    input  logic                   node_rx_tvalid_i,
    output logic                   node_rx_tready_o,
    input  logic [ AXI_DATA_W-1:0] node_rx_tdata_i,
    input  logic                   node_rx_tlast_i,
    input  logic [    COORD_W-1:0] node_rx_tid_i,
    input  logic                   node_rx_tuser_i,
    output logic [NUM_CLASSES-1:0] node_rx_class_ready_o,

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o
);

  // --------------------------------------------------------------------------
  // Build of the netlist
  // --------------------------------------------------------------------------
  `include "sw_axi_ni_gate_build.svh"

  if (MX != GATE_MX || MY != GATE_MY || MZ != GATE_MZ || NODE_LSB != GATE_NODE_LSB ||
      RD_RECORDS != GATE_RD_RECORDS || WR_RECORDS != GATE_WR_RECORDS ||
      RD_TAGS != GATE_RD_TAGS || WR_TAGS != GATE_WR_TAGS ||
      CPL_ENTRIES != GATE_CPL_ENTRIES) begin : g_bad_build
    $error(
        "sw_axi_ni: netlist built for %0dx%0dx%0d, NODE_LSB %0d, records %0d/%0d, tags %0d/%0d, entries %0d",
        GATE_MX,
        GATE_MY,
        GATE_MZ,
        GATE_NODE_LSB,
        GATE_RD_RECORDS,
        GATE_WR_RECORDS,
        GATE_RD_TAGS,
        GATE_WR_TAGS,
        GATE_CPL_ENTRIES
    );
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  sw_axi_ni_gate u_gate (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .irq_o                (irq_o),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready_o),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (s_axi_awlock_i),
      .s_axi_awcache_i      (s_axi_awcache_i),
      .s_axi_awprot_i       (s_axi_awprot_i),
      .s_axi_awqos_i        (s_axi_awqos_i),
      .s_axi_awregion_i     (s_axi_awregion_i),
      .s_axi_awtrace_i      (s_axi_awtrace_i),
      .s_axi_awidunq_i      (s_axi_awidunq_i),
      .s_axi_awakeup_i      (s_axi_awakeup_i),
      .s_axi_wvalid_i       (s_axi_wvalid_i),
      .s_axi_wready_o       (s_axi_wready_o),
      .s_axi_wdata_i        (s_axi_wdata_i),
      .s_axi_wstrb_i        (s_axi_wstrb_i),
      .s_axi_wlast_i        (s_axi_wlast_i),
      .s_axi_wtrace_i       (s_axi_wtrace_i),
      .s_axi_bvalid_o       (s_axi_bvalid_o),
      .s_axi_bready_i       (s_axi_bready_i),
      .s_axi_bid_o          (s_axi_bid_o),
      .s_axi_bresp_o        (s_axi_bresp_o),
      .s_axi_btrace_o       (s_axi_btrace_o),
      .s_axi_bidunq_o       (s_axi_bidunq_o),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready_o),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (s_axi_arlock_i),
      .s_axi_arcache_i      (s_axi_arcache_i),
      .s_axi_arprot_i       (s_axi_arprot_i),
      .s_axi_arqos_i        (s_axi_arqos_i),
      .s_axi_arregion_i     (s_axi_arregion_i),
      .s_axi_artrace_i      (s_axi_artrace_i),
      .s_axi_aridunq_i      (s_axi_aridunq_i),
      .s_axi_rvalid_o       (s_axi_rvalid_o),
      .s_axi_rready_i       (s_axi_rready_i),
      .s_axi_rid_o          (s_axi_rid_o),
      .s_axi_rdata_o        (s_axi_rdata_o),
      .s_axi_rresp_o        (s_axi_rresp_o),
      .s_axi_rlast_o        (s_axi_rlast_o),
      .s_axi_rtrace_o       (s_axi_rtrace_o),
      .s_axi_ridunq_o       (s_axi_ridunq_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awlock_o       (m_axi_awlock_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_awqos_o        (m_axi_awqos_o),
      .m_axi_awregion_o     (m_axi_awregion_o),
      .m_axi_awtrace_o      (m_axi_awtrace_o),
      .m_axi_awidunq_o      (m_axi_awidunq_o),
      .m_axi_awakeup_o      (m_axi_awakeup_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_wtrace_o       (m_axi_wtrace_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_btrace_i       (m_axi_btrace_i),
      .m_axi_bidunq_i       (m_axi_bidunq_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arlock_o       (m_axi_arlock_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_arqos_o        (m_axi_arqos_o),
      .m_axi_arregion_o     (m_axi_arregion_o),
      .m_axi_artrace_o      (m_axi_artrace_o),
      .m_axi_aridunq_o      (m_axi_aridunq_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .m_axi_rtrace_i       (m_axi_rtrace_i),
      .m_axi_ridunq_i       (m_axi_ridunq_i),
      .node_tx_tvalid_o     (node_tx_tvalid_o),
      .node_tx_tready_i     (node_tx_tready_i),
      .node_tx_tdata_o      (node_tx_tdata_o),
      .node_tx_tlast_o      (node_tx_tlast_o),
      .node_tx_tdest_o      (node_tx_tdest_o),
      .node_tx_tuser_o      (node_tx_tuser_o),
      .node_tx_space_i      (node_tx_space_i),
      .node_rx_tvalid_i     (node_rx_tvalid_i),
      .node_rx_tready_o     (node_rx_tready_o),
      .node_rx_tdata_i      (node_rx_tdata_i),
      .node_rx_tlast_i      (node_rx_tlast_i),
      .node_rx_tid_i        (node_rx_tid_i),
      .node_rx_tuser_i      (node_rx_tuser_i),
      .node_rx_class_ready_o(node_rx_class_ready_o),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o)
  );

  // The gate-level makefile counts these lines to confirm the binding
  initial $display("GATE-LEVEL AXI NI %m");

endmodule
