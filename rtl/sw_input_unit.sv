// ============================================================================
// sw_input_unit.sv : router input port, VC buffers and state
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
  localparam int unsigned PTR_W = $clog2(VC_DEPTH);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned ENTRY_W = HEADER_W + FLIT_DATA_W;

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(VC_DEPTH - 1);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // --------------------------------------------------------------------------
  // Signals shared across VCs
  // --------------------------------------------------------------------------
  logic       [NUM_VCS-1:0]              push;
  logic       [NUM_VCS-1:0]              pop;
  logic       [NUM_VCS-1:0][  PTR_W-1:0] rd_ptr;
  logic       [NUM_VCS-1:0][ENTRY_W-1:0] ram_rd_data;
  logic       [ENTRY_W-1:0]              write_entry;

  logic       [  PTR_W-1:0]              read_addr_d;
  logic       [  PTR_W-1:0]              read_addr_q;
  logic                                  read_head_d;
  logic                                  read_head_q;
  logic                                  read_tail_d;
  logic                                  read_tail_q;
  logic       [ENTRY_W-1:0]              read_entry;

  sw_credit_t                            credit_q;

  assign write_entry = {flit_i.header, flit_i.data};

  // --------------------------------------------------------------------------
  // Per-VC buffer and state
  // --------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc

    logic          [   PTR_W-1:0] wr_ptr_q;
    logic          [   PTR_W-1:0] wr_next;
    logic          [   PTR_W-1:0] rd_ptr_q;
    logic          [   PTR_W-1:0] rd_next;
    logic          [ COUNT_W-1:0] count_d;
    logic          [ COUNT_W-1:0] count_q;
    logic                         deep;

    // Entry attributes beside the RAM, read for the pop candidate
    logic          [VC_DEPTH-1:0] slot_head_q;
    logic          [VC_DEPTH-1:0] slot_tail_q;
    sw_port_mask_t                slot_mask_q   [VC_DEPTH];

    logic                         keep_valid;
    logic                         keep_head;
    logic                         keep_tail;
    sw_port_mask_t                keep_mask;
    logic                         advance_valid;
    logic                         advance_head;
    logic                         advance_tail;
    sw_port_mask_t                advance_mask;

    logic                         front_valid_d;
    logic                         front_valid_q;
    logic                         front_head_d;
    logic                         front_head_q;
    logic                         front_tail_d;
    logic                         front_tail_q;
    sw_port_mask_t                front_mask_d;
    sw_port_mask_t                front_mask_q;
    logic                         empty_q;

    logic                         owns_d;
    logic                         owns_q;
    sw_port_e                     out_port_d;
    sw_port_e                     out_port_q;
    logic          [   AGE_W-1:0] age_d;
    logic          [   AGE_W-1:0] age_q;
    logic                         popped_q;

    // Buffer events
    assign push[v] = flit_i.valid && (flit_i.vc == VC_W'(v));
    assign pop[v]  = sa_grant_i && (sa_grant_vc_i == VC_W'(v));

    assign wr_next = (wr_ptr_q == LAST_SLOT) ? '0 : wr_ptr_q + PTR_W'(1'b1);
    assign rd_next = (rd_ptr_q == LAST_SLOT) ? '0 : rd_ptr_q + PTR_W'(1'b1);
    assign deep    = (count_q > COUNT_W'(1'b1));

    always_comb begin
      count_d = count_q;
      if (push[v] && !pop[v]) begin
        count_d = count_q + COUNT_W'(1'b1);
      end else if (pop[v] && !push[v]) begin
        count_d = count_q - COUNT_W'(1'b1);
      end
    end

    // Next front if nothing leaves
    assign keep_valid           = front_valid_q || push[v];
    assign keep_head            = front_valid_q ? front_head_q : flit_i.head;
    assign keep_tail            = front_valid_q ? front_tail_q : flit_i.tail;
    assign keep_mask            = front_valid_q ? front_mask_q : flit_i.header.route_mask;

    // Next front if the front leaves
    assign advance_valid        = deep || push[v];
    assign advance_head         = deep ? slot_head_q[rd_next] : flit_i.head;
    assign advance_tail         = deep ? slot_tail_q[rd_next] : flit_i.tail;
    assign advance_mask         = deep ? slot_mask_q[rd_next] : flit_i.header.route_mask;

    // Selection candidates
    assign cand_keep_valid_o[v] = keep_valid && keep_head;
    assign cand_keep_mask_o[v]  = keep_mask;
    assign cand_pop_valid_o[v]  = advance_valid && advance_head;
    assign cand_pop_mask_o[v]   = advance_mask;

    // The grant steers only this last mux and never reaches the candidates.
    assign front_valid_d        = pop[v] ? advance_valid : keep_valid;
    assign front_head_d         = pop[v] ? advance_head : keep_head;
    assign front_tail_d         = pop[v] ? advance_tail : keep_tail;
    assign front_mask_d         = pop[v] ? advance_mask : keep_mask;

    // Output VC ownership
    always_comb begin
      owns_d     = owns_q;
      out_port_d = out_port_q;
      if (pop[v] && front_tail_q) begin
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
      end else if (front_valid_q && (age_q != AGE_MAX)) begin
        age_d = age_q + AGE_W'(1'b1);
      end
    end

    // State registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q      <= '0;
        rd_ptr_q      <= '0;
        count_q       <= '0;
        slot_head_q   <= '0;
        slot_tail_q   <= '0;
        front_valid_q <= 1'b0;
        front_head_q  <= 1'b0;
        front_tail_q  <= 1'b0;
        front_mask_q  <= '0;
        empty_q       <= 1'b1;
        owns_q        <= 1'b0;
        out_port_q    <= PORT_EAST;
        age_q         <= '0;
        popped_q      <= 1'b0;
      end else begin
        if (push[v]) begin
          wr_ptr_q              <= wr_next;
          slot_head_q[wr_ptr_q] <= flit_i.head;
          slot_tail_q[wr_ptr_q] <= flit_i.tail;
        end
        if (pop[v]) begin
          rd_ptr_q <= rd_next;
        end
        count_q       <= count_d;
        front_valid_q <= front_valid_d;
        front_head_q  <= front_head_d;
        front_tail_q  <= front_tail_d;
        front_mask_q  <= front_mask_d;
        empty_q       <= (count_d == '0);
        owns_q        <= owns_d;
        out_port_q    <= out_port_d;
        age_q         <= age_d;
        popped_q      <= pop[v];
      end
    end

    // Masks are not reset, like the RAM. No slot is read before it is written.
    always_ff @(posedge clk_i) begin
      if (push[v]) begin
        slot_mask_q[wr_ptr_q] <= flit_i.header.route_mask;
      end
    end

    // Header and payload storage
    sw_ram_2p #(
        .WIDTH(ENTRY_W),
        .DEPTH(VC_DEPTH)
    ) u_buffer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (push[v]),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(write_entry),
        .rd_addr_i(read_addr_q),
        .rd_data_o(ram_rd_data[v])
    );

    // Outputs
    assign rd_ptr[v]        = rd_ptr_q;
    assign vc_valid_o[v]    = front_valid_q;
    assign vc_head_o[v]     = front_head_q;
    assign vc_tail_o[v]     = front_tail_q;
    assign vc_owns_o[v]     = owns_q;
    assign vc_out_port_o[v] = out_port_q;
    assign vc_age_o[v]      = age_q;
    assign vc_empty_o[v]    = empty_q;
    assign vc_popped_o[v]   = popped_q;

    // ------------------------------------------------------------------------
    // Per-VC assertions
    // ------------------------------------------------------------------------
    `SW_ASSERT(a_push_not_full, push[v] |-> (int'(count_q) < VC_DEPTH))
    `SW_ASSERT(a_count_range, int'(count_q) <= VC_DEPTH)
    `SW_ASSERT(a_front_matches_count, front_valid_q == (count_q != '0))
    `SW_ASSERT(a_empty_matches_count, empty_q == (count_q == '0))
    `SW_ASSERT(a_front_matches_slot,
               front_valid_q |-> (front_head_q == slot_head_q[rd_ptr_q])
                                 && (front_tail_q == slot_tail_q[rd_ptr_q])
                                 && (front_mask_q == slot_mask_q[rd_ptr_q]))
    `SW_ASSERT(a_pop_front_valid, pop[v] |-> front_valid_q)
    `SW_ASSERT(a_pop_owned, pop[v] |-> (owns_q || va_grant_i[v]))
    `SW_ASSERT(a_va_grant_free_head, va_grant_i[v] |-> front_valid_q && front_head_q && !owns_q)
    `SW_ASSERT(a_va_grant_apart_from_tail, !(va_grant_i[v] && pop[v] && front_tail_q))
    `SW_ASSERT(a_owns_held_until_tail, owns_q && !(pop[v] && front_tail_q) |=> owns_q)
    `SW_ASSERT(a_owns_released_by_tail, pop[v] && front_tail_q |=> !owns_q)
    `SW_ASSERT(a_age_idle, !front_valid_q |-> (age_q == '0))

`ifndef SYNTHESIS
    // Shadow slot occupancy and packet framing, for the checks only
    logic [VC_DEPTH-1:0] busy_q;
    logic [VC_DEPTH-1:0] busy_set;
    logic [VC_DEPTH-1:0] busy_clear;
    logic                in_packet_q;

    assign busy_set   = push[v] ? (VC_DEPTH'(1) << wr_ptr_q) : '0;
    assign busy_clear = pop[v] ? (VC_DEPTH'(1) << rd_ptr_q) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q      <= '0;
        in_packet_q <= 1'b0;
      end else begin
        busy_q <= (busy_q & ~busy_clear) | busy_set;
        if (push[v]) begin
          in_packet_q <= !flit_i.tail;
        end
      end
    end

    // Arrival order of the VC, read back against the buffer
    typedef logic [ENTRY_W+1:0] arrival_t;

    arrival_t arrival_q [$];
    arrival_t leaving_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrival_q.delete();
        leaving_q <= '0;
      end else begin
        if (pop[v] && (arrival_q.size() != 0)) begin
          leaving_q <= arrival_q.pop_front();
        end
        if (push[v]) begin
          arrival_q.push_back({flit_i.head, flit_i.tail, write_entry});
        end
      end
    end

    `SW_ASSERT(a_no_overwrite, push[v] |-> !busy_q[wr_ptr_q])
    `SW_ASSERT(a_busy_matches_count, $countones(busy_q) == int'(count_q))
    `SW_ASSERT(a_arrivals_match_count, arrival_q.size() == int'(count_q))
    `SW_ASSERT(a_read_in_order,
               popped_q |-> {rd_flit_o.head, rd_flit_o.tail, rd_flit_o.header, rd_flit_o.data}
                            == leaving_q)
    `SW_ASSERT(a_credit_covers_buffer,
               int'(count_q) + int'(credit_q.valid && (credit_q.vc == VC_W'(v))) <= VC_DEPTH)
    `SW_ASSERT(a_write_framing,
               push[v] |-> (flit_i.head == !in_packet_q) && !(flit_i.head && flit_i.tail))

    `SW_COVER(c_full, int'(count_q) == VC_DEPTH)
    `SW_COVER(c_push_and_pop, push[v] && pop[v])
    `SW_COVER(c_three_heads, $countones(busy_q & slot_head_q) == 3)
`endif

  end

  // --------------------------------------------------------------------------
  // Stage 2: read address and credit
  // --------------------------------------------------------------------------
  always_comb begin
    read_addr_d = '0;
    read_head_d = 1'b0;
    read_tail_d = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      read_addr_d |= rd_ptr[v] & {PTR_W{pop[v]}};
      read_head_d |= vc_head_o[v] && pop[v];
      read_tail_d |= vc_tail_o[v] && pop[v];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      read_head_q <= 1'b0;
      read_tail_q <= 1'b0;
      credit_q    <= '0;
    end else begin
      read_addr_q    <= read_addr_d;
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
  // The popped flags are the one-hot VC select of the read.
  always_comb begin
    read_entry = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      read_entry |= ram_rd_data[v] & {ENTRY_W{vc_popped_o[v]}};
    end
  end

  // The credit register doubles as the valid and VC of the read.
  always_comb begin
    rd_flit_o.valid  = credit_q.valid;
    rd_flit_o.vc     = credit_q.vc;
    rd_flit_o.head   = read_head_q;
    rd_flit_o.tail   = read_tail_q;
    rd_flit_o.header = read_entry[ENTRY_W-1-:HEADER_W];
    rd_flit_o.data   = read_entry[FLIT_DATA_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_num_vcs_range, (NUM_VCS >= 1) && (NUM_VCS <= MAX_VCS))
  `SW_ASSERT(a_flit_vc_range, flit_i.valid |-> (int'(flit_i.vc) < NUM_VCS))
  `SW_ASSERT(a_grant_vc_range, sa_grant_i |-> (int'(sa_grant_vc_i) < NUM_VCS))
  `SW_ASSERT(a_credit_after_grant, sa_grant_i |=> credit_o.valid)
  `SW_ASSERT(a_credit_vc, sa_grant_i |=> (credit_o.vc == $past(sa_grant_vc_i)))
  `SW_ASSERT(a_credit_only_after_grant, !sa_grant_i |=> !credit_o.valid)
  `SW_ASSERT(a_popped_one_hot, $onehot0(vc_popped_o))
  `SW_ASSERT_KNOWN(a_flit_valid_known, flit_i.valid)
  `SW_ASSERT_KNOWN(a_grant_known, {sa_grant_i, va_grant_i})
  `SW_ASSERT_KNOWN(a_credit_known, credit_o.valid)
  `SW_ASSERT_KNOWN(a_candidates_known, {cand_keep_valid_o, cand_pop_valid_o})
  `SW_ASSERT_KNOWN(a_front_known, {vc_valid_o, vc_head_o, vc_tail_o, vc_owns_o})

endmodule
