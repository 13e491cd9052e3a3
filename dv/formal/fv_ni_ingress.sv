// ============================================================================
// fv_ni_ingress.sv : NI ingress stamping and epoch proof harness
// ============================================================================

module fv_ni_ingress
  import sw_pkg::*;
#(
    parameter int unsigned MX = 2,
    parameter int unsigned MY = 2,
    parameter int unsigned MZ = 2
) (
    input logic                             clk_i,
    input sw_coord_t                        node_coord_i,
    input logic                             s_axis_tvalid_i,
    input logic           [FLIT_DATA_W-1:0] s_axis_tdata_i,
    input logic                             s_axis_tlast_i,
    input logic           [    COORD_W-1:0] s_axis_tdest_i,
    input logic           [            0:0] s_axis_tuser_i,
    input sw_credit_t                       inj_credit_i,
    input sw_state_word_t                   state_i,
    input logic                             start_ok_i
);

  localparam int unsigned NUM_VCS = MAX_VCS;
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);
  localparam sw_state_word_t RESET_WORD = reset_state_word(MZ);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------
  logic                  tready;
  sw_flit_t              inj_flit;
  logic                  charge;
  logic [NUM_EPOCHS-1:0] idle;
  logic                  epoch;
  logic                  err_runt;
  logic                  err_long;
  logic                  err_dest;

  sw_ni_ingress #(
      .MX           (MX),
      .MY           (MY),
      .MZ           (MZ),
      .THERMAL_EN   (1'b1),
      .NONMINIMAL_EN(1'b1)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_coord_i   (node_coord_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .inj_flit_o     (inj_flit),
      .inj_credit_i   (inj_credit_i),
      .state_i        (state_i),
      .start_ok_i     (start_ok_i),
      .charge_o       (charge),
      .idle_o         (idle),
      .epoch_o        (epoch),
      .err_runt_o     (err_runt),
      .err_long_o     (err_long),
      .err_dest_o     (err_dest)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The tile holds a beat until it is accepted, the straps are fixed, and the
  // router returns a credit only for a flit it has received.
  logic [NUM_VCS-1:0][COUNT_W-1:0] in_flight_q;
  logic                            held_q;
  logic [FLIT_DATA_W+COORD_W+1:0]  payload;
  logic [FLIT_DATA_W+COORD_W+1:0]  payload_q;
  sw_coord_t                       coord_q;

  assign payload = {s_axis_tdata_i, s_axis_tlast_i, s_axis_tdest_i, s_axis_tuser_i};

  always_ff @(posedge clk_i) begin
    held_q    <= rst_ni && s_axis_tvalid_i && !tready;
    payload_q <= payload;
    coord_q   <= node_coord_i;
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        in_flight_q[v] <= in_flight_q[v]
                        + COUNT_W'(inj_flit.valid && (inj_flit.vc == VC_W'(v)))
                        - COUNT_W'(inj_credit_i.valid && (inj_credit_i.vc == VC_W'(v)));
      end
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!inj_credit_i.valid);
    end else begin
      assume (node_coord_i == coord_q);
      if (held_q) begin
        assume (s_axis_tvalid_i && (payload == payload_q));
      end
      if (inj_credit_i.valid) begin
        assume (in_flight_q[inj_credit_i.vc] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packet boundary and adopted word, from the beats seen at the port
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OUTSIDE,
    INSIDE,
    DROPPING
  } framing_e;

  typedef struct packed {
    sw_mode_e         mode;
    logic [LTH_W-1:0] lth;
    logic             epoch;
    logic             msg_class;
    sw_coord_t        dst;
  } stamp_t;

  framing_e         framing_q;
  logic     [3:0]   beats_q;
  logic             accept;
  logic             dest_bad;
  logic             starts;
  sw_mode_e         adopted_mode_q;
  logic [LTH_W-1:0] adopted_lth_q;
  logic             adopted_epoch_q;
  stamp_t           next_stamp_q;
  stamp_t           sent_stamp_q;
  logic             started_q;
  logic             sending_q;

  assign accept   = s_axis_tvalid_i && tready;
  assign dest_bad = (32'(s_axis_tdest_i[X_W-1:0]) >= MX)
                 || (32'(s_axis_tdest_i[X_W+:Y_W]) >= MY)
                 || (32'(s_axis_tdest_i[X_W+Y_W+:Z_W]) >= MZ);
  assign starts   = accept && (framing_q == OUTSIDE) && !s_axis_tlast_i && !dest_bad;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      framing_q       <= OUTSIDE;
      beats_q         <= '0;
      adopted_mode_q  <= RESET_WORD.mode;
      adopted_lth_q   <= RESET_WORD.lth;
      adopted_epoch_q <= RESET_WORD.epoch;
      next_stamp_q    <= '0;
      sent_stamp_q    <= '0;
      started_q       <= 1'b0;
      sending_q       <= 1'b0;
    end else begin
      if (inj_flit.valid) begin
        sending_q <= !inj_flit.tail;
      end
      started_q <= started_q || starts;
      if (framing_q != INSIDE) begin
        adopted_mode_q  <= state_i.mode;
        adopted_lth_q   <= state_i.lth;
        adopted_epoch_q <= state_i.epoch;
      end
      if (accept) begin
        unique case (framing_q)
          OUTSIDE: begin
            if (!s_axis_tlast_i) begin
              framing_q <= dest_bad ? DROPPING : INSIDE;
            end
            beats_q <= 4'd1;
          end
          INSIDE: begin
            beats_q <= beats_q + 4'd1;
            if (s_axis_tlast_i) begin
              framing_q <= OUTSIDE;
            end else if (beats_q == 4'(PKT_MAX_FLITS - 1)) begin
              framing_q <= DROPPING;
            end
          end
          default: begin
            if (s_axis_tlast_i) begin
              framing_q <= OUTSIDE;
            end
          end
        endcase
      end
      if (starts) begin
        next_stamp_q <= '{
            mode: adopted_mode_q,
            lth: adopted_lth_q,
            epoch: adopted_epoch_q,
            msg_class: s_axis_tuser_i[0],
            dst: sw_coord_t'(s_axis_tdest_i)
        };
      end
      if (inj_flit.valid && inj_flit.head) begin
        sent_stamp_q <= next_stamp_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // A head carries the word adopted before its first beat, and every flit of
  // the packet stays on the VC of that word's epoch.
  always_comb begin
    if (rst_ni) begin
      if (inj_flit.valid && inj_flit.head) begin
        assert (inj_flit.header.mode == next_stamp_q.mode);
        assert (inj_flit.header.lth == next_stamp_q.lth);
        assert (inj_flit.header.epoch == next_stamp_q.epoch);
        assert (inj_flit.header.msg_class == next_stamp_q.msg_class);
        assert (inj_flit.header.dst == next_stamp_q.dst);
        assert (inj_flit.header.src == node_coord_i);
        assert (inj_flit.vc == vc_of(next_stamp_q.epoch, next_stamp_q.msg_class));
      end
      if (inj_flit.valid && !inj_flit.head) begin
        assert (inj_flit.header.epoch == sent_stamp_q.epoch);
        assert (inj_flit.header.mode == sent_stamp_q.mode);
        assert (inj_flit.header.lth == sent_stamp_q.lth);
        assert (inj_flit.vc == vc_of(sent_stamp_q.epoch, sent_stamp_q.msg_class));
      end
      assert (epoch == adopted_epoch_q);
      assert (int'(in_flight_q[0]) <= VC_DEPTH);
    end
  end

  // Internal state agrees with the port-side model, for the induction only
  always_comb begin
    if (rst_ni) begin
      assert ((dut.state_q == INGRESS_SEND) == (framing_q == INSIDE));
      assert ((dut.state_q == INGRESS_DROP) == (framing_q == DROPPING));
      assert (dut.state_q != 2'd3);
      assert (dut.g_adopt.adopt_mode_q == adopted_mode_q);
      assert (dut.g_adopt.adopt_lth_q == adopted_lth_q);
      assert (dut.g_adopt.adopt_epoch_q == adopted_epoch_q);
      if (framing_q == INSIDE) begin
        assert (dut.beat_count_q == beats_q[2:0]);
        assert (beats_q != '0 && int'(beats_q) < PKT_MAX_FLITS);
      end
      assert (dut.hdr_q.epoch == next_stamp_q.epoch);
      assert (dut.hdr_q.mode == next_stamp_q.mode);
      assert (dut.hdr_q.lth == next_stamp_q.lth);
      assert (dut.hdr_q.msg_class == next_stamp_q.msg_class);
      assert (dut.hdr_q.dst == next_stamp_q.dst);
      assert (!started_q || (dut.hdr_q.src == node_coord_i));
      assert (!(dut.beat_valid_q && dut.beat_head_q) || (framing_q == INSIDE));
      assert (!inj_flit.valid || (inj_flit.head != sending_q));
      assert (!(inj_flit.valid && inj_flit.head && inj_flit.tail));
      assert (!(dut.beat_valid_q && dut.beat_head_q && dut.beat_tail_q));
      if (dut.beat_valid_q && !dut.beat_head_q) begin
        assert (sending_q || (inj_flit.valid && inj_flit.head));
        assert (!(inj_flit.valid && inj_flit.tail));
      end
      if (sending_q && !(inj_flit.valid && inj_flit.tail)) begin
        assert (sent_stamp_q == next_stamp_q);
      end
      assert (started_q || !(dut.beat_valid_q || inj_flit.valid || framing_q == INSIDE));
    end
  end

endmodule
