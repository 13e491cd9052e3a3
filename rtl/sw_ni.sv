// ============================================================================
// sw_ni.sv : network interface on the local port
// ============================================================================

`include "sw_assert.svh"

module sw_ni
  import sw_pkg::*;
#(
    parameter int unsigned MX            = MAX_MX,
    parameter int unsigned MY            = MAX_MY,
    parameter int unsigned MZ            = MAX_MZ,
    parameter bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  sw_coord_t                                     node_coord_i,
    input  logic                                          s_axis_tvalid_i,
    output logic                                          s_axis_tready_o,
    input  logic           [FLIT_DATA_W-1:0]              s_axis_tdata_i,
    input  logic                                          s_axis_tlast_i,
    input  logic           [    COORD_W-1:0]              s_axis_tdest_i,
    input  logic           [            0:0]              s_axis_tuser_i,
    output logic           [NUM_CLASSES-1:0][SPACE_W-1:0] s_axis_space_o,
    output logic                                          m_axis_tvalid_o,
    input  logic                                          m_axis_tready_i,
    output logic           [FLIT_DATA_W-1:0]              m_axis_tdata_o,
    output logic                                          m_axis_tlast_o,
    output logic           [    COORD_W-1:0]              m_axis_tid_o,
    output logic           [            0:0]              m_axis_tuser_o,
    input  logic           [NUM_CLASSES-1:0]              m_axis_class_ready_i,
    output sw_flit_t                                      inj_flit_o,
    input  sw_credit_t                                    inj_credit_i,
    input  sw_flit_t                                      ej_flit_i,
    output sw_credit_t                                    ej_credit_o,
    input  sw_state_word_t                                state_i,
    input  logic           [     TEMP_W-1:0]              temp_i,
    output logic           [ NUM_EPOCHS-1:0]              idle_o,
    output logic                                          epoch_o,
    output logic                                          throttle_active_o,
    output logic                                          err_runt_o,
    output logic                                          err_long_o,
    output logic                                          err_dest_o
);

  // --------------------------------------------------------------------------
  // Throttle
  // --------------------------------------------------------------------------
  logic start_ok;
  logic charge;

  sw_ni_throttle #(
      .THERMAL_EN(THERMAL_EN)
  ) u_throttle (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .throttle_i(state_i.throttle),
      .t_l_i     (state_i.t_l),
      .floor_i   (state_i.floor),
      .temp_i    (temp_i),
      .charge_i  (charge),
      .start_ok_o(start_ok),
      .active_o  (throttle_active_o)
  );

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------
  logic [NUM_EPOCHS-1:0] ingress_idle;

  sw_ni_ingress #(
      .MX           (MX),
      .MY           (MY),
      .MZ           (MZ),
      .THERMAL_EN   (THERMAL_EN),
      .NONMINIMAL_EN(NONMINIMAL_EN)
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_coord_i   (node_coord_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .inj_flit_o     (inj_flit_o),
      .inj_credit_i   (inj_credit_i),
      .state_i        (state_i),
      .start_ok_i     (start_ok),
      .charge_o       (charge),
      .idle_o         (ingress_idle),
      .space_o        (s_axis_space_o),
      .epoch_o        (epoch_o),
      .err_runt_o     (err_runt_o),
      .err_long_o     (err_long_o),
      .err_dest_o     (err_dest_o)
  );

  // --------------------------------------------------------------------------
  // Egress
  // --------------------------------------------------------------------------
  logic [NUM_EPOCHS-1:0] egress_idle;

  sw_ni_egress #(
      .THERMAL_EN(THERMAL_EN)
  ) u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ej_flit_i      (ej_flit_i),
      .ej_credit_o    (ej_credit_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .class_ready_i  (m_axis_class_ready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tid_o   (m_axis_tid_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .idle_o         (egress_idle)
  );

  assign idle_o = ingress_idle & egress_idle;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_error_one_hot, $onehot0({err_runt_o, err_long_o, err_dest_o}))
  `SW_ASSERT(a_adopted_set_busy, !idle_o[epoch_o])

endmodule
