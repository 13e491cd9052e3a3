// ============================================================================
// sw_ni_egress.sv : NI egress buffers and packet arbiter
// ============================================================================

`include "sw_assert.svh"

module sw_ni_egress
  import sw_pkg::*;
#(
    parameter bit THERMAL_EN = THERMAL_EN_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  sw_flit_t                     ej_flit_i,
    output sw_credit_t                   ej_credit_o,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    input  logic       [NUM_CLASSES-1:0] class_ready_i,
    output logic       [FLIT_DATA_W-1:0] m_axis_tdata_o,
    output logic                         m_axis_tlast_o,
    output logic       [    COORD_W-1:0] m_axis_tid_o,
    output logic       [            0:0] m_axis_tuser_o,
    output logic       [ NUM_EPOCHS-1:0] idle_o
);

  localparam int unsigned NUM_VCS = num_vcs(THERMAL_EN);
  localparam int unsigned VC_IDX_W = $clog2(NUM_VCS);
  localparam int unsigned CLASS_VCS = NUM_VCS / NUM_CLASSES;
  localparam int unsigned NUM_SLOTS = class_slots(THERMAL_EN);
  localparam int unsigned ADDR_W = $clog2(NUM_SLOTS);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(sw_egress_entry_t);

  typedef struct packed {
    logic head;
    logic tail;
  } egress_attr_t;

  localparam int unsigned ATTR_W = $bits(egress_attr_t);

  // --------------------------------------------------------------------------
  // Class buffers
  // --------------------------------------------------------------------------
  // VC v belongs to class v % NUM_CLASSES and is entry v / NUM_CLASSES of
  // that class buffer.
  egress_attr_t                                    write_attr;
  sw_egress_entry_t                                write_entry;
  logic             [    NUM_VCS-1:0]              write_vc;
  logic             [    NUM_VCS-1:0]              pop_vc;
  logic             [    NUM_VCS-1:0][COUNT_W-1:0] count;
  logic             [    NUM_VCS-1:0]              front_valid;
  egress_attr_t     [    NUM_VCS-1:0]              front_attr;
  logic             [   VC_IDX_W-1:0]              sel_vc;
  sw_egress_entry_t [NUM_CLASSES-1:0]              class_data;

  assign write_attr  = '{head: ej_flit_i.head, tail: ej_flit_i.tail};
  assign write_entry = '{src: ej_flit_i.header.src, data: ej_flit_i.data};

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      write_vc[v] = ej_flit_i.valid && (ej_flit_i.vc == VC_W'(v));
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic         [CLASS_VCS-1:0]              class_push;
    logic         [CLASS_VCS-1:0]              class_pop;
    logic         [CLASS_VCS-1:0][COUNT_W-1:0] class_count;
    logic         [CLASS_VCS-1:0]              class_front_valid;
    egress_attr_t [CLASS_VCS-1:0]              class_front_attr;
    logic         [CLASS_VCS-1:0][ ADDR_W-1:0] class_front_slot;
    logic         [   ADDR_W-1:0]              read_slot;

    // The front candidates serve the router's selection and have no reader
    // here.
    /* verilator lint_off UNUSEDSIGNAL */
    logic         [CLASS_VCS-1:0]              class_keep_valid;
    egress_attr_t [CLASS_VCS-1:0]              class_keep_attr;
    logic         [CLASS_VCS-1:0]              class_advance_valid;
    egress_attr_t [CLASS_VCS-1:0]              class_advance_attr;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar e = 0; e < CLASS_VCS; e++) begin : g_map
      localparam int unsigned V = e * NUM_CLASSES + c;

      assign class_push[e]  = write_vc[V];
      assign class_pop[e]   = pop_vc[V];
      assign count[V]       = class_count[e];
      assign front_valid[V] = class_front_valid[e];
      assign front_attr[V]  = class_front_attr[e];
    end

    // Read at the front of the VC that the output stage loads from
    if (CLASS_VCS > 1) begin : g_pick_slot
      assign read_slot = class_front_slot[sel_vc[VC_IDX_W-1]];
    end else begin : g_one_slot
      assign read_slot = class_front_slot[0];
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
        .rd_slot_i      (read_slot),
        .rd_data_o      (class_data[c])
    );
  end

  // --------------------------------------------------------------------------
  // Packet arbiter
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0] filled;
  logic [NUM_VCS-1:0] head_ready;

  // A packet of a class starts only while the tile is ready for that class
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      filled[v]     = front_valid[v];
      head_ready[v] = front_valid[v] && front_attr[v].head && class_ready_i[v%NUM_CLASSES];
    end
  end

  // Round robin starting at rr_q. The VC count is two or four, so the index
  // wraps by truncation.
  logic [VC_IDX_W-1:0] rr_q;
  logic [VC_IDX_W-1:0] pick_vc;
  logic                pick_valid;

  always_comb begin
    pick_valid = 1'b0;
    pick_vc    = rr_q;
    for (int offset = NUM_VCS - 1; offset >= 0; offset--) begin
      if (head_ready[rr_q+VC_IDX_W'(offset)]) begin
        pick_valid = 1'b1;
        pick_vc    = rr_q + VC_IDX_W'(offset);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Move into the output stage
  // --------------------------------------------------------------------------
  logic                            out_valid_q;
  logic                            streaming_q;
  logic             [VC_IDX_W-1:0] cur_vc_q;
  logic                            load_ok;
  logic                            sel_valid;
  logic                            sel_class;
  logic                            move;
  egress_attr_t                    moved_attr;
  sw_egress_entry_t                moved;

  // The output stage is refilled in the cycle its flit is taken
  assign load_ok    = !out_valid_q || m_axis_tready_i;
  assign sel_vc     = streaming_q ? cur_vc_q : pick_vc;
  assign sel_valid  = streaming_q ? filled[cur_vc_q] : pick_valid;
  assign move       = load_ok && sel_valid;
  assign sel_class  = sel_vc[0];
  assign moved_attr = front_attr[sel_vc];
  assign moved      = class_data[sel_class];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      pop_vc[v] = move && (sel_vc == VC_IDX_W'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q <= 1'b0;
      cur_vc_q    <= '0;
      rr_q        <= '0;
    end else if (move) begin
      streaming_q <= !moved_attr.tail;
      cur_vc_q    <= sel_vc;
      if (!streaming_q) begin
        rr_q <= sel_vc + VC_IDX_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output stage and credit
  // --------------------------------------------------------------------------
  logic                         out_last_q;
  logic                         out_epoch_q;
  sw_coord_t                    out_tid_q;
  logic                         out_tuser_q;
  logic       [FLIT_DATA_W-1:0] out_data_q;
  logic       [       VC_W-1:0] sel_vc_number;
  sw_credit_t                   credit_q;

  assign sel_vc_number = VC_W'(sel_vc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_epoch_q <= 1'b0;
      out_tid_q   <= '0;
      out_tuser_q <= 1'b0;
      credit_q    <= '0;
    end else begin
      credit_q.valid <= move;
      credit_q.vc    <= sel_vc_number;
      if (move) begin
        out_valid_q <= 1'b1;
        out_last_q  <= moved_attr.tail;
        out_epoch_q <= sel_vc_number[VC_W-1];
        if (moved_attr.head) begin
          out_tid_q   <= moved.src;
          out_tuser_q <= sel_class;
        end
      end else if (m_axis_tready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      out_data_q <= moved.data;
    end
  end

  assign m_axis_tvalid_o   = out_valid_q;
  assign m_axis_tdata_o    = out_data_q;
  assign m_axis_tlast_o    = out_last_q;
  assign m_axis_tid_o      = out_tid_q;
  assign m_axis_tuser_o[0] = out_tuser_q;
  assign ej_credit_o       = credit_q;

  always_comb begin
    for (int s = 0; s < NUM_EPOCHS; s++) begin
      idle_o[s] = !(out_valid_q && (out_epoch_q == 1'(s)));
    end
  end

  logic unused_flit;
  assign unused_flit = ^{
          ej_flit_i.header.dst,
          ej_flit_i.header.mode,
          ej_flit_i.header.lth,
          ej_flit_i.header.epoch,
          ej_flit_i.header.msg_class,
          ej_flit_i.header.route_mask
      };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_master_hold, m_axis_tvalid_o, m_axis_tready_i, {
                       m_axis_tdata_o, m_axis_tlast_o, m_axis_tid_o, m_axis_tuser_o})
  `SW_ASSUME(m_tready_known, !$isunknown(m_axis_tready_i))
  `SW_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o)
  `SW_ASSERT_KNOWN(a_credit_known, ej_credit_o.valid)
  `SW_ASSERT(a_flit_vc_in_range, ej_flit_i.valid |-> int'(ej_flit_i.vc) < NUM_VCS)
  `SW_ASSERT(a_stream_no_head, streaming_q && filled[cur_vc_q] |-> !front_attr[cur_vc_q].head)
  `SW_ASSERT(a_start_when_ready, move && !streaming_q |-> class_ready_i[sel_class])
  `SW_ASSERT(a_class_of_vc,
             ej_flit_i.valid && ej_flit_i.head |-> ej_flit_i.header.msg_class == ej_flit_i.vc[0])
  `SW_ASSERT(a_credit_on_move, ej_credit_o.valid == $past(move))

`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_buffer_check
    `SW_ASSERT(a_no_overflow, write_vc[v] && !pop_vc[v] |-> int'(count[v]) < VC_DEPTH)
    `SW_ASSERT(a_count_range, int'(count[v]) <= VC_DEPTH)
    `SW_ASSERT(a_pop_filled, pop_vc[v] |-> filled[v])
    `SW_COVER(c_class_held,
              !streaming_q && front_valid[v] && front_attr[v].head && !class_ready_i[v%NUM_CLASSES])
  end

  // Packet framing on the router side and on the master port
  logic      [NUM_VCS-1:0] ej_open_q;
  logic                    m_open_q;
  sw_coord_t               m_tid_q;
  logic                    m_tuser_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_open_q <= '0;
      m_open_q  <= 1'b0;
      m_tid_q   <= '0;
      m_tuser_q <= 1'b0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (write_vc[v]) begin
          ej_open_q[v] <= !ej_flit_i.tail;
        end
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        m_open_q <= !m_axis_tlast_o;
        if (!m_open_q) begin
          m_tid_q   <= m_axis_tid_o;
          m_tuser_q <= m_axis_tuser_o[0];
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_framing_check
    `SW_ASSERT(a_head_opens, write_vc[v] && ej_flit_i.head |-> !ej_open_q[v])
    `SW_ASSERT(a_body_in_packet, write_vc[v] && !ej_flit_i.head |-> ej_open_q[v])
  end

  `SW_ASSERT(a_tid_stable, m_axis_tvalid_o && m_open_q |-> m_axis_tid_o == m_tid_q)
  `SW_ASSERT(a_tuser_stable, m_axis_tvalid_o && m_open_q |-> m_axis_tuser_o[0] == m_tuser_q)

  `SW_COVER(c_switch_vc, move && !streaming_q && (sel_vc != cur_vc_q))
  `SW_COVER(c_refill_on_take, move && out_valid_q && m_axis_tready_i)
  `SW_COVER(c_buffer_full, int'(count[0]) == VC_DEPTH)
`endif

endmodule
