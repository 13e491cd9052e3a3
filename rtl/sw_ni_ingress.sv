// ============================================================================
// sw_ni_ingress.sv : NI ingress, packetizing and stamping
// ============================================================================

`include "sw_assert.svh"

module sw_ni_ingress
  import sw_pkg::*;
#(
    parameter int unsigned MX            = MAX_MX,
    parameter int unsigned MY            = MAX_MY,
    parameter int unsigned MZ            = MAX_MZ,
    parameter bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  sw_coord_t                                     node_coord_i,
    input  logic                                          s_axis_tvalid_i,
    output logic                                          s_axis_tready_o,
    input  logic           [FLIT_DATA_W-1:0]              s_axis_tdata_i,
    input  logic                                          s_axis_tlast_i,
    input  logic           [    COORD_W-1:0]              s_axis_tdest_i,
    input  logic           [            0:0]              s_axis_tuser_i,
    output sw_flit_t                                      inj_flit_o,
    input  sw_credit_t                                    inj_credit_i,
    input  sw_state_word_t                                state_i,
    input  logic                                          start_ok_i,
    output logic                                          charge_o,
    output logic           [ NUM_EPOCHS-1:0]              idle_o,
    output logic           [NUM_CLASSES-1:0][SPACE_W-1:0] space_o,
    output logic                                          epoch_o,
    output logic                                          err_runt_o,
    output logic                                          err_long_o,
    output logic                                          err_dest_o
);

  localparam int unsigned NUM_VCS = num_vcs(THERMAL_EN);
  localparam int unsigned VC_IDX_W = $clog2(NUM_VCS);
  localparam int unsigned BEAT_COUNT_W = $clog2(PKT_MAX_FLITS);
  localparam logic [BEAT_COUNT_W-1:0] LAST_BEFORE_CUT = BEAT_COUNT_W'(PKT_MAX_FLITS - 1);
  localparam sw_state_word_t RESET_WORD = reset_state_word(MZ);


  // --------------------------------------------------------------------------
  // Adopted state word
  // --------------------------------------------------------------------------
  sw_ingress_state_e             state_q;
  logic                          at_boundary;
  sw_mode_e                      adopt_mode;
  logic              [LTH_W-1:0] adopt_lth;
  logic                          adopt_epoch;

  // Dropping the rest of a cut or misaddressed packet counts as a boundary
  assign at_boundary = (state_q != INGRESS_SEND);

  if (THERMAL_EN) begin : g_adopt
    sw_mode_e             adopt_mode_q;
    logic     [LTH_W-1:0] adopt_lth_q;
    logic                 adopt_epoch_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        adopt_mode_q  <= RESET_WORD.mode;
        adopt_lth_q   <= RESET_WORD.lth;
        adopt_epoch_q <= RESET_WORD.epoch;
      end else if (at_boundary) begin
        adopt_mode_q  <= state_i.mode;
        adopt_lth_q   <= state_i.lth;
        adopt_epoch_q <= state_i.epoch;
      end
    end

    assign adopt_mode  = adopt_mode_q;
    assign adopt_lth   = adopt_lth_q;
    assign adopt_epoch = adopt_epoch_q;

    logic unused_state;
    assign unused_state = ^{state_i.drained, state_i.throttle, state_i.t_l, state_i.floor};
  end else begin : g_fixed
    assign adopt_mode  = MODE_TRB;
    assign adopt_lth   = LTH_W'(MZ);
    assign adopt_epoch = 1'b0;

    logic unused_state;
    assign unused_state = ^{state_i, at_boundary};
  end

  // --------------------------------------------------------------------------
  // Beat classification
  // --------------------------------------------------------------------------
  sw_coord_t dest;
  logic      dest_bad;

  assign dest     = sw_coord_t'(s_axis_tdest_i);
  assign dest_bad = (32'(dest.x) >= MX) || (32'(dest.y) >= MY) || (32'(dest.z) >= MZ);

  logic                                 accept;
  logic                                 keep;
  logic                                 keep_head;
  logic                                 keep_tail;
  logic                                 runt;
  logic                                 cut;
  logic                                 misrouted;
  sw_ingress_state_e                    state_d;
  logic              [BEAT_COUNT_W-1:0] beat_count_d;
  logic              [BEAT_COUNT_W-1:0] beat_count_q;

  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  always_comb begin
    state_d      = state_q;
    beat_count_d = beat_count_q;
    keep         = 1'b0;
    keep_head    = 1'b0;
    keep_tail    = 1'b0;
    runt         = 1'b0;
    cut          = 1'b0;
    misrouted    = 1'b0;

    if (accept) begin
      unique case (state_q)
        INGRESS_IDLE: begin
          if (s_axis_tlast_i) begin
            runt = 1'b1;
          end else if (dest_bad) begin
            misrouted = 1'b1;
            state_d   = INGRESS_DROP;
          end else begin
            keep         = 1'b1;
            keep_head    = 1'b1;
            beat_count_d = BEAT_COUNT_W'(1);
            state_d      = INGRESS_SEND;
          end
        end

        INGRESS_SEND: begin
          keep         = 1'b1;
          beat_count_d = beat_count_q + BEAT_COUNT_W'(1);
          if (s_axis_tlast_i) begin
            keep_tail = 1'b1;
            state_d   = INGRESS_IDLE;
          end else if (beat_count_q == LAST_BEFORE_CUT) begin
            keep_tail = 1'b1;
            cut       = 1'b1;
            state_d   = INGRESS_DROP;
          end
        end

        INGRESS_DROP: begin
          if (s_axis_tlast_i) begin
            state_d = INGRESS_IDLE;
          end
        end

        default: begin
          state_d = INGRESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= INGRESS_IDLE;
      beat_count_q <= '0;
    end else begin
      state_q      <= state_d;
      beat_count_q <= beat_count_d;
    end
  end

  // --------------------------------------------------------------------------
  // Packet header
  // --------------------------------------------------------------------------
  // Loaded with the first beat. The previous packet's tail may leave the beat
  // register in the same cycle, and it still reads the old header then.
  sw_header_t hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else if (keep_head) begin
      hdr_q.dst        <= dest;
      hdr_q.src        <= node_coord_i;
      hdr_q.msg_class  <= s_axis_tuser_i[0];
      hdr_q.mode       <= adopt_mode;
      hdr_q.lth        <= adopt_lth;
      hdr_q.epoch      <= adopt_epoch;
      hdr_q.route_mask <= '0;
    end
  end

  logic [    VC_W-1:0] pkt_vc;
  logic [VC_IDX_W-1:0] pkt_vc_index;

  assign pkt_vc       = vc_of(hdr_q.epoch, hdr_q.msg_class);
  assign pkt_vc_index = VC_IDX_W'(pkt_vc);

  // --------------------------------------------------------------------------
  // Accepted beat
  // --------------------------------------------------------------------------
  logic                   beat_valid_q;
  logic                   beat_head_q;
  logic                   beat_tail_q;
  logic [FLIT_DATA_W-1:0] beat_data_q;
  logic                   credit_ok;
  logic                   beat_send;
  logic                   slot_free;
  logic [    NUM_VCS-1:0] send_ok;

  assign credit_ok = send_ok[pkt_vc_index];
  assign beat_send = beat_valid_q && credit_ok;
  assign slot_free = !beat_valid_q || credit_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_head_q  <= 1'b0;
      beat_tail_q  <= 1'b0;
    end else if (keep) begin
      beat_valid_q <= 1'b1;
      beat_head_q  <= keep_head;
      beat_tail_q  <= keep_tail;
    end else if (beat_send) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep) begin
      beat_data_q <= s_axis_tdata_i;
    end
  end

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  logic ready;

  always_comb begin
    unique case (state_q)
      INGRESS_IDLE: ready = slot_free && start_ok_i;
      INGRESS_SEND: ready = slot_free;
      default:      ready = 1'b1;
    endcase
  end

  // TREADY waits for a flag set at the first edge out of reset. The reset net
  // feeds only the asynchronous reset of flops, never logic.
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign s_axis_tready_o = awake_q && ready;

  // Throttle charge
  assign charge_o        = keep;

  // --------------------------------------------------------------------------
  // Route mask and flit register
  // --------------------------------------------------------------------------
  sw_port_mask_t route_mask;

  sw_route_fn #(
      .NONMINIMAL_EN(NONMINIMAL_EN)
  ) u_route_fn (
      .cur_i   (node_coord_i),
      .header_i(hdr_q),
      .mask_o  (route_mask)
  );

  sw_header_t stamped;

  always_comb begin
    stamped            = hdr_q;
    stamped.route_mask = route_mask;
  end

  logic                         inj_valid_q;
  logic       [       VC_W-1:0] inj_vc_q;
  logic                         inj_head_q;
  logic                         inj_tail_q;
  sw_header_t                   inj_header_q;
  logic       [FLIT_DATA_W-1:0] inj_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q  <= 1'b0;
      inj_vc_q     <= '0;
      inj_head_q   <= 1'b0;
      inj_tail_q   <= 1'b0;
      inj_header_q <= '0;
    end else begin
      inj_valid_q <= beat_send;
      if (beat_send) begin
        inj_vc_q     <= pkt_vc;
        inj_head_q   <= beat_head_q;
        inj_tail_q   <= beat_tail_q;
        inj_header_q <= stamped;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_send) begin
      inj_data_q <= beat_data_q;
    end
  end

  always_comb begin
    inj_flit_o        = '0;
    inj_flit_o.valid  = inj_valid_q;
    inj_flit_o.vc     = inj_vc_q;
    inj_flit_o.head   = inj_head_q;
    inj_flit_o.tail   = inj_tail_q;
    inj_flit_o.header = inj_header_q;
    inj_flit_o.data   = inj_data_q;
  end

  // --------------------------------------------------------------------------
  // Outstanding flits and the sending rule
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0][CREDIT_W-1:0] outstanding_q;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] free_now;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] free_after;
  logic [NUM_VCS-1:0]               spend;
  logic [NUM_VCS-1:0]               refund;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      spend[v]  = beat_send && (pkt_vc_index == VC_IDX_W'(v));
      refund[v] = inj_credit_i.valid && (inj_credit_i.vc == VC_W'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        outstanding_q[v] <= outstanding_q[v] + CREDIT_W'(spend[v]) - CREDIT_W'(refund[v]);
      end
    end
  end

  sw_send_rule #(
      .NUM_VCS(NUM_VCS)
  ) u_send_rule (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .outstanding_i(outstanding_q),
      .spend_i      ('0),
      .free_o       (free_now),
      .ok_o         (send_ok)
  );

  // --------------------------------------------------------------------------
  // Ingress space per class
  // --------------------------------------------------------------------------
  // The held beat leaves in this cycle whenever the port is ready, so it is
  // counted as sent. A credit arriving now shows from the next cycle.
  logic [NUM_VCS-1:0] after_ok;
  logic               space_open;

  sw_send_rule #(
      .NUM_VCS(NUM_VCS)
  ) u_space_rule (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .outstanding_i(outstanding_q),
      .spend_i      (spend),
      .free_o       (free_after),
      .ok_o         (after_ok)
  );

  assign space_open = (state_q == INGRESS_IDLE) && s_axis_tready_o;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      space_o[c] = '0;
      if (space_open) begin
        space_o[c] = SPACE_W'(free_after[VC_IDX_W'(vc_of(adopt_epoch, 1'(c)))]);
      end
    end
  end

  logic unused_after_ok;
  assign unused_after_ok = ^{after_ok, free_now};

  // --------------------------------------------------------------------------
  // Idle flags
  // --------------------------------------------------------------------------
  logic pkt_open;

  assign pkt_open = (state_q == INGRESS_SEND) || beat_valid_q;

  always_comb begin
    for (int s = 0; s < NUM_EPOCHS; s++) begin
      idle_o[s] = (adopt_epoch != 1'(s)) && !(pkt_open && (hdr_q.epoch == 1'(s)));
      for (int v = 0; v < NUM_VCS; v++) begin
        if ((v >> 1) == s && outstanding_q[v] != '0) begin
          idle_o[s] = 1'b0;
        end
      end
    end
  end

  assign epoch_o = adopt_epoch;

  // --------------------------------------------------------------------------
  // Error pulses
  // --------------------------------------------------------------------------
  logic err_runt_q;
  logic err_long_q;
  logic err_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_runt_q <= 1'b0;
      err_long_q <= 1'b0;
      err_dest_q <= 1'b0;
    end else begin
      err_runt_q <= runt;
      err_long_q <= cut;
      err_dest_q <= misrouted;
    end
  end

  assign err_runt_o = err_runt_q;
  assign err_long_o = err_long_q;
  assign err_dest_o = err_dest_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [FLIT_DATA_W+COORD_W+1:0] s_payload;

  assign s_payload = {s_axis_tdata_i, s_axis_tlast_i, s_axis_tdest_i, s_axis_tuser_i};

  `SW_ASSUME(m_tvalid_known, !$isunknown(s_axis_tvalid_i))
  `SW_ASSUME(m_tvalid_held, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i)
  `SW_ASSUME(m_tpayload_stable, s_axis_tvalid_i && !s_axis_tready_o |=> $stable(s_payload))
