// ============================================================================
// fv_age_arbiter.sv : age arbiter waiting bound proof harness
// ============================================================================

module fv_age_arbiter #(
    parameter int unsigned NUM_REQS   = 7,
    parameter bit          CLASSES    = 1'b0,
    parameter int unsigned WAIT_BOUND = 12,
    parameter int unsigned AGE_W      = sw_pkg::AGE_W
) (
    input logic                clk_i,
    input logic [NUM_REQS-1:0] req_i,
    input logic [NUM_REQS-1:0] high_i,
    input logic [NUM_REQS-1:0] front_i,
    input logic                open_i
);

  localparam int unsigned INDEX_W = $clog2(NUM_REQS);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Arbiter and the input units' age counters
  // --------------------------------------------------------------------------
  // Ages count as the input unit does: up by one per cycle with a valid
  // front, saturating, and back to zero when the front is granted.
  logic [NUM_REQS-1:0][AGE_W-1:0] age_q;
  logic [NUM_REQS-1:0]            grant;
  logic                           advance;

  assign advance = open_i && (grant != '0);

  sw_age_arbiter #(
      .NUM_REQS(NUM_REQS),
      .AGE_W   (AGE_W)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .high_i   (CLASSES ? high_i : '0),
      .age_i    (age_q),
      .advance_i(advance),
      .grant_o  (grant)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int j = 0; j < NUM_REQS; j++) begin
        if (advance && grant[j]) begin
          age_q[j] <= '0;
        end else if (front_i[j] && (age_q[j] != AGE_MAX)) begin
          age_q[j] <= age_q[j] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watched requester
  // --------------------------------------------------------------------------
  // The watched requester holds its request, in the high class where there
  // are classes, until it is granted. Every open cycle in which it waits
  // gives the output to another requester.
  logic [INDEX_W-1:0] watched;
  logic               waiting_q;
  logic [        4:0] waited_q;
  logic               served;

  always_ff @(posedge clk_i) watched <= watched;

  assign served = advance && grant[watched];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (served) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (req_i[watched]) begin
      waiting_q <= 1'b1;
      if (open_i) begin
        waited_q <= waited_q + 5'd1;
      end
    end
  end

  always_comb begin
    assume (int'(watched) < NUM_REQS);
    for (int j = 0; j < NUM_REQS; j++) begin
      if (req_i[j]) begin
        assume (front_i[j]);
      end
    end
    if (rst_ni && waiting_q) begin
      assume (req_i[watched]);
      assume (!CLASSES || high_i[watched]);
    end
    if (rst_ni && req_i[watched]) begin
      assume (!CLASSES || high_i[watched]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      assert (int'(waited_q) <= WAIT_BOUND);
      assert ((grant & ~req_i) == '0);
      assert ((req_i == '0) || (grant != '0));
      assert ((grant & (grant - 1'b1)) == '0);
    end
  end

endmodule
