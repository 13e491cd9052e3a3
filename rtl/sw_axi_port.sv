// ============================================================================
// sw_axi_port.sv : packet injection and ejection at the node port
// ============================================================================

`include "sw_assert.svh"

module sw_axi_port
  import sw_pkg::*;
  import sw_axi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Node ingress
    output logic                                node_tx_tvalid_o,
    input  logic                                node_tx_tready_i,
    output logic [ AXI_DATA_W-1:0]              node_tx_tdata_o,
    output logic                                node_tx_tlast_o,
    output logic [    COORD_W-1:0]              node_tx_tdest_o,
    output logic                                node_tx_tuser_o,
    input  logic [NUM_CLASSES-1:0][SPACE_W-1:0] node_tx_space_i,

    // Node egress
    input  logic                   node_rx_tvalid_i,
    output logic                   node_rx_tready_o,
    input  logic [ AXI_DATA_W-1:0] node_rx_tdata_i,
    input  logic                   node_rx_tlast_i,
    input  logic [    COORD_W-1:0] node_rx_tid_i,
    input  logic                   node_rx_tuser_i,
    output logic [NUM_CLASSES-1:0] node_rx_class_ready_o,

    // Request packets of the read and write paths
    input  logic                         rd_req_valid_i,
    output logic                         rd_req_ready_o,
    input  sw_axi_beat_t                 rd_req_beat_i,
    input  logic         [PKT_LEN_W-1:0] rd_req_len_i,
    input  logic                         wr_req_valid_i,
    output logic                         wr_req_ready_o,
    input  sw_axi_beat_t                 wr_req_beat_i,
    input  logic         [PKT_LEN_W-1:0] wr_req_len_i,

    // Response packets of the completer
    input  logic                         cpl_rsp_valid_i,
    output logic                         cpl_rsp_ready_o,
    input  sw_axi_beat_t                 cpl_rsp_beat_i,
    input  logic         [PKT_LEN_W-1:0] cpl_rsp_len_i,

    // Ejected beats
    output logic         rd_rsp_valid_o,
    output sw_axi_beat_t rd_rsp_beat_o,
    output logic         wr_rsp_valid_o,
    output sw_axi_beat_t wr_rsp_beat_o,
    output logic         cpl_req_valid_o,
    output sw_axi_beat_t cpl_req_beat_o,
    input  logic         cpl_class0_ready_i
);

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned SOURCE_SLOTS = 2 ** SOURCE_W;

  typedef enum logic [SOURCE_W-1:0] {
    SRC_RD  = 2'd0,
    SRC_WR  = 2'd1,
    SRC_CPL = 2'd2
  } sw_axi_source_e;

  // The arrays span every value of a source index, and the slot that names
  // no source is tied off.
  logic         [SOURCE_SLOTS-1:0]                valid;
  sw_axi_beat_t [SOURCE_SLOTS-1:0]                beat;
  logic         [SOURCE_SLOTS-1:0][PKT_LEN_W-1:0] len;

  assign valid[SOURCE_SLOTS-1] = 1'b0;
  assign beat[SOURCE_SLOTS-1]  = '0;
  assign len[SOURCE_SLOTS-1]   = '0;

  assign valid[SRC_RD]         = rd_req_valid_i;
  assign valid[SRC_WR]         = wr_req_valid_i;
  assign valid[SRC_CPL]        = cpl_rsp_valid_i;
  assign beat[SRC_RD]          = rd_req_beat_i;
  assign beat[SRC_WR]          = wr_req_beat_i;
  assign beat[SRC_CPL]         = cpl_rsp_beat_i;
  assign len[SRC_RD]           = rd_req_len_i;
  assign len[SRC_WR]           = wr_req_len_i;
  assign len[SRC_CPL]          = cpl_rsp_len_i;

  // --------------------------------------------------------------------------
  // Out of reset
  // --------------------------------------------------------------------------
  // Every ready and the offer toward the node wait for this flag, so none is
  // high before the second cycle out of reset. The reset net stays out of the
  // logic, where it was the worst path of the layout.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Finalists
  // --------------------------------------------------------------------------
  // Each class has one finalist chosen from registers and the sources' own
  // outputs. The node's space never reaches these signals, so the beat
  // multiplexer behind them settles before the space arrives.
  function automatic sw_axi_source_e next_source(sw_axi_source_e source);
    return (source == SRC_CPL) ? SRC_RD : sw_axi_source_e'(source + 2'd1);
  endfunction

  sw_axi_source_e                 first_q;
  sw_axi_source_e                 first_d;
  logic                           wr_turn_q;
  logic                           wr_turn_d;
  logic                           locked_q;
  logic                           locked_d;
  sw_axi_source_e                 owner_q;
  sw_axi_source_e                 owner_d;

  logic                           wr_turn;
  sw_axi_source_e                 request_source;
  logic                           request_valid;
  logic           [PKT_LEN_W-1:0] request_len;
  sw_axi_beat_t                   request_beat;
  logic                           cpl_first;

  // Class 0 turn
  assign wr_turn       = wr_req_valid_i && (!rd_req_valid_i || wr_turn_q);
  assign request_valid = rd_req_valid_i || wr_req_valid_i;

  always_comb begin
    if (locked_q) begin
      request_source = (owner_q == SRC_WR) ? SRC_WR : SRC_RD;
    end else begin
      request_source = wr_turn ? SRC_WR : SRC_RD;
    end
  end

  assign request_len  = len[request_source];
  assign request_beat = beat[request_source];

  // Completer ahead of the class 0 finalist in the round-robin order
  assign cpl_first    = (first_q == SRC_CPL) || (first_q == SRC_WR && request_source == SRC_RD);

  // --------------------------------------------------------------------------
  // Start rules on the space of the cycle
  // --------------------------------------------------------------------------
  // Only these compares and the class choice below follow the space. When the
  // completer comes first the choice looks at class 1 space alone, and
  // otherwise at the class 0 compare alone, so the select of the beat
  // multiplexer waits for one compare and one 2:1 gate.
  logic           request_fits;
  logic           response_fits;
  logic           pick_cpl;
  logic           pick_valid;
  logic           use_cpl;
  sw_axi_source_e owner;
  logic           tx_valid;
  logic           tx_fire;
  logic           tx_done;

  assign request_fits  = request_valid && (node_tx_space_i[CLASS_REQ] >= request_len);
  assign response_fits = cpl_rsp_valid_i && (node_tx_space_i[CLASS_RSP] != '0);
  assign pick_cpl      = cpl_first ? response_fits : !request_fits;
  assign pick_valid    = request_fits || response_fits;

  assign use_cpl       = locked_q ? (owner_q == SRC_CPL) : pick_cpl;
  assign owner         = use_cpl ? SRC_CPL : request_source;
  assign tx_valid      = out_of_reset_q && (locked_q ? valid[owner_q] : pick_valid);
  assign tx_fire       = tx_valid && node_tx_tready_i;

  // The last flag is taken from the two finalists, because an index by the
  // owner leaves an unknown out-of-range value in the equivalence reference.
  assign tx_done       = tx_fire && (use_cpl ? beat[SRC_CPL].last : request_beat.last);

  // --------------------------------------------------------------------------
  // Packet lock, turn and round-robin pointer
  // --------------------------------------------------------------------------
  // The owner is locked from the first cycle its head is offered, so a head
  // that waited for TREADY would stay valid and stable as AXI4-Stream
  // requires, although the node never gives space without TREADY.
  always_comb begin
    locked_d  = locked_q;
    owner_d   = owner_q;
    first_d   = first_q;
    wr_turn_d = wr_turn_q;
    if (tx_done) begin
      locked_d = 1'b0;
      first_d  = next_source(owner);
      if (owner == SRC_RD) begin
        wr_turn_d = 1'b1;
      end else if (owner == SRC_WR) begin
        wr_turn_d = 1'b0;
      end
    end else if (tx_valid) begin
      locked_d = 1'b1;
      owner_d  = owner;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q  <= 1'b0;
      owner_q   <= SRC_RD;
      first_q   <= SRC_RD;
      wr_turn_q <= 1'b0;
    end else begin
      locked_q  <= locked_d;
      owner_q   <= owner_d;
      first_q   <= first_d;
      wr_turn_q <= wr_turn_d;
    end
  end

  // --------------------------------------------------------------------------
  // Node ingress
  // --------------------------------------------------------------------------
  // Outside an offer the beat is not valid and its value is free.
  assign node_tx_tvalid_o = tx_valid;

  // Beat select
  // The space arrives late and the beat is wide, so the start compares and
  // the class choice are repeated in every slice of the beat, each in a kept
  // module that drives its own slice alone. Merged into one select, the
  // choice needed a buffer tree behind the compare, and the slack of the
  // injection outputs moved by tens of picoseconds between equal codings.
  localparam int unsigned SLICE_W = 32;
  localparam int unsigned SLICES = AXI_DATA_W / SLICE_W;
  localparam int unsigned TAIL_W = 1 + COORD_W + 1;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    sw_axi_port_select #(
        .WIDTH(SLICE_W)
    ) u_select (
        .request_space_i (node_tx_space_i[CLASS_REQ]),
        .response_space_i(node_tx_space_i[CLASS_RSP]),
        .request_valid_i (request_valid),
        .request_len_i   (request_len),
        .response_valid_i(cpl_rsp_valid_i),
        .cpl_first_i     (cpl_first),
        .locked_i        (locked_q),
        .owner_cpl_i     (owner_q == SRC_CPL),
        .request_i       (request_beat.data[s*SLICE_W+:SLICE_W]),
        .response_i      (beat[SRC_CPL].data[s*SLICE_W+:SLICE_W]),
        .select_o        (node_tx_tdata_o[s*SLICE_W+:SLICE_W])
    );
  end

  sw_axi_port_select #(
      .WIDTH(TAIL_W)
  ) u_tail_select (
      .request_space_i (node_tx_space_i[CLASS_REQ]),
      .response_space_i(node_tx_space_i[CLASS_RSP]),
      .request_valid_i (request_valid),
      .request_len_i   (request_len),
      .response_valid_i(cpl_rsp_valid_i),
      .cpl_first_i     (cpl_first),
      .locked_i        (locked_q),
      .owner_cpl_i     (owner_q == SRC_CPL),
      .request_i       ({request_beat.last, request_beat.node, request_beat.msg_class}),
      .response_i      ({beat[SRC_CPL].last, beat[SRC_CPL].node, beat[SRC_CPL].msg_class}),
      .select_o        ({node_tx_tlast_o, node_tx_tdest_o, node_tx_tuser_o})
  );

  assign rd_req_ready_o                   = node_tx_tready_i && tx_valid && (owner == SRC_RD);
  assign wr_req_ready_o                   = node_tx_tready_i && tx_valid && (owner == SRC_WR);
  assign cpl_rsp_ready_o                  = node_tx_tready_i && tx_valid && (owner == SRC_CPL);

  // --------------------------------------------------------------------------
  // Egress readiness
  // --------------------------------------------------------------------------
  assign node_rx_tready_o                 = out_of_reset_q;
  assign node_rx_class_ready_o[CLASS_REQ] = out_of_reset_q && cpl_class0_ready_i;
  assign node_rx_class_ready_o[CLASS_RSP] = out_of_reset_q;

  // --------------------------------------------------------------------------
  // Ejection steering
  // --------------------------------------------------------------------------
  // The sink is chosen on the header beat from the class and the kind, and
  // held until the last beat.
  typedef enum logic [1:0] {
    SINK_RD  = 2'd0,
    SINK_WR  = 2'd1,
    SINK_CPL = 2'd2
  } sw_axi_sink_e;

  logic         rx_fire;
  logic         in_packet_q;
  sw_axi_sink_e sink_q;
  sw_axi_sink_e head_sink;
  sw_axi_sink_e sink;
  sw_axi_kind_e head_kind;
  sw_axi_beat_t rx_beat;

  assign rx_fire   = node_rx_tvalid_i && node_rx_tready_o;
  assign head_kind = sw_axi_kind_e'(node_rx_tdata_i[1:0]);

  always_comb begin
    if (node_rx_tuser_i == CLASS_REQ) begin
      head_sink = SINK_CPL;
    end else if (head_kind == KIND_WR_RSP) begin
      head_sink = SINK_WR;
    end else begin
      head_sink = SINK_RD;
    end
  end

  assign sink = in_packet_q ? sink_q : head_sink;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      sink_q      <= SINK_RD;
    end else if (rx_fire) begin
      in_packet_q <= !node_rx_tlast_i;
      sink_q      <= sink;
    end
  end

  always_comb begin
    rx_beat           = '0;
    rx_beat.data      = node_rx_tdata_i;
    rx_beat.last      = node_rx_tlast_i;
    rx_beat.node      = sw_coord_t'(node_rx_tid_i);
    rx_beat.msg_class = node_rx_tuser_i;
  end

  assign rd_rsp_valid_o  = rx_fire && (sink == SINK_RD);
  assign wr_rsp_valid_o  = rx_fire && (sink == SINK_WR);
  assign cpl_req_valid_o = rx_fire && (sink == SINK_CPL);
  assign rd_rsp_beat_o   = rx_beat;
  assign wr_rsp_beat_o   = rx_beat;
  assign cpl_req_beat_o  = rx_beat;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Source classes and packet lengths
  `SW_ASSERT(a_rd_req_class, rd_req_valid_i |-> rd_req_beat_i.msg_class == CLASS_REQ)
  `SW_ASSERT(a_wr_req_class, wr_req_valid_i |-> wr_req_beat_i.msg_class == CLASS_REQ)
  `SW_ASSERT(a_cpl_rsp_class, cpl_rsp_valid_i |-> cpl_rsp_beat_i.msg_class == CLASS_RSP)
  `SW_ASSERT(
      a_len_range,
      tx_valid |-> len[owner] >= PKT_LEN_W'(PKT_MIN_FLITS) && len[owner] <= PKT_LEN_W'(PKT_MAX_FLITS))

  // Node ingress handshake and no bubble inside a packet
  `SW_ASSERT_HANDSHAKE(a_tx_handshake, node_tx_tvalid_o, node_tx_tready_i, {
                       node_tx_tdata_o, node_tx_tlast_o, node_tx_tdest_o, node_tx_tuser_o})
  `SW_ASSERT(a_tx_no_bubble, locked_q |-> node_tx_tvalid_o)
  `SW_ASSERT(a_tx_owner_stable, locked_q |-> owner == owner_q)
  // A request head is offered only into room for its whole packet
  `SW_ASSERT(
      a_tx_req_head_fits,
      !locked_q && node_tx_tvalid_o && node_tx_tuser_o == CLASS_REQ |-> node_tx_space_i[CLASS_REQ] >= len[owner])
  `SW_ASSERT(
      a_tx_rsp_head_room,
      !locked_q && node_tx_tvalid_o && node_tx_tuser_o == CLASS_RSP |-> node_tx_space_i[CLASS_RSP] != '0)

  // Egress: beats steered to exactly one sink, classes held over a packet
  `SW_ASSERT(a_rx_one_sink, $onehot0({rd_rsp_valid_o, wr_rsp_valid_o, cpl_req_valid_o}))
  `SW_ASSERT(
      a_rx_class_held,
      rx_fire && in_packet_q |-> node_rx_tuser_i == (sink_q == SINK_CPL ? CLASS_REQ : CLASS_RSP))
  `SW_ASSERT_KNOWN(a_tx_known, {node_tx_tvalid_o, node_rx_tready_o, node_rx_class_ready_o})

  // Readies and the offer low in reset and in the first cycle out of it
  `SW_ASSERT(a_rx_ready_after_reset, !rst_ni |=> !node_rx_tready_o && node_rx_class_ready_o == '0,
             clk_i, 1'b1)
  `SW_ASSERT(
      a_tx_ready_after_reset,
      !rst_ni |=> !node_tx_tvalid_o && {rd_req_ready_o, wr_req_ready_o, cpl_rsp_ready_o} == '0,
      clk_i, 1'b1)

  // The node drives non-zero space only while its TREADY is high, so every
  // head is taken in the cycle of its offer.
  `SW_ASSERT(a_tx_head_taken, !locked_q && node_tx_tvalid_o |-> node_tx_tready_i)

  // Never idle while a source may start under the rules of its class
`ifndef SYNTHESIS
  logic rd_may_start;
  logic wr_may_start;
  logic cpl_may_start;

  assign rd_may_start = rd_req_valid_i && (!wr_req_valid_i || !wr_turn_q)
      && node_tx_space_i[CLASS_REQ] >= rd_req_len_i;
  assign wr_may_start = wr_req_valid_i && (!rd_req_valid_i || wr_turn_q)
      && node_tx_space_i[CLASS_REQ] >= wr_req_len_i;
  assign cpl_may_start = cpl_rsp_valid_i && node_tx_space_i[CLASS_RSP] != '0;
`endif

  `SW_ASSERT(
      a_tx_no_idle,
      out_of_reset_q && !locked_q && (rd_may_start || wr_may_start || cpl_may_start) |-> node_tx_tvalid_o)

  // Class 0 turn and finalists
  `SW_ASSERT(
      a_tx_turn,
      !locked_q && tx_valid && rd_req_valid_i && wr_req_valid_i && owner != SRC_CPL |-> owner == (wr_turn_q ? SRC_WR : SRC_RD))
  `SW_ASSERT(
      a_tx_finalist_held,
      !locked_q && !tx_valid && rd_req_valid_i && wr_req_valid_i |=> !(rd_req_valid_i && wr_req_valid_i) || request_source == $past
      (request_source))
  `SW_ASSERT(
      a_tx_class_choice,
      !locked_q && tx_valid |-> (use_cpl ? response_fits && (cpl_first || !request_fits) : request_fits && (!cpl_first || !response_fits)))

  // The slices repeat the class choice, so the offered beat must be the owner's
  `SW_ASSERT(
      a_tx_beat_of_owner,
      tx_valid |-> {node_tx_tdata_o, node_tx_tlast_o, node_tx_tdest_o, node_tx_tuser_o} == {beat[owner].data, beat[owner].last, beat[owner].node, beat[owner].msg_class})

  `SW_COVER(c_tx_head_waits, !locked_q && node_tx_tvalid_o && !node_tx_tready_i)
  `SW_COVER(
      c_rsp_passes_blocked_req,
      request_valid && !request_fits && tx_fire && owner == SRC_CPL && !locked_q && !cpl_first)
  `SW_COVER(c_all_sources_wait, &valid[NUM_SOURCES-1:0] && !locked_q)
  `SW_COVER(
      c_request_holds_turn,
      wr_turn && rd_req_valid_i && !request_fits && node_tx_space_i[CLASS_REQ] >= rd_req_len_i)

endmodule

