// ============================================================================
// sw_input_unit.sv : router input port, class buffers and VC state
// ============================================================================

`include "sw_assert.svh"

module sw_input_unit
  import sw_pkg::*;
#(
    parameter int unsigned NUM_VCS = MAX_VCS
) (
    input logic clk_i,
    // The assertion macros sample the asynchronous reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  sw_flit_t   flit_i,
    output sw_credit_t credit_o,

    output logic     [NUM_VCS-1:0]            vc_valid_o,
    output logic     [NUM_VCS-1:0]            vc_head_o,
    output logic     [NUM_VCS-1:0]            vc_tail_o,
    output logic     [NUM_VCS-1:0]            vc_owns_o,
    output sw_port_e [NUM_VCS-1:0]            vc_out_port_o,
    output logic     [NUM_VCS-1:0][AGE_W-1:0] vc_age_o,
    output logic     [NUM_VCS-1:0]            vc_empty_o,
    output logic     [NUM_VCS-1:0]            vc_popped_o,

    output logic          [NUM_VCS-1:0] cand_keep_valid_o,
    output sw_port_mask_t [NUM_VCS-1:0] cand_keep_mask_o,
    output logic          [NUM_VCS-1:0] cand_pop_valid_o,
    output sw_port_mask_t [NUM_VCS-1:0] cand_pop_mask_o,

    input logic     [NUM_VCS-1:0] va_grant_i,
    input sw_port_e [NUM_VCS-1:0] va_port_i,
    input logic                   sa_grant_i,
    input logic     [   VC_W-1:0] sa_grant_vc_i,

    output sw_flit_t rd_flit_o
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned CLASS_VCS = NUM_VCS / NUM_CLASSES;
  localparam int unsigned NUM_SLOTS = (NUM_VCS == MAX_VCS) ? CLASS_SLOTS : VC_DEPTH;
  localparam int unsigned ADDR_W = $clog2(NUM_SLOTS);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned ATTR_W = $bits(sw_slot_attr_t);
  localparam int unsigned ENTRY_W = $bits(sw_input_entry_t);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // --------------------------------------------------------------------------
  // Buffer events
  // --------------------------------------------------------------------------
  logic            [NUM_VCS-1:0]              push;
  logic            [NUM_VCS-1:0]              pop;
  sw_slot_attr_t                              write_attr;
  sw_input_entry_t                            write_entry;

  // Per VC, from the class buffer of its class
  logic            [NUM_VCS-1:0][COUNT_W-1:0] buf_count;
  logic            [NUM_VCS-1:0]              front_valid;
  sw_slot_attr_t   [NUM_VCS-1:0]              front_attr;
  logic            [NUM_VCS-1:0][ ADDR_W-1:0] front_slot;
  logic            [NUM_VCS-1:0]              keep_valid;
  sw_slot_attr_t   [NUM_VCS-1:0]              keep_attr;
  logic            [NUM_VCS-1:0]              advance_valid;
  sw_slot_attr_t   [NUM_VCS-1:0]              advance_attr;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      push[v] = flit_i.valid && (flit_i.vc == VC_W'(v));
      pop[v]  = sa_grant_i && (sa_grant_vc_i == VC_W'(v));
    end
  end

  assign write_attr = '{
          head: flit_i.head,
          tail: flit_i.tail,
          route_mask: flit_i.header.route_mask
      };

  assign write_entry = '{
          dst: flit_i.header.dst,
          src: flit_i.header.src,
          mode: flit_i.header.mode,
          lth: flit_i.header.lth,
          data: flit_i.data
      };

  // --------------------------------------------------------------------------
  // Class buffers
  // --------------------------------------------------------------------------
  // VC v belongs to class v % NUM_CLASSES and is entry v / NUM_CLASSES of
  // that class buffer.
  logic [     ADDR_W-1:0]              read_slot_q;
  logic [NUM_CLASSES-1:0][ENTRY_W-1:0] class_rd_data;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic          [CLASS_VCS-1:0]              class_push;
    logic          [CLASS_VCS-1:0]              class_pop;
    logic          [CLASS_VCS-1:0][COUNT_W-1:0] class_count;
    logic          [CLASS_VCS-1:0]              class_front_valid;
    sw_slot_attr_t [CLASS_VCS-1:0]              class_front_attr;
    logic          [CLASS_VCS-1:0][ ADDR_W-1:0] class_front_slot;
    logic          [CLASS_VCS-1:0]              class_keep_valid;
    sw_slot_attr_t [CLASS_VCS-1:0]              class_keep_attr;
    logic          [CLASS_VCS-1:0]              class_advance_valid;
    sw_slot_attr_t [CLASS_VCS-1:0]              class_advance_attr;

    for (genvar e = 0; e < CLASS_VCS; e++) begin : g_map
      localparam int unsigned V = e * NUM_CLASSES + c;

      assign class_push[e]    = push[V];
      assign class_pop[e]     = pop[V];
      assign buf_count[V]     = class_count[e];
      assign front_valid[V]   = class_front_valid[e];
      assign front_attr[V]    = class_front_attr[e];
      assign front_slot[V]    = class_front_slot[e];
      assign keep_valid[V]    = class_keep_valid[e];
      assign keep_attr[V]     = class_keep_attr[e];
      assign advance_valid[V] = class_advance_valid[e];
      assign advance_attr[V]  = class_advance_attr[e];
    end

    sw_class_buf #(
        .NUM_VCS  (CLASS_VCS),
        .NUM_SLOTS(NUM_SLOTS),
        .ATTR_W   (ATTR_W),
        .DATA_W   (ENTRY_W)
    ) u_class_buf (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (class_push),
        .push_attr_i    (write_attr),
        .push_data_i    (write_entry),
        .pop_i          (class_pop),
        .count_o        (class_count),
        .front_valid_o  (class_front_valid),
        .front_attr_o   (class_front_attr),
        .front_slot_o   (class_front_slot),
        .keep_valid_o   (class_keep_valid),
        .keep_attr_o    (class_keep_attr),
        .advance_valid_o(class_advance_valid),
        .advance_attr_o (class_advance_attr),
        .rd_slot_i      (read_slot_q),
        .rd_data_o      (class_rd_data[c])
    );
  end

  // --------------------------------------------------------------------------
  // Per-VC state
  // --------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic                   owns_d;
    logic                   owns_q;
    sw_port_e               out_port_d;
    sw_port_e               out_port_q;
    logic     [  AGE_W-1:0] age_d;
    logic     [  AGE_W-1:0] age_q;
    logic                   popped_q;

    // Fill of the VC, under the name the bandwidth monitor reads
    logic     [COUNT_W-1:0] count_q;

    assign count_q              = buf_count[v];

    // Selection candidates
    assign cand_keep_valid_o[v] = keep_valid[v] && keep_attr[v].head;
    assign cand_keep_mask_o[v]  = keep_attr[v].route_mask;
    assign cand_pop_valid_o[v]  = advance_valid[v] && advance_attr[v].head;
    assign cand_pop_mask_o[v]   = advance_attr[v].route_mask;

    // Output VC ownership
    always_comb begin
      owns_d     = owns_q;
      out_port_d = out_port_q;
      if (pop[v] && front_attr[v].tail) begin
        owns_d = 1'b0;
      end
      if (va_grant_i[v]) begin
        owns_d     = 1'b1;
        out_port_d = va_port_i[v];
      end
    end

    // Front wait age
    always_comb begin
      age_d = age_q;
      if (pop[v]) begin
        age_d = '0;
      end else if (front_valid[v] && (age_q != AGE_MAX)) begin
        age_d = age_q + AGE_W'(1'b1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owns_q     <= 1'b0;
        out_port_q <= PORT_EAST;
        age_q      <= '0;
        popped_q   <= 1'b0;
      end else begin
        owns_q     <= owns_d;
        out_port_q <= out_port_d;
        age_q      <= age_d;
        popped_q   <= pop[v];
      end
    end

    // Outputs
    assign vc_valid_o[v]    = front_valid[v];
    assign vc_head_o[v]     = front_attr[v].head;
    assign vc_tail_o[v]     = front_attr[v].tail;
    assign vc_owns_o[v]     = owns_q;
    assign vc_out_port_o[v] = out_port_q;
    assign vc_age_o[v]      = age_q;
    assign vc_empty_o[v]    = (count_q == '0);
    assign vc_popped_o[v]   = popped_q;

    // ------------------------------------------------------------------------
    // Per-VC assertions
    // ------------------------------------------------------------------------
    `SW_ASSERT(a_pop_front_valid, pop[v] |-> front_valid[v])
    `SW_ASSERT(a_pop_owned, pop[v] |-> (owns_q || va_grant_i[v]))
    `SW_ASSERT(a_va_grant_free_head,
               va_grant_i[v] |-> front_valid[v] && front_attr[v].head && !owns_q)
    `SW_ASSERT(a_va_grant_apart_from_tail, !(va_grant_i[v] && pop[v] && front_attr[v].tail))
    `SW_ASSERT(a_owns_held_until_tail, owns_q && !(pop[v] && front_attr[v].tail) |=> owns_q)
    `SW_ASSERT(a_owns_released_by_tail, pop[v] && front_attr[v].tail |=> !owns_q)
    `SW_ASSERT(a_age_idle, !front_valid[v] |-> (age_q == '0))

`ifndef SYNTHESIS
    // Packet framing and arrival order of the VC, read back from the buffer
    typedef struct packed {
      logic            head;
      logic            tail;
      logic            msg_class;
      logic            epoch;
      sw_input_entry_t entry;
    } arrival_t;

    logic     in_packet_q;
    arrival_t arrival_q   [$];
    arrival_t leaving_q;
    int       heads_held;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_packet_q <= 1'b0;
        arrival_q.delete();
        leaving_q <= '0;
      end else begin
        if (push[v]) begin
          in_packet_q <= !flit_i.tail;
        end
        if (pop[v] && (arrival_q.size() != 0)) begin
          leaving_q <= arrival_q.pop_front();
        end
        if (push[v]) begin
          arrival_q.push_back('{head: flit_i.head, tail: flit_i.tail,
                              msg_class: flit_i.header.msg_class, epoch: flit_i.header.epoch,
                              entry: write_entry});
        end
      end
    end

    always_comb begin
      heads_held = 0;
      for (int i = 0; i < arrival_q.size(); i++) begin
        heads_held += int'(arrival_q[i].head);
      end
    end

    // The crossbar replaces the route mask of every head, so the read flit
    // carries none.
    `SW_ASSERT(a_read_in_order,
               popped_q |-> {rd_flit_o.head, rd_flit_o.tail, rd_flit_o.header.dst,
                             rd_flit_o.header.src, rd_flit_o.header.mode, rd_flit_o.header.lth,
                             rd_flit_o.data}
                            == {leaving_q.head, leaving_q.tail, leaving_q.entry})
    `SW_ASSERT(a_read_head_class,
               popped_q && rd_flit_o.head |-> rd_flit_o.header.msg_class == leaving_q.msg_class
                                              && rd_flit_o.header.epoch == leaving_q.epoch)
    `SW_ASSERT(a_arrivals_match_count, arrival_q.size() == int'(count_q))
    `SW_ASSERT(a_write_framing,
               push[v] |-> (flit_i.head == !in_packet_q) && !(flit_i.head && flit_i.tail))
    `SW_ASSERT(a_credit_covers_buffer,
               int'(count_q) + int'(credit_o.valid && (credit_o.vc == VC_W'(v))) <= VC_DEPTH)

    `SW_COVER(c_full, int'(count_q) == VC_DEPTH)
    `SW_COVER(c_four_heads, heads_held == 4)
`endif
  end

  // --------------------------------------------------------------------------
  // Stage 2: read slot and credit
  // --------------------------------------------------------------------------
  logic       [     ADDR_W-1:0] read_slot_d;
  logic       [NUM_CLASSES-1:0] read_class_d;
  logic       [NUM_CLASSES-1:0] read_class_q;
  logic                         read_head_d;
  logic                         read_head_q;
  logic                         read_tail_d;
  logic                         read_tail_q;
  sw_credit_t                   credit_q;

  always_comb begin
    read_slot_d  = '0;
    read_class_d = '0;
    read_head_d  = 1'b0;
    read_tail_d  = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      read_slot_d |= front_slot[v] & {ADDR_W{pop[v]}};
      read_class_d[v%NUM_CLASSES] |= pop[v];
      read_head_d |= front_attr[v].head && pop[v];
      read_tail_d |= front_attr[v].tail && pop[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q  <= '0;
      read_class_q <= '0;
      read_head_q  <= 1'b0;
      read_tail_q  <= 1'b0;
      credit_q     <= '0;
    end else begin
      read_slot_q    <= read_slot_d;
      read_class_q   <= read_class_d;
      read_head_q    <= read_head_d;
      read_tail_q    <= read_tail_d;
      credit_q.valid <= sa_grant_i;
      credit_q.vc    <= sa_grant_vc_i;
    end
  end

  assign credit_o = credit_q;

  // --------------------------------------------------------------------------
  // Stage 3: buffer read
  // --------------------------------------------------------------------------
  sw_input_entry_t read_entry;

  always_comb begin
    read_entry = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      read_entry |= class_rd_data[c] & {ENTRY_W{read_class_q[c]}};
    end
  end

  // The credit register doubles as the valid and VC of the read.
  always_comb begin
    rd_flit_o                   = '0;
    rd_flit_o.valid             = credit_q.valid;
    rd_flit_o.vc                = credit_q.vc;
    rd_flit_o.head              = read_head_q;
    rd_flit_o.tail              = read_tail_q;
    rd_flit_o.header.dst        = read_entry.dst;
    rd_flit_o.header.src        = read_entry.src;
    rd_flit_o.header.msg_class  = read_class_q[NUM_CLASSES-1];
    rd_flit_o.header.mode       = read_entry.mode;
    rd_flit_o.header.lth        = read_entry.lth;
    rd_flit_o.header.epoch      = credit_q.vc[VC_W-1];
    rd_flit_o.header.route_mask = '0;
    rd_flit_o.data              = read_entry.data;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_num_vcs_range, (NUM_VCS == MAX_VCS) || (NUM_VCS == NUM_CLASSES))
  `SW_ASSERT(a_flit_vc_range, flit_i.valid |-> (int'(flit_i.vc) < NUM_VCS))
  `SW_ASSERT(a_flit_vc_of_header, flit_i.valid && flit_i.head |-> flit_i.vc == vc_of(
                                  flit_i.header.epoch, flit_i.header.msg_class))
  `SW_ASSERT(a_grant_vc_range, sa_grant_i |-> (int'(sa_grant_vc_i) < NUM_VCS))
  `SW_ASSERT(a_credit_after_grant, sa_grant_i |=> credit_o.valid)
  `SW_ASSERT(a_credit_vc, sa_grant_i |=> (credit_o.vc == $past(sa_grant_vc_i)))
  `SW_ASSERT(a_credit_only_after_grant, !sa_grant_i |=> !credit_o.valid)
  `SW_ASSERT(a_popped_one_hot, $onehot0(vc_popped_o))
  `SW_ASSERT(a_read_class_one_hot, $onehot0(read_class_q))
  `SW_ASSERT(a_read_class_matches, credit_q.valid == (read_class_q != '0))
  `SW_ASSERT_KNOWN(a_flit_valid_known, flit_i.valid)
  `SW_ASSERT_KNOWN(a_grant_known, {sa_grant_i, va_grant_i})
  `SW_ASSERT_KNOWN(a_credit_known, credit_o.valid)
  `SW_ASSERT_KNOWN(a_candidates_known, {cand_keep_valid_o, cand_pop_valid_o})
  `SW_ASSERT_KNOWN(a_front_known, {vc_valid_o, vc_head_o, vc_tail_o, vc_owns_o})

endmodule
