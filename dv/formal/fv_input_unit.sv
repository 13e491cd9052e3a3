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

  localparam int unsigned CLASS_VCS = NUM_VCS / NUM_CLASSES;
  localparam int unsigned NUM_SLOTS = (NUM_VCS == MAX_VCS) ? CLASS_SLOTS : VC_DEPTH;
  localparam int unsigned ADDR_W = $clog2(NUM_SLOTS);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned SUM_W = COUNT_W + 1;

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
  sw_credit_t                             credit;
  logic          [NUM_VCS-1:0]            vc_valid;
  logic          [NUM_VCS-1:0]            vc_head;
  logic          [NUM_VCS-1:0]            vc_tail;
  logic          [NUM_VCS-1:0]            vc_owns;
  sw_port_e      [NUM_VCS-1:0]            vc_out_port;
  logic          [NUM_VCS-1:0][AGE_W-1:0] vc_age;
  logic          [NUM_VCS-1:0]            vc_empty;
  logic          [NUM_VCS-1:0]            vc_popped;
  logic          [NUM_VCS-1:0]            cand_keep_valid;
  sw_port_mask_t [NUM_VCS-1:0]            cand_keep_mask;
  logic          [NUM_VCS-1:0]            cand_pop_valid;
  sw_port_mask_t [NUM_VCS-1:0]            cand_pop_mask;
  sw_flit_t                               rd_flit;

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

  // Slots the sending rule lets the upstream claim for each VC
  function automatic logic [SUM_W-1:0] claimed(int unsigned v, logic [COUNT_W-1:0] own_extra);
    logic [SUM_W-1:0] other;
    logic [SUM_W-1:0] kept;
    kept = '0;
    if (NUM_VCS == MAX_VCS) begin
      other = SUM_W'(uncredited_q[v^NUM_CLASSES]);
      kept  = (other > SUM_W'(VC_MIN_SLOTS)) ? other : SUM_W'(VC_MIN_SLOTS);
    end
    return SUM_W'(uncredited_q[v]) + SUM_W'(own_extra) + kept;
  endfunction

  // --------------------------------------------------------------------------
  // Upstream output unit and allocators
  // --------------------------------------------------------------------------
  // Credits reach the sender without delay, the tightest case. The sender
  // keeps to the sending rule.
  always_comb begin
    if (!rst_ni) begin
      assume (!flit_i.valid && !sa_grant_i && (va_grant_i == '0));
    end else begin
      if (flit_i.valid) begin
        assume (int'(flit_i.vc) < NUM_VCS);
        assume (int'(claimed(int'(flit_i.vc), COUNT_W'(1))) <= NUM_SLOTS);
        assume (flit_i.head == !open_q[flit_i.vc]);
        assume (!flit_i.head || (flit_i.vc == vc_of(flit_i.header.epoch, flit_i.header.msg_class)));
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

  logic                         track_write;
  logic                         track_pop;
  logic                         tracking_q;
  logic                         due_q;
  logic       [    COUNT_W-1:0] ahead_q;
  logic       [    COUNT_W-1:0] ahead_at_write;
  logic                         tracked_head_q;
  logic                         tracked_tail_q;
  sw_header_t                   tracked_header_q;
  logic       [FLIT_DATA_W-1:0] tracked_data_q;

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

  sw_input_entry_t tracked_entry;
  sw_slot_attr_t   tracked_attr;

  assign tracked_entry = '{
          dst: tracked_header_q.dst,
          src: tracked_header_q.src,
          mode: tracked_header_q.mode,
          lth: tracked_header_q.lth,
          data: tracked_data_q
      };
  assign tracked_attr = '{
          head: tracked_head_q,
          tail: tracked_tail_q,
          route_mask: tracked_header_q.route_mask
      };

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      assume (int'(tracked_vc) < NUM_VCS);

      for (int v = 0; v < NUM_VCS; v++) begin
        // Occupancy within the upstream's outstanding count, and the rule
        assert (int'(buffered_q[v]) <= int'(uncredited_q[v]));
        assert (int'(uncredited_q[v]) <= VC_DEPTH);
        assert (int'(claimed(v, '0)) <= NUM_SLOTS);
        assert (vc_valid[v] == (buffered_q[v] != '0));
        assert (vc_empty[v] == (buffered_q[v] == '0));
      end

      // Exactly one read per pop, of the popped VC
      assert (rd_flit.valid == credit.valid);

      // Tracked flit in the queue, at the front, and read out
      if ((tracking_q || due_q) && tracked_head_q) begin
        assert (tracked_vc == vc_of(tracked_header_q.epoch, tracked_header_q.msg_class));
      end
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
      if (tracking_q && (ahead_q == COUNT_W'(1)) && tracked_head_q) begin
        assert (cand_pop_valid[tracked_vc]);
        assert (cand_pop_mask[tracked_vc] == tracked_header_q.route_mask);
      end
      if (due_q) begin
        assert (rd_flit.valid && (rd_flit.vc == tracked_vc));
        assert (rd_flit.head == tracked_head_q);
        assert (rd_flit.tail == tracked_tail_q);
        assert (rd_flit.header.dst == tracked_header_q.dst);
        assert (rd_flit.header.src == tracked_header_q.src);
        assert (rd_flit.header.mode == tracked_header_q.mode);
        assert (rd_flit.header.lth == tracked_header_q.lth);
        assert (!tracked_head_q || (rd_flit.header.msg_class == tracked_header_q.msg_class));
        assert (!tracked_head_q || (rd_flit.header.epoch == tracked_header_q.epoch));
        assert (rd_flit.data == tracked_data_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot order of every VC
  // --------------------------------------------------------------------------
  // The harness follows which slot each queued flit of a VC occupies, from
  // the slot the class buffer allocates at each write.
  logic [NUM_VCS-1:0][VC_DEPTH-1:0][ADDR_W-1:0] place_q;
  logic [NUM_VCS-1:0][  ADDR_W-1:0]             alloc;
  logic [ ADDR_W-1:0]                           due_slot_q;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_alloc
    assign alloc[v] = dut.g_class[v%NUM_CLASSES].u_class_buf.alloc_slot;
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int i = 0; i < VC_DEPTH; i++) begin
        if (pop[v] && (i + 1 < VC_DEPTH)) begin
          place_q[v][i] <= place_q[v][i+1];
        end
      end
      if (write[v]) begin
        place_q[v][buffered_q[v]-COUNT_W'(pop[v])] <= alloc[v];
      end
      if (pop[v] && (v == int'(tracked_vc))) begin
        due_slot_q <= place_q[v][0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction strengthening
  // --------------------------------------------------------------------------
  // Every queued flit sits in its own used slot, the list links and the
  // registered front, second and last slots follow the queue order, and the
  // tracked flit's slot holds its entry and attributes.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_strengthen_class
    logic [SUM_W-1:0] held;

    always_comb begin
      held = '0;
      for (int e = 0; e < CLASS_VCS; e++) begin
        held += SUM_W'(buffered_q[e*NUM_CLASSES+c]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert ($countones(dut.g_class[c].u_class_buf.used_q) == int'(held));
        for (int v = 0; v < NUM_VCS; v++) begin
          for (int i = 0; i < VC_DEPTH; i++) begin
            if ((v % NUM_CLASSES == c) && (i < int'(buffered_q[v]))) begin
              assert (int'(place_q[v][i]) < NUM_SLOTS);
              assert (dut.g_class[c].u_class_buf.used_q[place_q[v][i]]);
              for (int w = 0; w < NUM_VCS; w++) begin
                for (int j = 0; j < VC_DEPTH; j++) begin
                  if ((w % NUM_CLASSES == c) && (j < int'(buffered_q[w])) && ((w != v) || (j != i))) begin
                    assert (place_q[v][i] != place_q[w][j]);
                  end
                end
              end
            end
          end
        end
      end
    end

    for (genvar e = 0; e < CLASS_VCS; e++) begin : g_strengthen_vc
      localparam int unsigned V = e * NUM_CLASSES + c;

      always_comb begin
        if (rst_ni) begin
          assert (dut.g_class[c].u_class_buf.g_vc[e].count_q == buffered_q[V]);
          assert (dut.g_class[c].u_class_buf.g_vc[e].front_valid_q == (buffered_q[V] != '0));
          if (buffered_q[V] != '0) begin
            assert (dut.g_class[c].u_class_buf.head_q[e] == place_q[V][0]);
            assert (dut.g_class[c].u_class_buf.g_vc[e].tail_q
                    == place_q[V][buffered_q[V]-COUNT_W'(1)]);
            assert (dut.g_class[c].u_class_buf.g_vc[e].front_attr_q
                    == dut.g_class[c].u_class_buf.g_vc[e].u_attr.mem_q[place_q[V][0]]);
          end
          if (buffered_q[V] > COUNT_W'(1)) begin
            assert (dut.g_class[c].u_class_buf.g_vc[e].second_q == place_q[V][1]);
          end
          for (int i = 0; i + 1 < VC_DEPTH; i++) begin
            if (i + 1 < int'(buffered_q[V])) begin
              assert (dut.g_class[c].u_class_buf.g_vc[e].u_link.mem_q[place_q[V][i]]
                      == place_q[V][i+1]);
            end
          end
          assert (uncredited_q[V] - buffered_q[V] == COUNT_W'(refund[V]));
          if (tracking_q && (tracked_vc == VC_W'(V))) begin
            assert (dut.g_class[c].u_class_buf.u_slots.mem_q[place_q[V][ahead_q]] == tracked_entry);
            assert (dut.g_class[c].u_class_buf.g_vc[e].u_attr.mem_q[place_q[V][ahead_q]]
                    == tracked_attr);
          end
          if (due_q && (tracked_vc == VC_W'(V))) begin
            assert (vc_popped == (NUM_VCS'(1) << V));
            assert (dut.read_slot_q == due_slot_q);
            assert (dut.read_class_q == (NUM_CLASSES'(1) << c));
            assert (dut.g_class[c].u_class_buf.u_slots.mem_q[due_slot_q] == tracked_entry);
          end
        end
      end
    end
  end

endmodule
