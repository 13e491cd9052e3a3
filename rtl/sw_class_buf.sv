// ============================================================================
// sw_class_buf.sv : flit slots of one class, shared by its VCs
// ============================================================================

`include "sw_assert.svh"

module sw_class_buf
  import sw_pkg::*;
#(
    parameter  int unsigned NUM_VCS   = NUM_EPOCHS,
    parameter  int unsigned NUM_SLOTS = CLASS_SLOTS,
    parameter  int unsigned ATTR_W    = 1,
    parameter  int unsigned DATA_W    = 8,
    localparam int unsigned ADDR_W    = $clog2(NUM_SLOTS),
    localparam int unsigned COUNT_W   = $clog2(VC_DEPTH + 1)
) (
    input logic clk_i,
    // The assertion macros sample the asynchronous reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NUM_VCS-1:0] push_i,
    input logic [ ATTR_W-1:0] push_attr_i,
    input logic [ DATA_W-1:0] push_data_i,
    input logic [NUM_VCS-1:0] pop_i,

    output logic [NUM_VCS-1:0][COUNT_W-1:0] count_o,
    output logic [NUM_VCS-1:0]              front_valid_o,
    output logic [NUM_VCS-1:0][ ATTR_W-1:0] front_attr_o,
    output logic [NUM_VCS-1:0][ ADDR_W-1:0] front_slot_o,
    output logic [NUM_VCS-1:0]              keep_valid_o,
    output logic [NUM_VCS-1:0][ ATTR_W-1:0] keep_attr_o,
    output logic [NUM_VCS-1:0]              advance_valid_o,
    output logic [NUM_VCS-1:0][ ATTR_W-1:0] advance_attr_o,

    input  logic [ADDR_W-1:0] rd_slot_i,
    output logic [DATA_W-1:0] rd_data_o
);

  // --------------------------------------------------------------------------
  // Free slots
  // --------------------------------------------------------------------------
  // A slot is taken by the lowest free index and freed when its flit is
  // popped. The data read of a popped slot may follow one cycle later, and
  // a write to the same slot in that cycle lands only at its end.
  logic [NUM_SLOTS-1:0]             used_d;
  logic [NUM_SLOTS-1:0]             used_q;
  logic [   ADDR_W-1:0]             alloc_slot;
  logic                             alloc_valid;
  logic [   ADDR_W-1:0]             pop_slot;
  logic [  NUM_VCS-1:0][ADDR_W-1:0] head_q;

  always_comb begin
    alloc_slot  = '0;
    alloc_valid = 1'b0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!used_q[s]) begin
        alloc_slot  = ADDR_W'(s);
        alloc_valid = 1'b1;
      end
    end
  end

  always_comb begin
    pop_slot = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      pop_slot |= head_q[v] & {ADDR_W{pop_i[v]}};
    end
  end

  always_comb begin
    used_d = used_q;
    if (|pop_i) begin
      used_d[pop_slot] = 1'b0;
    end
    if (|push_i) begin
      used_d[alloc_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  // --------------------------------------------------------------------------
  // Header and payload slots
  // --------------------------------------------------------------------------
  sw_ram_2p #(
      .WIDTH(DATA_W),
      .DEPTH(NUM_SLOTS)
  ) u_slots (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (|push_i),
      .wr_addr_i(alloc_slot),
      .wr_data_i(push_data_i),
      .rd_addr_i(rd_slot_i),
      .rd_data_o(rd_data_o)
  );

  // --------------------------------------------------------------------------
  // Per-VC lists
  // --------------------------------------------------------------------------
  // Each VC keeps its front slot, the slot behind it and its last slot in
  // registers, with its own link and attribute arrays. The attributes of
  // the front are registered as well, so no array read lies between a pop
  // and the next front.
`ifndef SYNTHESIS
  logic [NUM_VCS-1:0][NUM_SLOTS-1:0] owned;
