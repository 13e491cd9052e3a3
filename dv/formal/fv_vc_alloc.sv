// ============================================================================
// fv_vc_alloc.sv : VC allocator exclusive ownership proof harness
// ============================================================================

module fv_vc_alloc
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input logic                                             clk_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            req_i,
    input sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0]            req_port_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0][AGE_W-1:0] age_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            credit_ok_i,
    input logic     [NUM_PORTS-1:0][NUM_VCS-1:0]            release_i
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
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] owned_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] grant;

  sw_vc_alloc #(
      .NUM_VCS(NUM_VCS)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_i),
      .req_port_i     (req_port_i),
      .age_i          (age_i),
      .out_free_i     (~owned_q),
      .out_credit_ok_i(credit_ok_i),
      .grant_o        (grant)
  );

  // --------------------------------------------------------------------------
  // Ownership of output VCs
  // --------------------------------------------------------------------------
  // An output VC is owned from its grant until its owner's tail releases it.
  // A head asks only while its input VC owns no output VC, as the router's
  // request does with the input unit's owner flag.
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0] gained;
  sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0] gained_by;
  sw_port_e [NUM_PORTS-1:0][NUM_VCS-1:0] owner_q;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0] holds;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][3:0] held_count;

  always_comb begin
    gained    = '0;
    gained_by = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (grant[p][v] && (req_port_i[p][v] == sw_port_e'(o))) begin
            gained[o][v]    = 1'b1;
            gained_by[o][v] = sw_port_e'(p);
          end
        end
      end
    end
  end

  always_comb begin
    holds      = '0;
    held_count = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (owned_q[o][v] && (owner_q[o][v] == sw_port_e'(p))) begin
            holds[p][v] = 1'b1;
            held_count[p][v] += 4'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (gained[o][v]) begin
            owned_q[o][v] <= 1'b1;
            owner_q[o][v] <= gained_by[o][v];
          end else if (release_i[o][v]) begin
            owned_q[o][v] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (req_i[p][v]) begin
            assume (int'(req_port_i[p][v]) < NUM_PORTS);
            assume (!holds[p][v]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][3:0] grants_per_output;

  always_comb begin
    grants_per_output = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (grant[p][v] && (req_port_i[p][v] == sw_port_e'(o))) begin
            grants_per_output[o][v] += 4'd1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          // One owner per output VC, granted only while free with a credit
          assert (grants_per_output[o][v] <= 4'd1);
          if (gained[o][v]) begin
            assert (!owned_q[o][v] && credit_ok_i[o][v]);
          end
          if (owned_q[o][v]) begin
            assert (int'(owner_q[o][v]) < NUM_PORTS);
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          // Only requesting heads, and one output VC per input VC
          if (grant[p][v]) begin
            assert (req_i[p][v]);
          end
          assert (held_count[p][v] <= 4'd1);
        end
      end
    end
  end

endmodule
