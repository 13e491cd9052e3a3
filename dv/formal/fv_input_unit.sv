// ============================================================================
// fv_input_unit.sv : input unit order and occupancy proof harness
// ============================================================================

module fv_input_unit
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input logic                   clk_i,
    input sw_flit_t               flit_i,
    input logic     [NUM_VCS-1:0] va_grant_i,
    input sw_port_e [NUM_VCS-1:0] va_port_i,
    input logic                   sa_grant_i,
    input logic     [   VC_W-1:0] sa_grant_vc_i,
    input logic                   pick_i
);

  localparam int unsigned PTR_W = $clog2(VC_DEPTH);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  sw_credit_t                            credit;
  logic       [NUM_VCS-1:0]              vc_valid;
  logic       [NUM_VCS-1:0]              vc_head;
  logic       [NUM_VCS-1:0]              vc_tail;
  logic       [NUM_VCS-1:0]              vc_owns;
  sw_port_e   [NUM_VCS-1:0]              vc_out_port;
  logic       [NUM_VCS-1:0][  AGE_W-1:0] vc_age;
  logic       [NUM_VCS-1:0]              vc_empty;
  logic       [NUM_VCS-1:0]              vc_popped;
  logic       [NUM_VCS-1:0]              cand_keep_valid;
  sw_port_mask_t [NUM_VCS-1:0]           cand_keep_mask;
  logic       [NUM_VCS-1:0]              cand_pop_valid;
  sw_port_mask_t [NUM_VCS-1:0]           cand_pop_mask;
  sw_flit_t                              rd_flit;

  sw_input_unit #(
      .NUM_VCS(NUM_VCS)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flit_i           (flit_i),
      .credit_o         (credit),
      .vc_valid_o       (vc_valid),
      .vc_head_o        (vc_head),
      .vc_tail_o        (vc_tail),
      .vc_owns_o        (vc_owns),
      .vc_out_port_o    (vc_out_port),
      .vc_age_o         (vc_age),
      .vc_empty_o       (vc_empty),
      .vc_popped_o      (vc_popped),
      .cand_keep_valid_o(cand_keep_valid),
      .cand_keep_mask_o (cand_keep_mask),
      .cand_pop_valid_o (cand_pop_valid),
      .cand_pop_mask_o  (cand_pop_mask),
      .va_grant_i       (va_grant_i),
      .va_port_i        (va_port_i),
      .sa_grant_i       (sa_grant_i),
      .sa_grant_vc_i    (sa_grant_vc_i),
      .rd_flit_o        (rd_flit)
  );

  // --------------------------------------------------------------------------
  // Port-side bookkeeping
  // --------------------------------------------------------------------------
  // Per VC: flits written and not popped, flits written and not credited,
  // and whether a packet is open on the link.
  logic [NUM_VCS-1:0][COUNT_W-1:0] buffered_q;
  logic [NUM_VCS-1:0][COUNT_W-1:0] uncredited_q;
  logic [NUM_VCS-1:0]              open_q;
  logic [NUM_VCS-1:0]              write;
  logic [NUM_VCS-1:0]              pop;
  logic [NUM_VCS-1:0]              refund;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      write[v]  = flit_i.valid && (flit_i.vc == VC_W'(v));
      pop[v]    = sa_grant_i && (sa_grant_vc_i == VC_W'(v));
      refund[v] = credit.valid && (credit.vc == VC_W'(v));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffered_q   <= '0;
      uncredited_q <= '0;
      open_q       <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        buffered_q[v]   <= buffered_q[v] + COUNT_W'(write[v]) - COUNT_W'(pop[v]);
        uncredited_q[v] <= uncredited_q[v] + COUNT_W'(write[v]) - COUNT_W'(refund[v]);
        if (write[v]) begin
          open_q[v] <= !flit_i.tail;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Upstream output unit and allocators
  // --------------------------------------------------------------------------
  // Credits reach the sender without delay, the tightest case.
  always_comb begin
    if (!rst_ni) begin
      assume (!flit_i.valid && !sa_grant_i && (va_grant_i == '0));
    end else begin
      if (flit_i.valid) begin
        assume (int'(flit_i.vc) < NUM_VCS);
        assume (int'(uncredited_q[flit_i.vc]) < VC_DEPTH);
        assume (flit_i.head == !open_q[flit_i.vc]);
        assume (!(flit_i.head && flit_i.tail));
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (va_grant_i[v]) begin
          assume (vc_valid[v] && vc_head[v] && !vc_owns[v]);
        end
      end
      if (sa_grant_i) begin
        assume (int'(sa_grant_vc_i) < NUM_VCS);
        assume (vc_valid[sa_grant_vc_i]);
        assume (vc_owns[sa_grant_vc_i] || va_grant_i[sa_grant_vc_i]);
        assume (!(va_grant_i[sa_grant_vc_i] && vc_tail[sa_grant_vc_i]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tracked flit
  // --------------------------------------------------------------------------
  // One write to the symbolic VC is picked at random. Its place in the queue
  // counts down with every pop of that VC, and it must be the flit read out
  // after the pop that finds it at the front. The VC is a register with no
  // reset and no load, so it keeps an arbitrary first value.
  logic [VC_W-1:0] tracked_vc;

  always_ff @(posedge clk_i) tracked_vc <= tracked_vc;

  logic                  track_write;
  logic                  track_pop;
  logic                  tracking_q;
  logic                  due_q;
  logic [   COUNT_W-1:0] ahead_q;
  logic [   COUNT_W-1:0] ahead_at_write;
  logic                  tracked_head_q;
  logic                  tracked_tail_q;
  sw_header_t            tracked_header_q;
  logic [FLIT_DATA_W-1:0] tracked_data_q;

  assign track_write    = write[tracked_vc] && pick_i && !tracking_q && !due_q;
  assign track_pop      = pop[tracked_vc];
  assign ahead_at_write = buffered_q[tracked_vc] - COUNT_W'(track_pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      due_q      <= 1'b0;
      ahead_q    <= '0;
    end else begin
      due_q <= tracking_q && track_pop && (ahead_q == '0);
      if (track_write) begin
        tracking_q       <= 1'b1;
        ahead_q          <= ahead_at_write;
        tracked_head_q   <= flit_i.head;
        tracked_tail_q   <= flit_i.tail;
        tracked_header_q <= flit_i.header;
        tracked_data_q   <= flit_i.data;
      end else if (tracking_q && track_pop) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - COUNT_W'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      assume (int'(tracked_vc) < NUM_VCS);

      // Never written while full
      for (int v = 0; v < NUM_VCS; v++) begin
        assert (!write[v] || (int'(buffered_q[v]) < VC_DEPTH));
        assert (int'(buffered_q[v]) <= int'(uncredited_q[v]));
        assert (int'(uncredited_q[v]) <= VC_DEPTH);
        assert (vc_valid[v] == (buffered_q[v] != '0));
        assert (vc_empty[v] == (buffered_q[v] == '0));
      end

      // Exactly one read per pop, of the popped VC
      assert (rd_flit.valid == credit.valid);

      // Tracked flit in the queue, at the front, and read out
      if (tracking_q) begin
        assert (ahead_q < buffered_q[tracked_vc]);
      end
      if (tracking_q && (ahead_q == '0)) begin
        assert (vc_valid[tracked_vc]);
        assert (vc_head[tracked_vc] == tracked_head_q);
        assert (vc_tail[tracked_vc] == tracked_tail_q);
        assert (!tracked_head_q || cand_keep_valid[tracked_vc]);
        assert (cand_keep_mask[tracked_vc] == tracked_header_q.route_mask);
      end
      if (due_q) begin
        assert (rd_flit.valid && (rd_flit.vc == tracked_vc));
        assert (rd_flit.head == tracked_head_q);
        assert (rd_flit.tail == tracked_tail_q);
        assert (rd_flit.header == tracked_header_q);
        assert (rd_flit.data == tracked_data_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction strengthening
  // --------------------------------------------------------------------------
  // Internal state agrees with the port-side count and the tracked entry sits
  // in the slot its place in the queue names.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_strengthen
    logic [PTR_W:0]   slot_sum;
    logic [PTR_W-1:0] tracked_slot;

    assign slot_sum     = (PTR_W + 1)'(dut.g_vc[v].rd_ptr_q) + (PTR_W + 1)'(ahead_q);
    assign tracked_slot = (int'(slot_sum) >= VC_DEPTH) ? PTR_W'(int'(slot_sum) - VC_DEPTH)
                                                       : PTR_W'(slot_sum);

    always_comb begin
      if (rst_ni) begin
        assert (dut.g_vc[v].count_q == buffered_q[v]);
        assert (int'(dut.g_vc[v].rd_ptr_q) < VC_DEPTH);
        assert (int'(dut.g_vc[v].wr_ptr_q) < VC_DEPTH);
        assert ((int'(dut.g_vc[v].rd_ptr_q) + int'(buffered_q[v])) % VC_DEPTH
                == int'(dut.g_vc[v].wr_ptr_q));
        assert (uncredited_q[v] - buffered_q[v] == COUNT_W'(refund[v]));
        if (dut.g_vc[v].front_valid_q) begin
          assert (dut.g_vc[v].front_head_q == dut.g_vc[v].slot_head_q[dut.g_vc[v].rd_ptr_q]);
          assert (dut.g_vc[v].front_tail_q == dut.g_vc[v].slot_tail_q[dut.g_vc[v].rd_ptr_q]);
          assert (dut.g_vc[v].front_mask_q == dut.g_vc[v].slot_mask_q[dut.g_vc[v].rd_ptr_q]);
        end
        if (tracking_q && (tracked_vc == VC_W'(v))) begin
          assert (dut.g_vc[v].u_buffer.mem_q[tracked_slot]
                  == {tracked_header_q, tracked_data_q});
          assert (dut.g_vc[v].slot_head_q[tracked_slot] == tracked_head_q);
          assert (dut.g_vc[v].slot_tail_q[tracked_slot] == tracked_tail_q);
          assert (dut.g_vc[v].slot_mask_q[tracked_slot] == tracked_header_q.route_mask);
        end
        if (due_q && (tracked_vc == VC_W'(v))) begin
          assert (vc_popped == (NUM_VCS'(1) << v));
          assert (dut.g_vc[v].u_buffer.mem_q[dut.read_addr_q]
                  == {tracked_header_q, tracked_data_q});
        end
      end
    end
  end

endmodule
