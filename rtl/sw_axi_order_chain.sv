// ============================================================================
// sw_axi_order_chain.sv : per-ID response order over transaction records
// ============================================================================

`include "sw_assert.svh"

module sw_axi_order_chain #(
    parameter  int unsigned NUM_RECORDS = 16,
    parameter  int unsigned ID_W        = 8,
    localparam int unsigned REC_W       = (NUM_RECORDS > 1) ? $clog2(NUM_RECORDS) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   alloc_valid_i,
    input  logic [      REC_W-1:0] alloc_record_i,
    input  logic [       ID_W-1:0] alloc_id_i,
    input  logic                   done_valid_i,
    input  logic [      REC_W-1:0] done_record_i,
    output logic [NUM_RECORDS-1:0] waiting_o
);

  // --------------------------------------------------------------------------
  // Record state
  // --------------------------------------------------------------------------
  logic [NUM_RECORDS-1:0]            live_d;
  logic [NUM_RECORDS-1:0]            live_q;
  logic [NUM_RECORDS-1:0][ ID_W-1:0] id_d;
  logic [NUM_RECORDS-1:0][ ID_W-1:0] id_q;
  logic [NUM_RECORDS-1:0]            tail_d;
  logic [NUM_RECORDS-1:0]            tail_q;
  logic [NUM_RECORDS-1:0]            waiting_d;
  logic [NUM_RECORDS-1:0]            waiting_q;
  logic [NUM_RECORDS-1:0]            has_succ_d;
  logic [NUM_RECORDS-1:0]            has_succ_q;
  logic [NUM_RECORDS-1:0][REC_W-1:0] succ_d;
  logic [NUM_RECORDS-1:0][REC_W-1:0] succ_q;

  logic [NUM_RECORDS-1:0]            alloc_hit;
  logic [NUM_RECORDS-1:0]            done_hit;
  logic [NUM_RECORDS-1:0]            release_hit;
  logic [NUM_RECORDS-1:0]            pred_hit;
  logic                              pred_found;
  logic                              succ_ready;

  // --------------------------------------------------------------------------
  // Decode and tail lookup
  // --------------------------------------------------------------------------
  // The tail finishing in this cycle does not count, so a record allocated
  // in the cycle of its predecessor's last response never waits. Without
  // this the new record would wait on a record that is already gone.
  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      alloc_hit[r]   = alloc_valid_i && (alloc_record_i == REC_W'(r));
      done_hit[r]    = done_valid_i && (done_record_i == REC_W'(r));
      release_hit[r] = 1'b0;
      pred_hit[r]    = live_q[r] && tail_q[r] && (id_q[r] == alloc_id_i) && !done_hit[r];
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (done_hit[r] && has_succ_q[r]) begin
        release_hit[succ_q[r]] = 1'b1;
      end
    end
    pred_found = |pred_hit;
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      live_d[r]     = live_q[r];
      id_d[r]       = id_q[r];
      tail_d[r]     = tail_q[r];
      waiting_d[r]  = waiting_q[r] && !release_hit[r];
      has_succ_d[r] = has_succ_q[r];
      succ_d[r]     = succ_q[r];

      if (done_hit[r]) begin
        live_d[r]     = 1'b0;
        tail_d[r]     = 1'b0;
        waiting_d[r]  = 1'b0;
        has_succ_d[r] = 1'b0;
        succ_d[r]     = '0;
      end

      if (alloc_valid_i && pred_hit[r]) begin
        tail_d[r]     = 1'b0;
        has_succ_d[r] = 1'b1;
        succ_d[r]     = alloc_record_i;
      end

      if (alloc_hit[r]) begin
        live_d[r]     = 1'b1;
        id_d[r]       = alloc_id_i;
        tail_d[r]     = 1'b1;
        waiting_d[r]  = pred_found;
        has_succ_d[r] = 1'b0;
        succ_d[r]     = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      id_q       <= '0;
      tail_q     <= '0;
      waiting_q  <= '0;
      has_succ_q <= '0;
      succ_q     <= '0;
    end else begin
      live_q     <= live_d;
      id_q       <= id_d;
      tail_q     <= tail_d;
      waiting_q  <= waiting_d;
      has_succ_q <= has_succ_d;
      succ_q     <= succ_d;
    end
  end

  assign waiting_o  = waiting_q;

  // A successor is released once, while it lives and waits
  assign succ_ready = live_q[succ_q[done_record_i]] && waiting_q[succ_q[done_record_i]];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_alloc_in_range, alloc_valid_i |-> int'(alloc_record_i) < NUM_RECORDS)
  `SW_ASSERT(a_done_in_range, done_valid_i |-> int'(done_record_i) < NUM_RECORDS)
  `SW_ASSERT(a_alloc_free, alloc_valid_i |-> !live_q[alloc_record_i])
  `SW_ASSERT(a_done_live, done_valid_i |-> live_q[done_record_i])
  `SW_ASSERT(a_done_not_waiting, done_valid_i |-> !waiting_q[done_record_i])
  `SW_ASSERT(a_alloc_done_apart, alloc_valid_i && done_valid_i |-> alloc_record_i != done_record_i)
  `SW_ASSERT(a_one_pred, $onehot0(pred_hit))
  `SW_ASSERT(a_release_once, done_valid_i && has_succ_q[done_record_i] |-> succ_ready)

  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_check
    `SW_ASSERT(a_waiting_live, waiting_q[r] |-> live_q[r])
    `SW_ASSERT(a_succ_live, has_succ_q[r] |-> live_q[r] && !tail_q[r])
    for (genvar s = r + 1; s < NUM_RECORDS; s++) begin : g_pair
      `SW_ASSERT(a_one_tail_per_id,
                 !(live_q[r] && tail_q[r] && live_q[s] && tail_q[s] && id_q[r] == id_q[s]))
    end
  end

endmodule
