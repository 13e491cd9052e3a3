// ============================================================================
// sw_axi_ni_reset_tb.sv : reset from unknown state of the AXI5 NI netlist
// ============================================================================

module sw_axi_ni_reset_tb
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned MX          = 2,
    parameter int unsigned MY          = 2,
    parameter int unsigned MZ          = 2,
    parameter int unsigned NODE_LSB    = NODE_LSB_DEFAULT,
    parameter int unsigned RD_RECORDS  = RD_RECORDS_DEFAULT,
    parameter int unsigned WR_RECORDS  = WR_RECORDS_DEFAULT,
    parameter int unsigned RD_TAGS     = RD_TAGS_DEFAULT,
    parameter int unsigned WR_TAGS     = WR_TAGS_DEFAULT,
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CLOCK_PS = 3125;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned KNOWN_AFTER = 0;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned INGRESS_SPACE = 8;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned OTHER_W = 2;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  // The clock starts only once reset is asserted. Before that every register
  // of the netlist is unknown, and the macro model reports an unknown read or
  // write enable at any clock edge.
  logic clk = 1'b0;
  logic clock_on = 1'b0;
  logic rst_n = 1'b1;

  always #(CLOCK_PS / 2) clk = clock_on ? ~clk : 1'b0;

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  logic       s_axi_awready;
  logic       s_axi_wready;
  logic       s_axi_bvalid;
  logic       s_axi_arready;
  logic       s_axi_rvalid;
  logic       m_axi_awvalid;
  logic       m_axi_awakeup;
  logic       m_axi_wvalid;
  logic       m_axi_bready;
  logic       m_axi_arvalid;
  logic       m_axi_rready;
  logic       node_tx_tvalid;
  logic       node_rx_tready;
  logic [1:0] node_rx_class_ready;
  logic       pready;
  logic       pslverr;
  logic       irq;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  // Only valids, readies, selects, AWAKEUP and the ingress space are driven.
  // Every payload input (IDs, addresses, data, strobes, responses, packet
  // beats, APB address and data) stays unknown throughout, so a control
  // output that depends on idle data shows.
  sw_axi_ni #(
      .MX         (MX),
      .MY         (MY),
      .MZ         (MZ),
      .NODE_LSB   (NODE_LSB),
      .RD_RECORDS (RD_RECORDS),
      .WR_RECORDS (WR_RECORDS),
      .RD_TAGS    (RD_TAGS),
      .WR_TAGS    (WR_TAGS),
      .CPL_ENTRIES(CPL_ENTRIES)
  ) u_ni (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .s_axi_awvalid_i      (1'b0),
      .s_axi_awready_o      (s_axi_awready),
      .s_axi_awid_i         ('x),
      .s_axi_awaddr_i       ('x),
      .s_axi_awlen_i        ('x),
      .s_axi_awsize_i       ('x),
      .s_axi_awburst_i      ('x),
      .s_axi_awlock_i       (1'bx),
      .s_axi_awcache_i      ('x),
      .s_axi_awprot_i       ('x),
      .s_axi_awqos_i        ('x),
      .s_axi_awregion_i     ('x),
      .s_axi_awtrace_i      (1'bx),
      .s_axi_awidunq_i      (1'bx),
      .s_axi_awakeup_i      (1'b0),
      .s_axi_wvalid_i       (1'b0),
      .s_axi_wready_o       (s_axi_wready),
      .s_axi_wdata_i        ('x),
      .s_axi_wstrb_i        ('x),
      .s_axi_wlast_i        (1'bx),
      .s_axi_wtrace_i       (1'bx),
      .s_axi_bvalid_o       (s_axi_bvalid),
      .s_axi_bready_i       (1'b1),
      .s_axi_bid_o          (),
      .s_axi_bresp_o        (),
      .s_axi_btrace_o       (),
      .s_axi_bidunq_o       (),
      .s_axi_arvalid_i      (1'b0),
      .s_axi_arready_o      (s_axi_arready),
      .s_axi_arid_i         ('x),
      .s_axi_araddr_i       ('x),
      .s_axi_arlen_i        ('x),
      .s_axi_arsize_i       ('x),
      .s_axi_arburst_i      ('x),
      .s_axi_arlock_i       (1'bx),
      .s_axi_arcache_i      ('x),
      .s_axi_arprot_i       ('x),
      .s_axi_arqos_i        ('x),
      .s_axi_arregion_i     ('x),
      .s_axi_artrace_i      (1'bx),
      .s_axi_aridunq_i      (1'bx),
      .s_axi_rvalid_o       (s_axi_rvalid),
      .s_axi_rready_i       (1'b1),
      .s_axi_rid_o          (),
      .s_axi_rdata_o        (),
      .s_axi_rresp_o        (),
      .s_axi_rlast_o        (),
      .s_axi_rtrace_o       (),
      .s_axi_ridunq_o       (),
      .m_axi_awvalid_o      (m_axi_awvalid),
      .m_axi_awready_i      (1'b1),
      .m_axi_awid_o         (),
      .m_axi_awaddr_o       (),
      .m_axi_awlen_o        (),
      .m_axi_awsize_o       (),
      .m_axi_awburst_o      (),
      .m_axi_awlock_o       (),
      .m_axi_awcache_o      (),
      .m_axi_awprot_o       (),
      .m_axi_awqos_o        (),
      .m_axi_awregion_o     (),
      .m_axi_awtrace_o      (),
      .m_axi_awidunq_o      (),
      .m_axi_awakeup_o      (m_axi_awakeup),
      .m_axi_wvalid_o       (m_axi_wvalid),
      .m_axi_wready_i       (1'b1),
      .m_axi_wdata_o        (),
      .m_axi_wstrb_o        (),
      .m_axi_wlast_o        (),
      .m_axi_wtrace_o       (),
      .m_axi_bvalid_i       (1'b0),
      .m_axi_bready_o       (m_axi_bready),
      .m_axi_bid_i          ('x),
      .m_axi_bresp_i        ('x),
      .m_axi_btrace_i       (1'bx),
      .m_axi_bidunq_i       (1'bx),
      .m_axi_arvalid_o      (m_axi_arvalid),
      .m_axi_arready_i      (1'b1),
      .m_axi_arid_o         (),
      .m_axi_araddr_o       (),
      .m_axi_arlen_o        (),
      .m_axi_arsize_o       (),
      .m_axi_arburst_o      (),
      .m_axi_arlock_o       (),
      .m_axi_arcache_o      (),
      .m_axi_arprot_o       (),
      .m_axi_arqos_o        (),
      .m_axi_arregion_o     (),
      .m_axi_artrace_o      (),
      .m_axi_aridunq_o      (),
      .m_axi_rvalid_i       (1'b0),
      .m_axi_rready_o       (m_axi_rready),
      .m_axi_rid_i          ('x),
      .m_axi_rdata_i        ('x),
      .m_axi_rresp_i        ('x),
      .m_axi_rlast_i        (1'bx),
      .m_axi_rtrace_i       (1'bx),
      .m_axi_ridunq_i       (1'bx),
      .node_tx_tvalid_o     (node_tx_tvalid),
      .node_tx_tready_i     (1'b1),
      .node_tx_tdata_o      (),
      .node_tx_tlast_o      (),
      .node_tx_tdest_o      (),
      .node_tx_tuser_o      (),
      .node_tx_space_i      ({NUM_CLASSES{SPACE_W'(INGRESS_SPACE)}}),
      .node_rx_tvalid_i     (1'b0),
      .node_rx_tready_o     (node_rx_tready),
      .node_rx_tdata_i      ('x),
      .node_rx_tlast_i      (1'bx),
      .node_rx_tid_i        ('x),
      .node_rx_tuser_i      (1'bx),
      .node_rx_class_ready_o(node_rx_class_ready),
      .psel_i               (1'b0),
      .penable_i            (1'b0),
      .pwrite_i             (1'bx),
      .paddr_i              ('x),
      .pwdata_i             ('x),
      .pstrb_i              ('x),
      .pprot_i              ('x),
      .prdata_o             (),
      .pready_o             (pready),
      .pslverr_o            (pslverr),
      .irq_o                (irq)
  );

  // --------------------------------------------------------------------------
  // Output groups
  // --------------------------------------------------------------------------
  // Outputs that the datasheet holds low in reset, and the further control
  // outputs that must be known once reset is asserted.
  string low_names[LOW_W] = '{
      "s_axi_awready_o",
      "s_axi_wready_o",
      "s_axi_bvalid_o",
      "s_axi_arready_o",
      "s_axi_rvalid_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "node_tx_tvalid_o",
      "node_rx_tready_o",
      "node_rx_class_ready_o[0]",
      "node_rx_class_ready_o[1]",
      "pready_o",
      "irq_o"
  };
  string other_names[OTHER_W] = '{"pslverr_o", "m_axi_awakeup_o"};

  logic [LOW_W-1:0] low_group;
  logic [OTHER_W-1:0] other_group;

  assign low_group = {
    irq,
    pready,
    node_rx_class_ready[1],
    node_rx_class_ready[0],
    node_rx_tready,
    node_tx_tvalid,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    s_axi_rvalid,
    s_axi_arready,
    s_axi_bvalid,
    s_axi_wready,
    s_axi_awready
  };
  assign other_group = {m_axi_awakeup, pslverr};

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned samples = 0;

  task automatic check_sample(string phase, bit in_reset, bit need_known);
    samples++;
    for (int i = 0; i < LOW_W; i++) begin
      if (in_reset && low_group[i] !== 1'b0) begin
        errors++;
        $error("%s: %s is %b in reset, must be 0", phase, low_names[i], low_group[i]);
      end else if (need_known && $isunknown(low_group[i])) begin
        errors++;
        $error("%s: %s is %b", phase, low_names[i], low_group[i]);
      end
    end
    for (int i = 0; i < OTHER_W; i++) begin
      if (need_known && $isunknown(other_group[i])) begin
        errors++;
        $error("%s: %s is %b", phase, other_names[i], other_group[i]);
      end
    end
  endtask

  initial begin
    // Unknown start: every register of the netlist is X
    #(CLOCK_PS);
    if (!$isunknown(low_group)) begin
      errors++;
      $error("control outputs known before reset (%b), so the start was not unknown", low_group);
    end

    // Asynchronous reset assertion, then the clock
    rst_n = 1'b0;
    #(CLOCK_PS / 8);
    check_sample("at reset assertion", 1'b1, 1'b1);
    clock_on = 1'b1;
    for (int c = 0; c < RESET_CYCLES; c++) begin
      @(posedge clk);
      #(CLOCK_PS / 4);
      check_sample($sformatf("reset cycle %0d", c), 1'b1, 1'b1);
    end

    // Release away from the rising edge, then every control output known
    @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CHECK_CYCLES; c++) begin
      @(posedge clk);
      #(CLOCK_PS / 4);
      check_sample($sformatf("cycle %0d after reset", c), 1'b0, c >= KNOWN_AFTER);
    end

    if (errors == 0) begin
      $display(
          "RESET-X PASS: %0d + %0d outputs, %0d reset cycles, known from cycle %0d, %0d cycles checked after reset, %0d samples",
          LOW_W, OTHER_W, RESET_CYCLES, KNOWN_AFTER, CHECK_CYCLES, samples);
    end else begin
      $display("RESET-X FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