`endif

  `SW_ASSERT(a_keep_has_slot, keep |-> slot_free)
  `SW_ASSERT(a_start_when_allowed, keep_head |-> start_ok_i)
  `SW_ASSERT(a_credit_vc_in_range, inj_credit_i.valid |-> int'(inj_credit_i.vc) < NUM_VCS)
  `SW_ASSERT(a_flit_vc_in_range, inj_flit_o.valid |-> int'(inj_flit_o.vc) < NUM_VCS)
  `SW_ASSERT_KNOWN(a_flit_valid_known, inj_flit_o.valid)
  `SW_ASSERT_KNOWN(a_tready_known, s_axis_tready_o)
  `SW_ASSERT(a_tready_in_reset, !rst_ni |=> !s_axis_tready_o, clk_i, 1'b1)
  `SW_ASSERT(a_tready_first_cycle, rst_ni && !$past(rst_ni) |-> !s_axis_tready_o, clk_i, 1'b1)

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit_check
    `SW_ASSERT(a_outstanding_range, int'(outstanding_q[v]) <= VC_DEPTH)
    `SW_ASSERT(a_refund_outstanding, refund[v] |-> outstanding_q[v] != '0)
    `SW_ASSERT(a_spend_allowed, spend[v] |-> send_ok[v])
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_space_check
    `SW_ASSERT(a_space_range, int'(space_o[c]) <= VC_DEPTH)
    `SW_ASSERT(a_space_closed, !space_open |-> space_o[c] == '0)
    `SW_ASSERT(a_space_in_reset, !rst_ni |=> space_o[c] == '0, clk_i, 1'b1)
    `SW_ASSERT(a_space_first_cycle, rst_ni && !$past(rst_ni) |-> space_o[c] == '0, clk_i, 1'b1)
  end

`ifndef SYNTHESIS
  // A packet that starts within its space never sees TREADY low
  logic [SPACE_W-1:0] promised_q;
  logic [SPACE_W-1:0] head_space;

  assign head_space = space_o[s_axis_tuser_i[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_q <= '0;
    end else if (keep_head) begin
      promised_q <= (head_space == '0) ? '0 : head_space - SPACE_W'(1);
    end else if (accept && (promised_q != '0)) begin
      promised_q <= promised_q - SPACE_W'(1);
    end
  end

  `SW_ASSERT(a_space_kept,
             (state_q == INGRESS_SEND) && (promised_q != '0) && s_axis_tvalid_i |-> s_axis_tready_o)
`endif

`ifndef SYNTHESIS
  // Flits sent and credits returned, seen only at the ports
  logic [NUM_VCS-1:0][CREDIT_W:0] in_flight_q;
  logic [NUM_VCS-1:0]             open_q;
  logic [NUM_VCS-1:0][       3:0] length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      open_q      <= '0;
      length_q    <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (inj_flit_o.valid && inj_flit_o.vc == VC_W'(v)) begin
          open_q[v]   <= !inj_flit_o.tail;
          length_q[v] <= inj_flit_o.head ? 4'd1 : length_q[v] + 4'd1;
        end
        in_flight_q[v] <= in_flight_q[v]
                        + (CREDIT_W + 1)'(inj_flit_o.valid && inj_flit_o.vc == VC_W'(v))
                        - (CREDIT_W + 1)'(inj_credit_i.valid && inj_credit_i.vc == VC_W'(v));
      end
    end
  end

  // Stamp of the packet open on each VC
  sw_header_t [NUM_VCS-1:0] open_header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_header_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (inj_flit_o.valid && inj_flit_o.head && inj_flit_o.vc == VC_W'(v)) begin
          open_header_q[v] <= inj_flit_o.header;
        end
      end
    end
  end

  // Mode, L_th and epoch as adopted, as loaded and as sent
  logic [LTH_W+1:0] adopted;
  logic [LTH_W+1:0] stamp_held;
  logic [LTH_W+1:0] stamp_sent;

  assign adopted    = {adopt_mode, adopt_lth, adopt_epoch};
  assign stamp_held = {hdr_q.mode, hdr_q.lth, hdr_q.epoch};
  assign stamp_sent = {inj_header_q.mode, inj_header_q.lth, inj_header_q.epoch};

  `SW_ASSERT(a_adopt_held_in_packet, !at_boundary |=> $stable(adopted))
  `SW_ASSERT(a_head_stamped_adopted, keep_head |=> stamp_held == $past(adopted))
  `SW_ASSERT(a_vc_of_stamp, inj_valid_q |-> inj_vc_q == vc_of(inj_header_q.epoch,
                                                              inj_header_q.msg_class))

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_packet_check
    logic flit_here;
    assign flit_here = inj_flit_o.valid && (inj_flit_o.vc == VC_W'(v));

    `SW_ASSERT(a_stamp_fixed_in_packet,
               flit_here && !inj_flit_o.head |-> stamp_sent
                   == {open_header_q[v].mode, open_header_q[v].lth, open_header_q[v].epoch})

    `SW_ASSERT(a_in_flight_max, in_flight_q[v] <= (CREDIT_W + 1)'(VC_DEPTH))
    `SW_ASSERT(a_head_opens, flit_here && inj_flit_o.head |-> !open_q[v])
    `SW_ASSERT(a_body_in_packet, flit_here && !inj_flit_o.head |-> open_q[v])
    `SW_ASSERT(a_head_not_tail, flit_here && inj_flit_o.head |-> !inj_flit_o.tail)
    `SW_ASSERT(a_length_max, flit_here && !inj_flit_o.head |-> length_q[v] < 4'(PKT_MAX_FLITS))
  end
`endif

  `SW_COVER(c_runt, runt)
  `SW_COVER(c_cut, cut)
  `SW_COVER(c_misrouted, misrouted)
  `SW_COVER(c_back_to_back, keep_head && beat_send && beat_tail_q)
  `SW_COVER(c_credit_stall, beat_valid_q && !credit_ok)

endmodule