`endif

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic [COUNT_W-1:0] count_d;
    logic [COUNT_W-1:0] count_q;
    logic [ ADDR_W-1:0] head_d;
    logic [ ADDR_W-1:0] second_d;
    logic [ ADDR_W-1:0] second_q;
    logic [ ADDR_W-1:0] tail_q;
    logic [ ADDR_W-1:0] third_slot;
    logic [ ATTR_W-1:0] second_attr;
    logic               deep;
    logic               deeper;

    logic               front_valid_d;
    logic               front_valid_q;
    logic [ ATTR_W-1:0] front_attr_d;
    logic [ ATTR_W-1:0] front_attr_q;

    assign deep   = (count_q > COUNT_W'(1));
    assign deeper = (count_q > COUNT_W'(2));

    // Link to the next slot of the VC, written at its old last slot
    sw_ram_2p #(
        .WIDTH(ADDR_W),
        .DEPTH(NUM_SLOTS)
    ) u_link (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (push_i[v] && (count_q != '0)),
        .wr_addr_i(tail_q),
        .wr_data_i(alloc_slot),
        .rd_addr_i(second_q),
        .rd_data_o(third_slot)
    );

    sw_ram_2p #(
        .WIDTH(ATTR_W),
        .DEPTH(NUM_SLOTS)
    ) u_attr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (push_i[v]),
        .wr_addr_i(alloc_slot),
        .wr_data_i(push_attr_i),
        .rd_addr_i(second_q),
        .rd_data_o(second_attr)
    );

    // Next front if nothing leaves, and if the front leaves
    assign keep_valid_o[v]    = front_valid_q || push_i[v];
    assign keep_attr_o[v]     = front_valid_q ? front_attr_q : push_attr_i;
    assign advance_valid_o[v] = deep || push_i[v];
    assign advance_attr_o[v]  = deep ? second_attr : push_attr_i;

    // The pop steers only these last multiplexers.
    assign front_valid_d      = pop_i[v] ? advance_valid_o[v] : keep_valid_o[v];
    assign front_attr_d       = pop_i[v] ? advance_attr_o[v] : keep_attr_o[v];

    always_comb begin
      count_d = count_q;
      if (push_i[v] && !pop_i[v]) begin
        count_d = count_q + COUNT_W'(1);
      end else if (pop_i[v] && !push_i[v]) begin
        count_d = count_q - COUNT_W'(1);
      end
    end

    always_comb begin
      head_d   = head_q[v];
      second_d = second_q;
      if (pop_i[v]) begin
        head_d   = deep ? second_q : alloc_slot;
        second_d = deeper ? third_slot : alloc_slot;
      end else if (push_i[v] && (count_q == '0)) begin
        head_d = alloc_slot;
      end else if (push_i[v] && (count_q == COUNT_W'(1))) begin
        second_d = alloc_slot;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q       <= '0;
        head_q[v]     <= '0;
        second_q      <= '0;
        tail_q        <= '0;
        front_valid_q <= 1'b0;
        front_attr_q  <= '0;
      end else begin
        count_q       <= count_d;
        head_q[v]     <= head_d;
        second_q      <= second_d;
        front_valid_q <= front_valid_d;
        front_attr_q  <= front_attr_d;
        if (push_i[v]) begin
          tail_q <= alloc_slot;
        end
      end
    end

    assign count_o[v]       = count_q;
    assign front_valid_o[v] = front_valid_q;
    assign front_attr_o[v]  = front_attr_q;
    assign front_slot_o[v]  = head_q[v];

    // ------------------------------------------------------------------------
    // Per-VC assertions
    // ------------------------------------------------------------------------
    `SW_ASSERT(a_count_depth, int'(count_q) <= VC_DEPTH)
    `SW_ASSERT(a_push_below_depth, push_i[v] && !pop_i[v] |-> int'(count_q) < VC_DEPTH)
    `SW_ASSERT(a_pop_nonempty, pop_i[v] |-> front_valid_q)
    `SW_ASSERT(a_front_matches_count, front_valid_q == (count_q != '0))
    `SW_ASSERT(a_head_used, front_valid_q |-> used_q[head_q[v]])
    `SW_ASSERT(a_second_used, deep |-> used_q[second_q] && (second_q != head_q[v]))
    `SW_ASSERT(a_tail_used, front_valid_q |-> used_q[tail_q])
    `SW_ASSERT(a_single_head_tail, (count_q == COUNT_W'(1)) |-> (tail_q == head_q[v]))

`ifndef SYNTHESIS
    // Shadow queue of the VC: slot and attributes in arrival order
    typedef struct packed {
      logic [ADDR_W-1:0] slot;
      logic [ATTR_W-1:0] attr;
    } shadow_t;

    shadow_t              shadow_q  [$];
    shadow_t              leaving;
    shadow_t              behind;
    logic    [ADDR_W-1:0] last_slot;

    always_comb begin
      leaving   = '0;
      behind    = '0;
      last_slot = '0;
      if (shadow_q.size() > 0) begin
        leaving   = shadow_q[0];
        last_slot = shadow_q[shadow_q.size()-1].slot;
      end
      if (shadow_q.size() > 1) begin
        behind = shadow_q[1];
      end
      owned[v] = '0;
      for (int i = 0; i < shadow_q.size(); i++) begin
        owned[v][shadow_q[i].slot] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q.delete();
      end else begin
        if (pop_i[v] && (shadow_q.size() != 0)) begin
          void'(shadow_q.pop_front());
        end
        if (push_i[v]) begin
          shadow_q.push_back('{slot: alloc_slot, attr: push_attr_i});
        end
      end
    end

    `SW_ASSERT(a_shadow_count, shadow_q.size() == int'(count_q))
    `SW_ASSERT(a_pop_in_order,
               pop_i[v] |-> (leaving.slot == head_q[v]) && (leaving.attr == front_attr_q))
    `SW_ASSERT(a_second_in_order,
               deep |-> (behind.slot == second_q) && (behind.attr == second_attr))
    `SW_ASSERT(a_tail_in_order, front_valid_q |-> last_slot == tail_q)

    `SW_COVER(c_vc_full, int'(count_q) == VC_DEPTH)
    `SW_COVER(c_push_and_pop, push_i[v] && pop_i[v])
`endif
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_push_one_hot, $onehot0(push_i))
  `SW_ASSERT(a_pop_one_hot, $onehot0(pop_i))
  `SW_ASSERT(a_push_has_slot, (|push_i) |-> alloc_valid)
  `SW_ASSERT(a_pop_slot_used, (|pop_i) |-> used_q[pop_slot])
  `SW_ASSERT(a_vcs, (NUM_VCS >= 1) && (NUM_VCS <= NUM_EPOCHS))
  `SW_ASSERT(a_slots, (NUM_SLOTS <= CLASS_SLOTS) && (NUM_SLOTS >= NUM_VCS * VC_MIN_SLOTS))

`ifndef SYNTHESIS
  // Every used slot is on exactly one list, and no slot is lost
  int unsigned held;

  always_comb begin
    held = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      held += int'(count_o[v]);
    end
  end

  // A slot on two lists, or twice on one, makes the union smaller than the
  // sum of the counts.
  logic [NUM_SLOTS-1:0] owned_any;

  always_comb begin
    owned_any = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      owned_any |= owned[v];
    end
  end

  `SW_ASSERT(a_used_matches_lists, $countones(used_q) == held)
  `SW_ASSERT(a_used_matches_shadow, owned_any == used_q)

  for (genvar a = 0; a < NUM_VCS; a++) begin : g_apart
    for (genvar b = a + 1; b < NUM_VCS; b++) begin : g_pair
      `SW_ASSERT(a_fronts_apart,
                 front_valid_o[a] && front_valid_o[b] |-> front_slot_o[a] != front_slot_o[b])
    end
  end

  `SW_COVER(c_class_full, $countones(used_q) == NUM_SLOTS)
`endif

endmodule
