// ============================================================================
// sw_send_rule.sv : class buffer sending rule and free counts
// ============================================================================

`include "sw_assert.svh"

module sw_send_rule
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    // Clock and reset only serve the assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             clk_i,
    input  logic                             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_VCS-1:0][CREDIT_W-1:0] outstanding_i,
    input  logic [NUM_VCS-1:0]               spend_i,
    output logic [NUM_VCS-1:0][CREDIT_W-1:0] free_o,
    output logic [NUM_VCS-1:0]               ok_o
);

  localparam bit SHARED = (NUM_VCS == MAX_VCS);
  localparam int unsigned SUM_W = CREDIT_W + 1;
  localparam logic [SUM_W-1:0] SLOTS = SUM_W'(SHARED ? CLASS_SLOTS : VC_DEPTH);
  localparam logic [SUM_W-1:0] RESERVE = SUM_W'(VC_MIN_SLOTS);

  // --------------------------------------------------------------------------
  // Free count after a flit sent on the VC, on the other VC, or on neither
  // --------------------------------------------------------------------------
  // The spend arrives late in the cycle, so all three outcomes are prepared
  // from the counts and the spend only selects one.
  function automatic logic [CREDIT_W-1:0] free_of(logic [SUM_W-1:0] claimed);
    return (claimed < SLOTS) ? CREDIT_W'(SLOTS - claimed) : '0;
  endfunction

  logic [NUM_VCS-1:0][SUM_W-1:0] claimed;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic [   SUM_W-1:0] own;
    logic [   SUM_W-1:0] kept;
    logic [   SUM_W-1:0] kept_after;
    logic [CREDIT_W-1:0] free_none;
    logic [CREDIT_W-1:0] free_own;
    logic [CREDIT_W-1:0] free_other;
    logic                other_spend;

    assign own = SUM_W'(outstanding_i[v]);

    if (SHARED) begin : g_shared
      logic [SUM_W-1:0] other;
      assign other       = SUM_W'(outstanding_i[v^NUM_CLASSES]);
      assign kept        = (other > RESERVE) ? other : RESERVE;
      assign kept_after  = (other + SUM_W'(1) > RESERVE) ? other + SUM_W'(1) : RESERVE;
      assign other_spend = spend_i[v^NUM_CLASSES];
    end else begin : g_single
      assign kept        = '0;
      assign kept_after  = '0;
      assign other_spend = 1'b0;
    end

    assign claimed[v] = own + kept;
    assign free_none  = free_of(claimed[v]);
    assign free_own   = free_of(claimed[v] + SUM_W'(1));
    assign free_other = free_of(own + kept_after);

    always_comb begin
      free_o[v] = free_none;
      if (spend_i[v]) begin
        free_o[v] = free_own;
      end else if (other_spend) begin
        free_o[v] = free_other;
      end
    end

    assign ok_o[v] = (free_o[v] != '0);

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
    `SW_ASSERT(a_within_rule, claimed[v] <= SLOTS)
    `SW_ASSERT(a_spend_allowed, spend_i[v] |-> claimed[v] < SLOTS)
    `SW_ASSERT(a_vc_depth, int'(outstanding_i[v]) <= VC_DEPTH)
    `SW_ASSERT(a_free_range, int'(free_o[v]) <= VC_DEPTH)
  end

  `SW_ASSERT(a_spend_one_hot, $onehot0(spend_i))
  `SW_ASSERT(a_num_vcs, (NUM_VCS == MAX_VCS) || (NUM_VCS == NUM_CLASSES))

endmodule
