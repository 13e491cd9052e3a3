// ============================================================================
// sw_vc_alloc.sv : output VC allocator, oldest head first
// ============================================================================

`include "sw_assert.svh"

module sw_vc_alloc
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_i,
    input  sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]            req_port_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0] age_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            out_free_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            out_credit_ok_i,
    output logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            grant_o
);

  // --------------------------------------------------------------------------
  // Candidates per output VC
  // --------------------------------------------------------------------------
  // Indexed [output][vc][input]. Input VC (p, v) only ever asks for output
  // VC (req_port, v), so the VC number never changes across the allocator.
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] cand;
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] arb_grant;
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] out_grant;
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0]                out_open;
  logic [  NUM_VCS-1:0][NUM_PORTS-1:0][    AGE_W-1:0] vc_age;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          cand[o][v][p] = req_i[p][v] && (req_port_i[p][v] == sw_port_e'(o));
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        vc_age[v][p] = age_i[p][v];
      end
    end
  end

  // --------------------------------------------------------------------------
  // One arbiter per output VC
  // --------------------------------------------------------------------------
  // Ownership and credit are applied after the arbiter because both are
  // registered and common to all candidates of one output VC.
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign out_open[o][v]  = out_free_i[o][v] & out_credit_ok_i[o][v];
      assign out_grant[o][v] = arb_grant[o][v] & {NUM_PORTS{out_open[o][v]}};

      sw_age_arbiter #(
          .NUM_REQS(NUM_PORTS),
          .AGE_W   (AGE_W)
      ) u_arbiter (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .req_i    (cand[o][v]),
          .high_i   ('0),
          .age_i    (vc_age[v]),
          .advance_i(|out_grant[o][v]),
          .grant_o  (arb_grant[o][v])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Grant fan-in per input VC
  // --------------------------------------------------------------------------
  always_comb begin
    grant_o = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          grant_o[p][v] |= out_grant[o][v][p];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_assert_out
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      `SW_ASSERT(a_one_owner, $onehot0(out_grant[o][v]))
      `SW_ASSERT(a_only_open, |out_grant[o][v] |-> out_free_i[o][v] && out_credit_ok_i[o][v])
      `SW_ASSERT(a_only_candidates, (out_grant[o][v] & ~cand[o][v]) == '0)
      `SW_ASSERT(a_no_idle_open, |cand[o][v] && out_open[o][v] |-> |out_grant[o][v])
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_in
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      `SW_ASSERT(a_req_port_range, req_i[p][v] |-> int'(req_port_i[p][v]) < NUM_PORTS)
      `SW_ASSERT(a_grant_requested, grant_o[p][v] |-> req_i[p][v])
      `SW_ASSERT(a_grant_port, grant_o[p][v] |-> out_grant[req_port_i[p][v]][v][p])
      `SW_ASSERT(
          a_grant_open,
          grant_o[p][v] |-> out_free_i[req_port_i[p][v]][v] && out_credit_ok_i[req_port_i[p][v]][v])
    end
  end

  `SW_ASSERT_KNOWN(a_grant_known, grant_o)

`ifndef SYNTHESIS
  // Waiting bound of the age order: a head that keeps asking for one output
  // VC sees at most NUM_PORTS + 1 grants of it to other heads.
  localparam int unsigned WAIT_BOUND = NUM_PORTS + 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_wait_out
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
        logic [WAIT_W-1:0] waited_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            waited_q <= '0;
          end else if (!cand[o][v][p] || out_grant[o][v][p]) begin
            waited_q <= '0;
          end else if ((|out_grant[o][v]) && (waited_q != '1)) begin
            waited_q <= waited_q + 1'b1;
          end
        end

        `SW_ASSERT(a_wait_bound, int'(waited_q) <= WAIT_BOUND)
      end
    end
  end
`endif

endmodule
