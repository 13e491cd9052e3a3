// ============================================================================
// sw_node.sv : gate-level stand-in for the node
// ============================================================================

// Compiled in place of the RTL node, so the unchanged mesh builds every node
// from the synthesized netlist (module sw_node_gate).

module sw_node
  import sw_pkg::*;
#(
    parameter int unsigned MX            = MAX_MX,
    parameter int unsigned MY            = MAX_MY,
    parameter int unsigned MZ            = MAX_MZ,
    parameter bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input logic      clk_i,
    input logic      rst_ni,
    input sw_coord_t node_coord_i,

    // Router links
    input  sw_flit_t   [NUM_DIRS-1:0] link_flit_i,
    output sw_credit_t [NUM_DIRS-1:0] link_credit_o,
    output sw_flit_t   [NUM_DIRS-1:0] link_flit_o,
    input  sw_credit_t [NUM_DIRS-1:0] link_credit_i,

    // Sideband links
    input  sw_sb_link_t [NUM_DIRS-1:0] sb_i,
    output sw_sb_link_t [NUM_DIRS-1:0] sb_o,

    // AXI4-Stream ingress
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,
    input  logic [FLIT_DATA_W-1:0] s_axis_tdata_i,
    input  logic                   s_axis_tlast_i,
    input  logic [    COORD_W-1:0] s_axis_tdest_i,
    input  logic [            0:0] s_axis_tuser_i,

    // Per-class flow control
    output logic [NUM_CLASSES-1:0][SPACE_W-1:0] s_axis_space_o,
    input  logic [NUM_CLASSES-1:0]              m_axis_class_ready_i,

    // AXI4-Stream egress
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [FLIT_DATA_W-1:0] m_axis_tdata_o,
    output logic                   m_axis_tlast_o,
    output logic [    COORD_W-1:0] m_axis_tid_o,
    output logic [            0:0] m_axis_tuser_o,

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
    output logic                  pslverr_o,

    // Temperature sensor and interrupt
    input  logic [TEMP_W-1:0] temp_code_i,
    output logic              irq_o
);

  // --------------------------------------------------------------------------
  // Build of the netlist
  // --------------------------------------------------------------------------
  `include "sw_node_gate_build.svh"

  if (MX != GATE_MX || MY != GATE_MY || MZ != GATE_MZ || THERMAL_EN != GATE_THERMAL_EN ||
      NONMINIMAL_EN != GATE_NONMINIMAL_EN) begin : g_bad_build
    $error(
        "sw_node: netlist built for %0dx%0dx%0d, thermal %0d, non-minimal %0d",
        GATE_MX,
        GATE_MY,
        GATE_MZ,
        GATE_THERMAL_EN,
        GATE_NONMINIMAL_EN
    );
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  sw_node_gate u_gate (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .node_coord_i        (node_coord_i),
      .link_flit_i         (link_flit_i),
      .link_credit_o       (link_credit_o),
      .link_flit_o         (link_flit_o),
      .link_credit_i       (link_credit_i),
      .sb_i                (sb_i),
      .sb_o                (sb_o),
      .s_axis_tvalid_i     (s_axis_tvalid_i),
      .s_axis_tready_o     (s_axis_tready_o),
      .s_axis_tdata_i      (s_axis_tdata_i),
      .s_axis_tlast_i      (s_axis_tlast_i),
      .s_axis_tdest_i      (s_axis_tdest_i),
      .s_axis_tuser_i      (s_axis_tuser_i),
      .s_axis_space_o      (s_axis_space_o),
      .m_axis_class_ready_i(m_axis_class_ready_i),
      .m_axis_tvalid_o     (m_axis_tvalid_o),
      .m_axis_tready_i     (m_axis_tready_i),
      .m_axis_tdata_o      (m_axis_tdata_o),
      .m_axis_tlast_o      (m_axis_tlast_o),
      .m_axis_tid_o        (m_axis_tid_o),
      .m_axis_tuser_o      (m_axis_tuser_o),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .temp_code_i         (temp_code_i),
      .irq_o               (irq_o)
  );

  // --------------------------------------------------------------------------
  // Controller state word
  // --------------------------------------------------------------------------
  // The mesh monitor reads ctrl_state of the root. The netlist has no such
  // net, so the word is read from the controller's registers through the
  // register record of the synthesis run.
  sw_state_word_t ctrl_state;

  `include "sw_node_gate_probe.svh"

  // The gate-level makefile counts these lines to confirm the binding
  initial $display("GATE-LEVEL NODE %m");

endmodule
