// ============================================================================
// sw_route_unit_tb.sv : flat-port top of the route unit
// ============================================================================

module sw_route_unit_tb
  import sw_pkg::*;
#(
    parameter  int unsigned NUM_VCS       = MAX_VCS,
    parameter  bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT,
    localparam int unsigned NUM_INPUTS    = NUM_PORTS * NUM_VCS
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [             COORD_W-1:0] node_coord_i,
    input  logic [          NUM_INPUTS-1:0] cand_keep_valid_i,
    input  logic [NUM_INPUTS*NUM_PORTS-1:0] cand_keep_mask_i,
    input  logic [          NUM_INPUTS-1:0] cand_pop_valid_i,
    input  logic [NUM_INPUTS*NUM_PORTS-1:0] cand_pop_mask_i,
    input  logic [          NUM_INPUTS-1:0] vc_popped_i,
    input  logic [ NUM_INPUTS*CREDIT_W-1:0] out_credits_i,
    input  logic [          NUM_INPUTS-1:0] out_free_i,
    output logic [          NUM_INPUTS-1:0] sel_valid_o,
    output logic [   NUM_INPUTS*PORT_W-1:0] sel_port_o,
    input  logic [  NUM_PORTS*HEADER_W-1:0] xb_header_i,
    output logic [ NUM_PORTS*NUM_PORTS-1:0] next_mask_o
);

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

  sw_route_unit #(
      .NUM_VCS      (NUM_VCS),
      .NONMINIMAL_EN(NONMINIMAL_EN)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (unit_rst_n),
      .node_coord_i     (sw_coord_t'(node_coord_i)),
      .cand_keep_valid_i(cand_keep_valid_i),
      .cand_keep_mask_i (cand_keep_mask_i),
      .cand_pop_valid_i (cand_pop_valid_i),
      .cand_pop_mask_i  (cand_pop_mask_i),
      .vc_popped_i      (vc_popped_i),
      .out_credits_i    (out_credits_i),
      .out_free_i       (out_free_i),
      .sel_valid_o      (sel_valid_o),
      .sel_port_o       (sel_port_o),
      .xb_header_i      (xb_header_i),
      .next_mask_o      (next_mask_o)
  );

endmodule
