// ============================================================================
// sw_ni_throttle.sv : injection token counter for hot nodes
// ============================================================================

`include "sw_assert.svh"

module sw_ni_throttle
  import sw_pkg::*;
#(
    parameter bit THERMAL_EN = THERMAL_EN_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               throttle_i,
    input  logic [ TEMP_W-1:0] t_l_i,
    input  logic [FLOOR_W-1:0] floor_i,
    input  logic [ TEMP_W-1:0] temp_i,
    input  logic               charge_i,
    output logic               start_ok_o,
    output logic               active_o
);

  // A packet of eight flits can start on the last token, so the counter
  // runs from 1 - PKT_MAX_FLITS up to TOKEN_MAX.
  localparam int TOKEN_W = 5;
  localparam logic signed [TOKEN_W-1:0] TOKEN_MAX = TOKEN_W'(8);
  localparam logic signed [TOKEN_W-1:0] TOKEN_ONE = TOKEN_W'(1);
  localparam logic signed [TOKEN_W-1:0] TOKEN_ZERO = '0;

  if (THERMAL_EN) begin : g_throttle
    // ------------------------------------------------------------------------
    // Activation
    // ------------------------------------------------------------------------
    logic active_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
      end else begin
        active_q <= throttle_i && (temp_i > t_l_i);
      end
    end

    // ------------------------------------------------------------------------
    // Token refill
    // ------------------------------------------------------------------------
    // The carry of an 8-bit accumulator adds floor_i tokens every 256 cycles
    logic [FLOOR_W-1:0] fraction_q;
    logic [FLOOR_W-1:0] fraction_d;
    logic               gain;

    assign {gain, fraction_d} = {1'b0, fraction_q} + {1'b0, floor_i};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fraction_q <= '0;
      end else begin
        fraction_q <= fraction_d;
      end
    end

    // ------------------------------------------------------------------------
    // Token counter
    // ------------------------------------------------------------------------
    // The counter is held full while the node is not limited, so a node
    // starts with a full bucket when it becomes hot.
    logic signed [TOKEN_W-1:0] tokens_q;
    logic signed [TOKEN_W-1:0] tokens_sum;

    always_comb begin
      tokens_sum = tokens_q;
      if (gain) begin
        tokens_sum = tokens_sum + TOKEN_ONE;
      end
      if (charge_i) begin
        tokens_sum = tokens_sum - TOKEN_ONE;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tokens_q <= TOKEN_MAX;
      end else if (!active_q || tokens_sum > TOKEN_MAX) begin
        tokens_q <= TOKEN_MAX;
      end else begin
        tokens_q <= tokens_sum;
      end
    end

    assign start_ok_o = !active_q || (tokens_q > TOKEN_ZERO);
    assign active_o   = active_q;

`ifndef SYNTHESIS
    localparam logic signed [TOKEN_W-1:0] TOKEN_MIN = TOKEN_W'(1 - PKT_MAX_FLITS);
`endif

    `SW_ASSERT(a_tokens_range, tokens_q >= TOKEN_MIN && tokens_q <= TOKEN_MAX)
    `SW_COVER(c_throttle_stall, active_q && tokens_q <= TOKEN_ZERO)
  end else begin : g_off
    assign start_ok_o = 1'b1;
    assign active_o   = 1'b0;

    logic unused_inputs;
    assign unused_inputs = ^{clk_i, rst_ni, throttle_i, t_l_i, floor_i, temp_i, charge_i};
  end

endmodule
