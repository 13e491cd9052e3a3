// ============================================================================
// fv_sw_alloc.sv : switch allocator matching proof harness
// ============================================================================

module fv_sw_alloc
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input logic                                             clk_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_spec_i,
    input sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]            req_port_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0] age_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            va_grant_i
);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Allocator
  // --------------------------------------------------------------------------
  logic     [NUM_PORTS-1:0]           in_grant;
  logic     [NUM_PORTS-1:0][VC_W-1:0] in_grant_vc;
  logic     [NUM_PORTS-1:0]           out_grant;
  sw_port_e [NUM_PORTS-1:0]           out_grant_in;
  logic     [NUM_PORTS-1:0][VC_W-1:0] out_grant_vc;

  sw_sw_alloc #(
      .NUM_VCS(NUM_VCS)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .req_spec_i    (req_spec_i),
      .req_port_i    (req_port_i),
      .age_i         (age_i),
      .va_grant_i    (va_grant_i),
      .in_grant_o    (in_grant),
      .in_grant_vc_o (in_grant_vc),
      .out_grant_o   (out_grant),
      .out_grant_in_o(out_grant_in),
      .out_grant_vc_o(out_grant_vc)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // A VC grant goes only to a speculative request, which the VC allocator
  // checks with its own proof.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (req_i[p][v]) begin
          assume (int'(req_port_i[p][v]) < NUM_PORTS);
        end
        if (va_grant_i[p][v]) begin
          assume (req_i[p][v] && req_spec_i[p][v]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The grants form a matching: each granted input names one requesting VC
  // and its output, and that output names the input back.
  logic [NUM_PORTS-1:0][3:0] inputs_per_output;

  always_comb begin
    inputs_per_output = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (in_grant[p] && (req_port_i[p][in_grant_vc[p]] == sw_port_e'(o))) begin
          inputs_per_output[o] += 4'd1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_grant[p]) begin
          assert (int'(in_grant_vc[p]) < NUM_VCS);
          assert (req_i[p][in_grant_vc[p]]);
          assert (!req_spec_i[p][in_grant_vc[p]] || va_grant_i[p][in_grant_vc[p]]);
          assert (out_grant[req_port_i[p][in_grant_vc[p]]]);
          assert (out_grant_in[req_port_i[p][in_grant_vc[p]]] == sw_port_e'(p));
          assert (out_grant_vc[req_port_i[p][in_grant_vc[p]]] == in_grant_vc[p]);
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        assert (inputs_per_output[o] <= 4'd1);
        if (out_grant[o]) begin
          assert (int'(out_grant_in[o]) < NUM_PORTS);
          assert (in_grant[out_grant_in[o]]);
          assert (in_grant_vc[out_grant_in[o]] == out_grant_vc[o]);
          assert (req_port_i[out_grant_in[o]][out_grant_vc[o]] == sw_port_e'(o));
        end
      end
    end
  end

endmodule
