// ============================================================================
// fv_axi_order_chain.sv : order chain release order and progress proof
// ============================================================================

module fv_axi_order_chain #(
    parameter  int unsigned NUM_RECORDS = 4,
    parameter  int unsigned ID_W        = 2,
    localparam int unsigned REC_W       = (NUM_RECORDS > 1) ? $clog2(NUM_RECORDS) : 1
) (
    input logic             clk_i,
    input logic             alloc_valid_i,
    input logic [REC_W-1:0] alloc_record_i,
    input logic [ ID_W-1:0] alloc_id_i,
    input logic             done_valid_i,
    input logic [REC_W-1:0] done_record_i
);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Order chain
  // --------------------------------------------------------------------------
  logic [NUM_RECORDS-1:0] waiting;

  sw_axi_order_chain #(
      .NUM_RECORDS(NUM_RECORDS),
      .ID_W       (ID_W)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_record_i(alloc_record_i),
      .alloc_id_i    (alloc_id_i),
      .done_valid_i  (done_valid_i),
      .done_record_i (done_record_i),
      .waiting_o     (waiting)
  );

  // --------------------------------------------------------------------------
  // Reference: live records, their IDs and their allocation order
  // --------------------------------------------------------------------------
  // older_q[x][y] is set while x and y live and x was allocated first
  logic [NUM_RECORDS-1:0]                  live_q;
  logic [NUM_RECORDS-1:0][       ID_W-1:0] id_q;
  logic [NUM_RECORDS-1:0][NUM_RECORDS-1:0] older_q;
  logic [NUM_RECORDS-1:0]                  waiting_q;
  logic [NUM_RECORDS-1:0]                  fresh_q;
  logic [NUM_RECORDS-1:0]                  earlier;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q    <= '0;
      id_q      <= '0;
      older_q   <= '0;
      waiting_q <= '0;
      fresh_q   <= '0;
    end else begin
      waiting_q <= waiting;
      fresh_q   <= '0;
      if (done_valid_i) begin
        live_q[done_record_i] <= 1'b0;
        for (int x = 0; x < NUM_RECORDS; x++) begin
          older_q[x][done_record_i] <= 1'b0;
          older_q[done_record_i][x] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        live_q[alloc_record_i]  <= 1'b1;
        id_q[alloc_record_i]    <= alloc_id_i;
        fresh_q[alloc_record_i] <= 1'b1;
        for (int x = 0; x < NUM_RECORDS; x++) begin
          older_q[x][alloc_record_i] <= live_q[x] && !(done_valid_i && done_record_i == REC_W'(x));
          older_q[alloc_record_i][x] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      earlier[r] = 1'b0;
      for (int x = 0; x < NUM_RECORDS; x++) begin
        earlier[r] |= older_q[x][r] && id_q[x] == id_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // A free record is allocated, and a return unit releases only a live
  // record that does not wait
  always_comb begin
    if (!rst_ni) begin
      assume (!alloc_valid_i && !done_valid_i);
    end
    if (alloc_valid_i) begin
      assume (int'(alloc_record_i) < NUM_RECORDS);
      assume (!live_q[alloc_record_i]);
    end
    if (done_valid_i) begin
      assume (int'(done_record_i) < NUM_RECORDS);
      assume (live_q[done_record_i]);
      assume (!waiting[done_record_i]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // Release in allocation order within an ID
      if (done_valid_i) begin
        assert (!earlier[done_record_i]);
      end

      for (int r = 0; r < NUM_RECORDS; r++) begin
        // A record waits exactly while an earlier record of its ID lives, so
        // it stops waiting in the cycle after its last predecessor finishes
        assert (waiting[r] == (live_q[r] && earlier[r]));

        // Once released, a record never waits again until it is freed
        if (live_q[r] && !fresh_q[r] && !waiting_q[r]) begin
          assert (!waiting[r]);
        end
      end
    end
  end

endmodule
