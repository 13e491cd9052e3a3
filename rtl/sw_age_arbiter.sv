// ============================================================================
// sw_age_arbiter.sv : class, age and round-robin matrix arbiter
// ============================================================================

`include "sw_assert.svh"

module sw_age_arbiter #(
    parameter int unsigned NUM_REQS = 7,
    parameter int unsigned AGE_W    = sw_pkg::AGE_W
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [NUM_REQS-1:0]            req_i,
    input  logic [NUM_REQS-1:0]            high_i,
    input  logic [NUM_REQS-1:0][AGE_W-1:0] age_i,
    input  logic                           advance_i,
    output logic [NUM_REQS-1:0]            grant_o
);

  localparam int unsigned KEY_W = AGE_W + 1;

  // --------------------------------------------------------------------------
  // Round-robin state
  // --------------------------------------------------------------------------
  // later_q[k] set means position k still comes before the wrap, so the
  // search order is (later_q[k] descending, k ascending). Any value of the
  // register gives a strict order, not only thermometer codes.
  logic [NUM_REQS-1:0] later_d;
  logic [NUM_REQS-1:0] later_q;

  always_comb begin
    for (int k = 0; k < NUM_REQS; k++) begin
      later_d[k] = 1'b0;
      for (int j = 0; j < k; j++) begin
        later_d[k] |= grant_o[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_q <= '0;
    end else if (advance_i) begin
      later_q <= later_d;
    end
  end

  // --------------------------------------------------------------------------
  // Pairwise order
  // --------------------------------------------------------------------------
  // beats[i][j] is computed for i < j only and its mirror is the complement,
  // because the key (class, age, round-robin rank) is unique per requester.
  logic [NUM_REQS-1:0][   KEY_W-1:0] key;
  logic [NUM_REQS-1:0][NUM_REQS-1:0] beats;

  always_comb begin
    for (int i = 0; i < NUM_REQS; i++) begin
      key[i] = {high_i[i], age_i[i]};
    end
  end

  always_comb begin
    beats = '0;
    for (int i = 0; i < NUM_REQS; i++) begin
      for (int j = i + 1; j < NUM_REQS; j++) begin
        if (key[i] != key[j]) begin
          beats[i][j] = key[i] > key[j];
        end else begin
          beats[i][j] = later_q[i] | ~later_q[j];
        end
        beats[j][i] = ~beats[i][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_REQS; i++) begin
      grant_o[i] = req_i[i];
      for (int j = 0; j < NUM_REQS; j++) begin
        if (j != i) begin
          grant_o[i] &= ~req_i[j] | beats[i][j];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_grant_onehot0, $onehot0(grant_o))
  `SW_ASSERT(a_grant_requested, (grant_o & ~req_i) == '0)
  `SW_ASSERT(a_grant_if_request, |req_i |-> |grant_o)
  `SW_ASSERT(a_advance_on_grant, advance_i |-> |grant_o)

endmodule
