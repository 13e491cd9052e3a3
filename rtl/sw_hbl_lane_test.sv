// ============================================================================
// sw_hbl_lane_test.sv : lane pattern, per-lane checker and receive map
// ============================================================================

`include "sw_assert.svh"

module sw_hbl_lane_test
  import sw_pkg::*;
  import sw_hbl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tx_start_i,
    input  logic                           rx_start_i,
    input  logic        [ TRAIN_LEN_W-1:0] train_len_i,
    input  logic        [LANE_LIMIT_W-1:0] lane_err_limit_i,
    input  logic        [  PHYS_LANES-1:0] lane_disable_i,
    output logic        [  PHYS_LANES-1:0] tx_pattern_o,
    output logic                           tx_busy_o,
    input  logic        [  PHYS_LANES-1:0] rx_phys_q_i,
    output logic                           rx_done_o,
    output sw_hbl_map_t                    rx_map_o,
    output logic                           rx_map_ok_o,
    output logic        [  PHYS_LANES-1:0] failed_o
);

  // --------------------------------------------------------------------------
  // Pattern
  // --------------------------------------------------------------------------
  // PRBS-31 (x^31 + x^28 + 1) in a Fibonacci register. Bit j of the register
  // is the sequence delayed by j cycles, and physical lane k carries bit
  // k mod 31, so neighbours see the same sequence one cycle apart.
  localparam int unsigned PATTERN_W = 31;
  localparam logic [PATTERN_W-1:0] PATTERN_SEED = 31'h5A3C_96E1;

  function automatic logic [PATTERN_W-1:0] pattern_next(logic [PATTERN_W-1:0] state);
    pattern_next = {state[PATTERN_W-2:0], state[30] ^ state[27]};
  endfunction

  function automatic logic [PHYS_LANES-1:0] pattern_lanes(logic [PATTERN_W-1:0] state);
    for (int k = 0; k < PHYS_LANES; k++) begin
      pattern_lanes[k] = state[k%PATTERN_W];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Transmit
  // --------------------------------------------------------------------------
  // The start cycle is the first pattern cycle, so it sends the seed itself
  logic [  PATTERN_W-1:0] tx_state_q;
  logic [  PATTERN_W-1:0] tx_state;
  logic                   tx_busy_q;
  logic [TRAIN_LEN_W-1:0] tx_sent_q;
  logic                   tx_active;
  logic                   tx_last;

  assign tx_active = tx_start_i || tx_busy_q;
  assign tx_state = tx_start_i ? PATTERN_SEED : tx_state_q;
  assign tx_last   = tx_start_i ? (train_len_i <= TRAIN_LEN_W'(1))
                              : ({1'b0, tx_sent_q} + 1'b1 >= {1'b0, train_len_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_state_q <= '0;
      tx_busy_q  <= 1'b0;
      tx_sent_q  <= '0;
    end else if (tx_active) begin
      tx_state_q <= pattern_next(tx_state);
      tx_busy_q  <= !tx_last;
      tx_sent_q  <= tx_start_i ? TRAIN_LEN_W'(1) : tx_sent_q + 1'b1;
    end
  end

  assign tx_pattern_o = tx_active ? pattern_lanes(tx_state) : '0;
  assign tx_busy_o    = tx_active;

  // --------------------------------------------------------------------------
  // Receive check
  // --------------------------------------------------------------------------
  // rx_start_i marks the cycle in which the seed is in the lane register.
  // Each lane counts its errors up to the limit and stops there.
  logic [   PATTERN_W-1:0]                   rx_state_q;
  logic [   PATTERN_W-1:0]                   rx_expected;
  logic                                      rx_busy_q;
  logic [ TRAIN_LEN_W-1:0]                   rx_seen_q;
  logic                                      rx_window;
  logic                                      rx_last;
  logic [  PHYS_LANES-1:0]                   lane_error;
  logic [  PHYS_LANES-1:0]                   below_limit;
  logic [  PHYS_LANES-1:0][LANE_LIMIT_W-1:0] count_d;
  logic [  PHYS_LANES-1:0][LANE_LIMIT_W-1:0] count_q;

  // A limit of zero would mark every lane failed and fail every training, so
  // it acts as one
  logic [LANE_LIMIT_W-1:0]                   err_limit;

  assign err_limit = (lane_err_limit_i == '0) ? LANE_LIMIT_W'(1) : lane_err_limit_i;

  assign rx_window = rx_start_i || rx_busy_q;
  assign rx_expected = rx_start_i ? PATTERN_SEED : rx_state_q;
  assign rx_last     = rx_start_i ? (train_len_i <= TRAIN_LEN_W'(1))
                                : ({1'b0, rx_seen_q} + 1'b1 >= {1'b0, train_len_i});
  assign lane_error = rx_phys_q_i ^ pattern_lanes(rx_expected);

  always_comb begin
    for (int k = 0; k < PHYS_LANES; k++) begin
      below_limit[k] = count_q[k] < err_limit;
      if (rx_start_i) begin
        count_d[k] = LANE_LIMIT_W'(lane_error[k]);
      end else begin
        count_d[k] = count_q[k] + LANE_LIMIT_W'(lane_error[k] && below_limit[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q <= '0;
      rx_busy_q  <= 1'b0;
      rx_seen_q  <= '0;
      count_q    <= '0;
    end else if (rx_window) begin
      rx_state_q <= pattern_next(rx_expected);
      rx_busy_q  <= !rx_last;
      rx_seen_q  <= rx_start_i ? TRAIN_LEN_W'(1) : rx_seen_q + 1'b1;
      count_q    <= count_d;
    end
  end

  // --------------------------------------------------------------------------
  // Failed lanes
  // --------------------------------------------------------------------------
  // Counts are final in the cycle after the last pattern cycle
  logic                  counted_q;
  logic [PHYS_LANES-1:0] failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
    end else begin
      counted_q <= rx_window && rx_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else if (counted_q) begin
      failed_q <= lane_disable_i | ~below_limit;
    end
  end

  assign failed_o = failed_q;

  // --------------------------------------------------------------------------
  // Map
  // --------------------------------------------------------------------------
  // The two lowest failed positions of a group come from isolating the lowest
  // set bit twice (f & -f, then f & (f - 1) for the rest). A third failed
  // position leaves the rest non-zero.
  function automatic logic [PHYS_POS_W-1:0] onehot_position(logic [GROUP_PHYS-1:0] onehot);
    onehot_position = '0;
    for (int p = 0; p < GROUP_PHYS; p++) begin
      if (onehot[p]) begin
        onehot_position |= PHYS_POS_W'(p);
      end
    end
  endfunction

  logic        mapped_q;
  logic        done_q;
  sw_hbl_map_t map_d;
  sw_hbl_map_t map_q;
  logic        map_ok_d;
  logic        map_ok_q;

  always_comb begin
    logic [GROUP_PHYS-1:0] failed;
    logic [GROUP_PHYS-1:0] rest;
    logic [GROUP_PHYS-1:0] beyond;
    map_ok_d = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      failed          = failed_q[g*GROUP_PHYS+:GROUP_PHYS];
      rest            = failed & (failed - 1'b1);
      beyond          = rest & (rest - 1'b1);
      map_d[g].count  = 2'(failed != '0) + 2'(rest != '0);
      map_d[g].first  = onehot_position(failed & ~rest);
      map_d[g].second = onehot_position(rest & ~beyond);
      map_ok_d &= beyond == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mapped_q <= 1'b0;
      done_q   <= 1'b0;
      map_q    <= '0;
      map_ok_q <= 1'b1;
    end else begin
      mapped_q <= counted_q;
      done_q   <= mapped_q;
      if (mapped_q) begin
        map_q    <= map_d;
        map_ok_q <= map_ok_d;
      end
    end
  end

  assign rx_done_o   = done_q;
  assign rx_map_o    = map_q;
  assign rx_map_ok_o = map_ok_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_KNOWN(a_starts_known, {tx_start_i, rx_start_i})
  `SW_ASSERT(a_pattern_only_when_busy, !tx_busy_o |-> tx_pattern_o == '0)
  `SW_ASSERT(a_done_after_count, rx_done_o |-> $past(counted_q, 2))

  // A limit lowered during a window can leave a count above it, so the check
  // is that no count grows once it is at or above the limit in use
  for (genvar k = 0; k < PHYS_LANES; k++) begin : g_check_lane
    `SW_ASSERT(a_count_held_at_limit,
               rx_busy_q && !rx_start_i && count_q[k] >= err_limit |=> count_q[k] == $past(count_q[k]))
  end

`ifndef SYNTHESIS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check_group
    logic [GROUP_PHYS-1:0] group_failed;
    assign group_failed = failed_o[g*GROUP_PHYS+:GROUP_PHYS];

    `SW_ASSERT(a_unrepairable_not_ok, rx_done_o && $countones(group_failed) > 2 |-> !rx_map_ok_o)
    `SW_ASSERT(a_map_counts_failed,
               rx_done_o && rx_map_ok_o |-> 32'(rx_map_o[g].count) == $countones(group_failed))
    `SW_ASSERT(a_map_lists_failed,
               rx_done_o |-> (rx_map_o[g].count == 2'd0 || group_failed[rx_map_o[g].first])
               && (!rx_map_o[g].count[1] || group_failed[rx_map_o[g].second]))
    `SW_ASSERT(a_map_ordered,
               rx_done_o && rx_map_o[g].count[1] |-> rx_map_o[g].first < rx_map_o[g].second)
  end
`endif

endmodule
