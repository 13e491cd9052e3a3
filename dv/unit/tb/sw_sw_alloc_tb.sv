// ============================================================================
// sw_sw_alloc_tb.sv : flat-port top of the switch allocator
// ============================================================================

module sw_sw_alloc_tb
  import sw_pkg::*;
#(
    parameter  int unsigned NUM_VCS    = MAX_VCS,
    localparam int unsigned NUM_INPUTS = NUM_PORTS * NUM_VCS
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [       NUM_INPUTS-1:0] req_i,
    input  logic [       NUM_INPUTS-1:0] req_spec_i,
    input  logic [NUM_INPUTS*PORT_W-1:0] req_port_i,
    input  logic [ NUM_INPUTS*AGE_W-1:0] age_i,
    input  logic [       NUM_INPUTS-1:0] va_grant_i,
    output logic [        NUM_PORTS-1:0] in_grant_o,
    output logic [   NUM_PORTS*VC_W-1:0] in_grant_vc_o,
    output logic [        NUM_PORTS-1:0] out_grant_o,
    output logic [ NUM_PORTS*PORT_W-1:0] out_grant_in_o,
    output logic [   NUM_PORTS*VC_W-1:0] out_grant_vc_o
);

  typedef sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0] port_array_t;

  // Hold the unit in reset from time zero until the testbench's reset is
  // seen, because a random start state may leave rst_ni high before that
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

  sw_sw_alloc #(
      .NUM_VCS(NUM_VCS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .req_i         (req_i),
      .req_spec_i    (req_spec_i),
      .req_port_i    (port_array_t'(req_port_i)),
      .age_i         (age_i),
      .va_grant_i    (va_grant_i),
      .in_grant_o    (in_grant_o),
      .in_grant_vc_o (in_grant_vc_o),
      .out_grant_o   (out_grant_o),
      .out_grant_in_o(out_grant_in_o),
      .out_grant_vc_o(out_grant_vc_o)
  );

endmodule
