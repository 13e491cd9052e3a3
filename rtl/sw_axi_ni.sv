// ============================================================================
// sw_axi_ni.sv : AXI5 network interface of one tile
// ============================================================================

`include "sw_assert.svh"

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
  // Parameter checks
  // --------------------------------------------------------------------------
  function automatic bit pool_ok(int unsigned size, int unsigned low, int unsigned high);
    return size >= low && size <= high && (size & (size - 1)) == 0;
  endfunction

  if (MX < 1 || MX > MAX_MX || MY < 1 || MY > MAX_MY || MZ < 1 || MZ > MAX_MZ) begin : g_bad_mesh
    $error("sw_axi_ni: mesh size %0dx%0dx%0d out of range", MX, MY, MZ);
  end
  if (NODE_LSB < PAGE_LSB || NODE_LSB + COORD_W > AXI_ADDR_W) begin : g_bad_node_lsb
    $error("sw_axi_ni: NODE_LSB %0d out of range", NODE_LSB);
  end
  if (!pool_ok(
          RD_RECORDS, 2, MAX_RECORDS
      ) || !pool_ok(
          WR_RECORDS, 2, MAX_RECORDS
      )) begin : g_bad_records
    $error("sw_axi_ni: record pools must be powers of two from 2 to %0d", MAX_RECORDS);
  end
  if (!pool_ok(RD_TAGS, 2, MAX_TAGS) || !pool_ok(WR_TAGS, 2, MAX_TAGS)) begin : g_bad_tags
    $error("sw_axi_ni: tag pools must be powers of two from 2 to %0d", MAX_TAGS);
  end
  if (!pool_ok(CPL_ENTRIES, 4, MAX_ENTRIES)) begin : g_bad_entries
    $error("sw_axi_ni: CPL_ENTRIES must be a power of two from 4 to %0d", MAX_ENTRIES);
  end

  // --------------------------------------------------------------------------
  // Packet streams between the paths and the node port
  // --------------------------------------------------------------------------
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  sw_axi_beat_t                 rd_req_beat;
  logic         [PKT_LEN_W-1:0] rd_req_len;

  logic                         wr_req_valid;
  logic                         wr_req_ready;
  sw_axi_beat_t                 wr_req_beat;
  logic         [PKT_LEN_W-1:0] wr_req_len;

  logic                         cpl_rsp_valid;
  logic                         cpl_rsp_ready;
  sw_axi_beat_t                 cpl_rsp_beat;
  logic         [PKT_LEN_W-1:0] cpl_rsp_len;

  logic                         rd_rsp_valid;
  sw_axi_beat_t                 rd_rsp_beat;
  logic                         wr_rsp_valid;
  sw_axi_beat_t                 wr_rsp_beat;
  logic                         cpl_req_valid;
  sw_axi_beat_t                 cpl_req_beat;
  logic                         cpl_class0_ready;

  // --------------------------------------------------------------------------
  // Status toward the register block
  // --------------------------------------------------------------------------
  sw_axi_err_t                  rd_err_req;
  sw_axi_err_t                  rd_err_rsp;
  sw_axi_err_t                  wr_err_req;
  sw_axi_err_t                  wr_err_rsp;
  logic         [          4:0] rd_records_used;
  logic         [          4:0] wr_records_used;
  logic         [          5:0] rd_tags_used;
  logic         [          5:0] wr_tags_used;
  logic         [          4:0] cpl_entries_used;

  // --------------------------------------------------------------------------
  // Read path
  // --------------------------------------------------------------------------
  sw_axi_rd_path #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .RD_RECORDS(RD_RECORDS),
      .RD_TAGS   (RD_TAGS)
  ) u_rd_path (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axi_arvalid_i (s_axi_arvalid_i),
      .s_axi_arready_o (s_axi_arready_o),
      .s_axi_arid_i    (s_axi_arid_i),
      .s_axi_araddr_i  (s_axi_araddr_i),
      .s_axi_arlen_i   (s_axi_arlen_i),
      .s_axi_arsize_i  (s_axi_arsize_i),
      .s_axi_arburst_i (s_axi_arburst_i),
      .s_axi_arlock_i  (s_axi_arlock_i),
      .s_axi_arcache_i (s_axi_arcache_i),
      .s_axi_arprot_i  (s_axi_arprot_i),
      .s_axi_arqos_i   (s_axi_arqos_i),
      .s_axi_arregion_i(s_axi_arregion_i),
      .s_axi_artrace_i (s_axi_artrace_i),
      .s_axi_aridunq_i (s_axi_aridunq_i),
      .s_axi_rvalid_o  (s_axi_rvalid_o),
      .s_axi_rready_i  (s_axi_rready_i),
      .s_axi_rid_o     (s_axi_rid_o),
      .s_axi_rdata_o   (s_axi_rdata_o),
      .s_axi_rresp_o   (s_axi_rresp_o),
      .s_axi_rlast_o   (s_axi_rlast_o),
      .s_axi_rtrace_o  (s_axi_rtrace_o),
      .s_axi_ridunq_o  (s_axi_ridunq_o),
      .req_valid_o     (rd_req_valid),
      .req_ready_i     (rd_req_ready),
      .req_beat_o      (rd_req_beat),
      .req_len_o       (rd_req_len),
      .rsp_valid_i     (rd_rsp_valid),
      .rsp_beat_i      (rd_rsp_beat),
      .err_req_o       (rd_err_req),
      .err_rsp_o       (rd_err_rsp),
      .records_used_o  (rd_records_used),
      .tags_used_o     (rd_tags_used)
  );

  // --------------------------------------------------------------------------
  // Write path
  // --------------------------------------------------------------------------
  sw_axi_wr_path #(
      .MX        (MX),
      .MY        (MY),
      .MZ        (MZ),
      .NODE_LSB  (NODE_LSB),
      .WR_RECORDS(WR_RECORDS),
      .WR_TAGS   (WR_TAGS)
  ) u_wr_path (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .req_valid_o     (wr_req_valid),
      .req_ready_i     (wr_req_ready),
      .req_beat_o      (wr_req_beat),
      .req_len_o       (wr_req_len),
      .rsp_valid_i     (wr_rsp_valid),
      .rsp_beat_i      (wr_rsp_beat),
      .err_req_o       (wr_err_req),
      .err_rsp_o       (wr_err_rsp),
      .records_used_o  (wr_records_used),
      .tags_used_o     (wr_tags_used)
  );

  // --------------------------------------------------------------------------
  // Completer
  // --------------------------------------------------------------------------
  sw_axi_cpl #(
      .CPL_ENTRIES(CPL_ENTRIES)
  ) u_cpl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .req_valid_i     (cpl_req_valid),
      .req_beat_i      (cpl_req_beat),
      .class0_ready_o  (cpl_class0_ready),
      .rsp_valid_o     (cpl_rsp_valid),
      .rsp_ready_i     (cpl_rsp_ready),
      .rsp_beat_o      (cpl_rsp_beat),
      .rsp_len_o       (cpl_rsp_len),
      .entries_used_o  (cpl_entries_used)
  );

  // --------------------------------------------------------------------------
  // Injection and ejection
  // --------------------------------------------------------------------------
  sw_axi_port u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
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
      .rd_req_valid_i       (rd_req_valid),
      .rd_req_ready_o       (rd_req_ready),
      .rd_req_beat_i        (rd_req_beat),
      .rd_req_len_i         (rd_req_len),
      .wr_req_valid_i       (wr_req_valid),
      .wr_req_ready_o       (wr_req_ready),
      .wr_req_beat_i        (wr_req_beat),
      .wr_req_len_i         (wr_req_len),
      .cpl_rsp_valid_i      (cpl_rsp_valid),
      .cpl_rsp_ready_o      (cpl_rsp_ready),
      .cpl_rsp_beat_i       (cpl_rsp_beat),
      .cpl_rsp_len_i        (cpl_rsp_len),
      .rd_rsp_valid_o       (rd_rsp_valid),
      .rd_rsp_beat_o        (rd_rsp_beat),
      .wr_rsp_valid_o       (wr_rsp_valid),
      .wr_rsp_beat_o        (wr_rsp_beat),
      .cpl_req_valid_o      (cpl_req_valid),
      .cpl_req_beat_o       (cpl_req_beat),
      .cpl_class0_ready_i   (cpl_class0_ready)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  sw_axi_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .rd_err_req_i      (rd_err_req),
      .rd_err_rsp_i      (rd_err_rsp),
      .wr_err_req_i      (wr_err_req),
      .wr_err_rsp_i      (wr_err_rsp),
      .rd_records_used_i (rd_records_used),
      .wr_records_used_i (wr_records_used),
      .rd_tags_used_i    (rd_tags_used),
      .wr_tags_used_i    (wr_tags_used),
      .cpl_entries_used_i(cpl_entries_used)
  );

  // The subordinate port accepts transfers whenever its readies are high, so
  // the wakeup hint has no use here.
  logic unused_inputs;
  assign unused_inputs = s_axi_awakeup_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_KNOWN(a_handshakes_known, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                        s_axi_arready_o, s_axi_rvalid_o, m_axi_awvalid_o,
                                        m_axi_wvalid_o, m_axi_bready_o, m_axi_arvalid_o,
                                        m_axi_rready_o, node_tx_tvalid_o, node_rx_tready_o,
                                        node_rx_class_ready_o, irq_o})
  `SW_ASSERT(a_manager_aw_unique, m_axi_awvalid_o |-> m_axi_awidunq_o)
  `SW_ASSERT(a_manager_ar_unique, m_axi_arvalid_o |-> m_axi_aridunq_o)

endmodule
