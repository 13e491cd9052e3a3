// ============================================================================
// sw_route_fn_tb.sv : parallel lanes of the routing function
// ============================================================================

module sw_route_fn_tb
  import sw_pkg::*;
#(
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT,
    parameter int unsigned LANES         = 256
) (
    input  logic [  LANES*COORD_W-1:0] cur_i,
    input  logic [ LANES*HEADER_W-1:0] header_i,
    output logic [LANES*NUM_PORTS-1:0] mask_o
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sw_route_fn #(
        .NONMINIMAL_EN(NONMINIMAL_EN)
    ) u_route_fn (
        .cur_i   (cur_i[lane*COORD_W+:COORD_W]),
        .header_i(header_i[lane*HEADER_W+:HEADER_W]),
        .mask_o  (mask_o[lane*NUM_PORTS+:NUM_PORTS])
    );
  end

endmodule
