// ============================================================================
// sw_hbl_mgmt_tb.sv : management channel with flat message ports
// ============================================================================

module sw_hbl_mgmt_tb
  import sw_pkg::*;
  import sw_hbl_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     MSG_W-1:0] msg_i,
    input  logic                  send_i,
    output logic                  copy_end_o,
    output logic [MGMT_LANES-1:0] bond_mgmt_o,
    input  logic [MGMT_LANES-1:0] bond_mgmt_i,
    output logic                  msg_valid_o,
    output logic [     MSG_W-1:0] msg_o,
    output logic [MGMT_LANES-1:0] lane_good_o
);

  sw_hbl_msg_t msg;

  sw_hbl_mgmt u_mgmt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .msg_i      (sw_hbl_msg_t'(msg_i)),
      .send_i     (send_i),
      .copy_end_o (copy_end_o),
      .bond_mgmt_o(bond_mgmt_o),
      .bond_mgmt_i(bond_mgmt_i),
      .msg_valid_o(msg_valid_o),
      .msg_o      (msg),
      .lane_good_o(lane_good_o)
  );

  assign msg_o = msg;

endmodule
