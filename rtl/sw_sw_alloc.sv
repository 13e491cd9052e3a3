// ============================================================================
// sw_sw_alloc.sv : input-first separable switch allocator
// ============================================================================

`include "sw_assert.svh"

module sw_sw_alloc
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_spec_i,
    input  sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]            req_port_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0] age_i,
    input  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            va_grant_i,
    output logic     [NUM_PORTS-1:0]                         in_grant_o,
    output logic     [NUM_PORTS-1:0][   VC_W-1:0]            in_grant_vc_o,
    output logic     [NUM_PORTS-1:0]                         out_grant_o,
    output sw_port_e [NUM_PORTS-1:0]                         out_grant_in_o,
    output logic     [NUM_PORTS-1:0][   VC_W-1:0]            out_grant_vc_o
);

  // --------------------------------------------------------------------------
  // Port decode
  // --------------------------------------------------------------------------
  // Decoded from registered inputs in parallel with stage A, so stage B only
  // needs an AND-OR with the stage A grant instead of a mux and a decoder.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] port_hit;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          port_hit[p][v][o] = req_i[p][v] && (req_port_i[p][v] == sw_port_e'(o));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage A: one VC per input
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][  NUM_VCS-1:0] in_pick;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] in_port;
  logic [NUM_PORTS-1:0][    AGE_W-1:0] in_age;
  logic [NUM_PORTS-1:0]                in_spec;
  logic [NUM_PORTS-1:0]                in_va_ok;
  logic [NUM_PORTS-1:0][     VC_W-1:0] in_vc;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stage_a
    sw_age_arbiter #(
        .NUM_REQS(NUM_VCS),
        .AGE_W   (AGE_W)
    ) u_arbiter (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req_i[p]),
        .high_i   (req_i[p] & ~req_spec_i[p]),
        .age_i    (age_i[p]),
        .advance_i(in_grant_o[p]),
        .grant_o  (in_pick[p])
    );
  end

  always_comb begin
    in_port  = '0;
    in_age   = '0;
    in_spec  = '0;
    in_va_ok = '0;
    in_vc    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        in_port[p] |= port_hit[p][v] & {NUM_PORTS{in_pick[p][v]}};
        in_age[p] |= age_i[p][v] & {AGE_W{in_pick[p][v]}};
        in_spec[p] |= req_spec_i[p][v] & in_pick[p][v];
        in_va_ok[p] |= va_grant_i[p][v] & in_pick[p][v];
        in_vc[p] |= VC_W'(v) & {VC_W{in_pick[p][v]}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: one input per output
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] out_cand;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] out_pick;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_cand[o][p] = in_port[p][o];
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_stage_b
    sw_age_arbiter #(
        .NUM_REQS(NUM_PORTS),
        .AGE_W   (AGE_W)
    ) u_arbiter (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (out_cand[o]),
        .high_i   (~in_spec),
        .age_i    (in_age),
        .advance_i(out_grant_o[o]),
        .grant_o  (out_pick[o])
    );
  end

  // --------------------------------------------------------------------------
  // Final grants
  // --------------------------------------------------------------------------
  // A speculative winner without its VC grant is removed from both views so
  // that neither the input nor the output sees a grant, and no pointer moves.
  logic [NUM_PORTS-1:0]                in_keep;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] out_final;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] in_final;

  assign in_keep = ~in_spec | in_va_ok;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_final[o][p] = out_pick[o][p] & in_keep[p];
        in_final[p][o]  = out_final[o][p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_grant_o[p]    = |in_final[p];
      in_grant_vc_o[p] = in_vc[p];
    end
  end

  logic [NUM_PORTS-1:0][PORT_W-1:0] out_in_index;

  always_comb begin
    out_in_index   = '0;
    out_grant_vc_o = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      out_grant_o[o] = |out_final[o];
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_in_index[o] |= PORT_W'(p) & {PORT_W{out_pick[o][p]}};
        out_grant_vc_o[o] |= in_vc[p] & {VC_W{out_pick[o][p]}};
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_index
    assign out_grant_in_o[o] = sw_port_e'(out_in_index[o]);
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_assert_out
    `SW_ASSERT(a_out_onehot0, $onehot0(out_final[o]))
    `SW_ASSERT(a_out_in_range, out_grant_o[o] |-> int'(out_grant_in_o[o]) < NUM_PORTS)
    `SW_ASSERT(a_out_vc_range, out_grant_o[o] |-> int'(out_grant_vc_o[o]) < NUM_VCS)

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        `SW_ASSERT(a_out_matches_in,
                   out_grant_o[o] && out_grant_in_o[o] == sw_port_e'(p)
                   && out_grant_vc_o[o] == VC_W'(v)
                   |-> in_grant_o[p] && in_grant_vc_o[p] == VC_W'(v)
                       && req_i[p][v] && req_port_i[p][v] == sw_port_e'(o))
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_in
    `SW_ASSERT(a_in_onehot0, $onehot0(in_final[p]))
    `SW_ASSERT(a_in_vc_range, in_grant_o[p] |-> int'(in_grant_vc_o[p]) < NUM_VCS)

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      `SW_ASSERT(a_req_port_range, req_i[p][v] |-> int'(req_port_i[p][v]) < NUM_PORTS)
      `SW_ASSERT(a_in_requested, in_grant_o[p] && in_grant_vc_o[p] == VC_W'(v) |-> req_i[p][v])
      `SW_ASSERT(a_in_matches_out,
                 in_grant_o[p] && in_grant_vc_o[p] == VC_W'(v)
                 |-> out_grant_o[req_port_i[p][v]]
                     && out_grant_in_o[req_port_i[p][v]] == sw_port_e'(p)
                     && out_grant_vc_o[req_port_i[p][v]] == VC_W'(v))
      `SW_ASSERT(
          a_spec_needs_va,
          in_grant_o[p] && in_grant_vc_o[p] == VC_W'(v) && req_spec_i[p][v] |-> va_grant_i[p][v])
    end
  end

  `SW_ASSERT_KNOWN(a_in_grant_known, in_grant_o)
  `SW_ASSERT_KNOWN(a_out_grant_known, out_grant_o)

endmodule
