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
    output logic       [FLIT_DATA_W-1:0] m_axis_tdata_o,
    output logic                         m_axis_tlast_o,
    output logic       [    COORD_W-1:0] m_axis_tid_o,
    output logic       [            0:0] m_axis_tuser_o,
    output logic       [ NUM_EPOCHS-1:0] idle_o
);

  localparam int unsigned NUM_VCS = num_vcs(THERMAL_EN);
  localparam int unsigned VC_IDX_W = $clog2(NUM_VCS);
  localparam int unsigned PTR_W = $clog2(VC_DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(VC_DEPTH - 1);


  localparam int unsigned ENTRY_W = $bits(sw_egress_entry_t);

  // --------------------------------------------------------------------------
  // VC buffers
  // --------------------------------------------------------------------------
  sw_egress_entry_t                write_entry;
  logic             [VC_IDX_W-1:0] write_index;
  logic             [ NUM_VCS-1:0] write_vc;
  logic             [ NUM_VCS-1:0] pop_vc;
  logic             [   PTR_W-1:0] wr_ptr_q    [NUM_VCS];
  logic             [   PTR_W-1:0] rd_ptr_q    [NUM_VCS];
  logic             [CREDIT_W-1:0] count_q     [NUM_VCS];
  sw_egress_entry_t                front       [NUM_VCS];

  assign write_entry = '{
          head: ej_flit_i.head,
          tail: ej_flit_i.tail,
          src: ej_flit_i.header.src,
          msg_class: ej_flit_i.header.msg_class,
          data: ej_flit_i.data
      };
  assign write_index = VC_IDX_W'(ej_flit_i.vc);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic [ENTRY_W-1:0] read_data;

    assign write_vc[v] = ej_flit_i.valid && (write_index == VC_IDX_W'(v));

    sw_ram_2p #(
        .WIDTH(ENTRY_W),
        .DEPTH(VC_DEPTH)
    ) u_buffer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (write_vc[v]),
        .wr_addr_i(wr_ptr_q[v]),
        .wr_data_i(write_entry),
        .rd_addr_i(rd_ptr_q[v]),
        .rd_data_o(read_data)
    );

    assign front[v] = sw_egress_entry_t'(read_data);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[v] <= '0;
        rd_ptr_q[v] <= '0;
        count_q[v]  <= '0;
      end else begin
        if (write_vc[v]) begin
          wr_ptr_q[v] <= (wr_ptr_q[v] == PTR_LAST) ? '0 : wr_ptr_q[v] + PTR_W'(1);
        end
        if (pop_vc[v]) begin
          rd_ptr_q[v] <= (rd_ptr_q[v] == PTR_LAST) ? '0 : rd_ptr_q[v] + PTR_W'(1);
        end
        if (write_vc[v] && !pop_vc[v]) begin
          count_q[v] <= count_q[v] + CREDIT_W'(1);
        end else if (pop_vc[v] && !write_vc[v]) begin
          count_q[v] <= count_q[v] - CREDIT_W'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packet arbiter
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0] filled;
  logic [NUM_VCS-1:0] head_ready;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      filled[v]     = (count_q[v] != '0);
      head_ready[v] = filled[v] && front[v].head;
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
  logic             [VC_IDX_W-1:0] sel_vc;
  logic                            sel_valid;
  logic                            move;
  sw_egress_entry_t                moved;

  // The output stage is refilled in the cycle its flit is taken
  assign load_ok   = !out_valid_q || m_axis_tready_i;
  assign sel_vc    = streaming_q ? cur_vc_q : pick_vc;
  assign sel_valid = streaming_q ? filled[cur_vc_q] : pick_valid;
  assign move      = load_ok && sel_valid;
  assign moved     = front[sel_vc];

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
      streaming_q <= !moved.tail;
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
        out_last_q  <= moved.tail;
        out_epoch_q <= sel_vc_number[VC_W-1];
        if (moved.head) begin
          out_tid_q   <= moved.src;
          out_tuser_q <= moved.msg_class;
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
  `SW_ASSERT(a_stream_no_head, streaming_q && filled[cur_vc_q] |-> !front[cur_vc_q].head)
  `SW_ASSERT(a_credit_on_move, ej_credit_o.valid == $past(move))

`ifndef SYNTHESIS
  localparam logic [CREDIT_W-1:0] COUNT_MAX = CREDIT_W'(VC_DEPTH);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_buffer_check
    `SW_ASSERT(a_no_overflow, write_vc[v] |-> count_q[v] != COUNT_MAX)
    `SW_ASSERT(a_count_range, count_q[v] <= COUNT_MAX)
    `SW_ASSERT(a_pop_filled, pop_vc[v] |-> filled[v])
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
  `SW_COVER(c_buffer_full, count_q[0] == COUNT_MAX)
`endif

endmodule
