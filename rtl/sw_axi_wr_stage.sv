// ============================================================================
// sw_axi_wr_stage.sv : W staging buffer and request packets
// ============================================================================

`include "sw_assert.svh"

module sw_axi_wr_stage
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned WR_RECORDS = WR_RECORDS_DEFAULT,
    localparam int unsigned REC_W      = (WR_RECORDS > 1) ? $clog2(WR_RECORDS) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // W
    input  logic                             s_axi_wvalid_i,
    output logic                             s_axi_wready_o,
    input  logic            [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic            [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                             s_axi_wlast_i,
    input  logic                             s_axi_wtrace_i,
    // current part from the cutter
    input  logic                             part_valid_i,
    input  sw_axi_req_hdr_t                  part_hdr_i,
    input  sw_coord_t                        part_node_i,
    input  logic            [     REC_W-1:0] part_record_i,
    input  logic            [ AXI_LEN_W-1:0] part_len_i,
    input  logic                             part_local_i,
    input  logic                             part_after_i,
    input  logic                             part_final_i,
    output logic                             part_done_o,
    // locally answered transaction fully drained
    output logic                             local_done_o,
    output logic            [     REC_W-1:0] local_record_o,
    // tag pool and record state
    input  logic                             tag_avail_i,
    input  logic            [     TAG_W-1:0] tag_index_i,
    input  logic            [WR_RECORDS-1:0] rec_idle_i,
    output logic                             issue_valid_o,
    output logic            [     REC_W-1:0] issue_record_o,
    output logic                             issue_final_o,
    // request packets
    output logic                             req_valid_o,
    input  logic                             req_ready_i,
    output sw_axi_beat_t                     req_beat_o,
    output logic            [ PKT_LEN_W-1:0] req_len_o
);

  // Three slots keep W filling while one part waits for admission and the
  // next is injected; a one-beat tail part would otherwise stall W.
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  // One entry beyond the slots rounds the depth up to a power of two. Every
  // read address then selects a defined entry, which the equivalence check
  // needs.
  localparam int unsigned RAM_DEPTH = 1 << $clog2(NUM_SLOTS * WR_PART_BEATS);
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned W_PAYLOAD_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_SLOTS - 1);

  function automatic logic [RAM_ADDR_W-1:0] ram_addr(logic [SLOT_W-1:0] slot,
                                                     logic [PART_LEN_W-1:0] beat);
    return RAM_ADDR_W'(slot) * RAM_ADDR_W'(WR_PART_BEATS) + RAM_ADDR_W'(beat);
  endfunction

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + SLOT_W'(1);
  endfunction

  // --------------------------------------------------------------------------
  // W skid buffer
  // --------------------------------------------------------------------------
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_trace;

  // The beat at the output is taken on registered state only, so a full
  // buffer can take the next beat in the cycle its output leaves. This keeps
  // WREADY high when W starts in the cycle of its AW.
  sw_axi_wr_skid #(
      .WIDTH       (W_PAYLOAD_W),
      .READY_ON_POP(1'b1)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .hold_i (1'b0),
      .valid_i(s_axi_wvalid_i),
      .ready_o(s_axi_wready_o),
      .data_i ({s_axi_wdata_i, s_axi_wstrb_i, s_axi_wtrace_i}),
      .valid_o(w_valid),
      .ready_i(w_ready),
      .data_o ({w_data, w_strb, w_trace})
  );

  // Beats are counted against AWLEN, so WLAST is not used
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast_i;

  // The tag is added at the head, the strobes come from the beats
  logic unused_part_fields;
  assign unused_part_fields = ^{part_hdr_i.reserved, part_hdr_i.strb, part_hdr_i.wtrace,
                                part_hdr_i.tag};

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  logic            [NUM_SLOTS-1:0]            slot_full_q;
  sw_axi_req_hdr_t [NUM_SLOTS-1:0]            slot_hdr_q;
  sw_coord_t       [NUM_SLOTS-1:0]            slot_node_q;
  logic            [NUM_SLOTS-1:0][REC_W-1:0] slot_record_q;
  logic            [NUM_SLOTS-1:0]            slot_after_q;
  logic            [NUM_SLOTS-1:0]            slot_final_q;

  // Slot reads go through compare-select muxes, so no index can pass the
  // last slot
  logic                                       fill_full;
  logic                                       send_full;
  sw_axi_req_hdr_t                            send_hdr;
  sw_coord_t                                  send_node;
  logic            [    REC_W-1:0]            send_record;
  logic                                       send_after;
  logic                                       send_final;
  logic            [   SLOT_W-1:0]            fill_slot_q;
  logic            [   SLOT_W-1:0]            send_slot_q;

  always_comb begin
    fill_full   = 1'b0;
    send_full   = 1'b0;
    send_hdr    = '0;
    send_node   = '0;
    send_record = '0;
    send_after  = 1'b0;
    send_final  = 1'b0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (fill_slot_q == SLOT_W'(i)) begin
        fill_full = slot_full_q[i];
      end
      if (send_slot_q == SLOT_W'(i)) begin
        send_full   = slot_full_q[i];
        send_hdr    = slot_hdr_q[i];
        send_node   = slot_node_q[i];
        send_record = slot_record_q[i];
        send_after  = slot_after_q[i];
        send_final  = slot_final_q[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------
  logic [AXI_LEN_W-1:0] fill_beat_q;
  logic                 fill_take;
  logic                 fill_last;
  logic                 fill_store;

  // Dropped beats of a locally answered transaction need no slot
  assign w_ready        = part_valid_i && (part_local_i || !fill_full);
  assign fill_take      = w_valid && w_ready;
  assign fill_last      = (fill_beat_q == part_len_i);
  assign fill_store     = fill_take && !part_local_i;
  assign part_done_o    = fill_take && fill_last;

  assign local_done_o   = fill_take && fill_last && part_local_i;
  assign local_record_o = part_record_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_slot_q <= '0;
      fill_beat_q <= '0;
    end else if (fill_take) begin
      if (fill_last) begin
        fill_beat_q <= '0;
        if (!part_local_i) begin
          fill_slot_q <= next_slot(fill_slot_q);
        end
      end else begin
        fill_beat_q <= fill_beat_q + AXI_LEN_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Send
  // --------------------------------------------------------------------------
  logic                          send_active_q;
  logic         [PART_LEN_W-1:0] send_beat_q;
  logic                          out_valid_q;
  sw_axi_beat_t                  out_beat_q;
  logic         [ PKT_LEN_W-1:0] out_len_q;
  logic                          out_load;
  logic                          head_go;
  logic                          data_go;
  logic                          data_last;

  assign out_load = !out_valid_q || req_ready_i;
  assign data_last = (send_beat_q == send_hdr.len);
  assign data_go = out_load && send_active_q;

  // A later part of a FIXED write waits for the previous part's response
  assign head_go   = out_load && !send_active_q && send_full && tag_avail_i &&
      (!send_after || rec_idle_i[send_record]);

  assign issue_valid_o = head_go;
  assign issue_record_o = send_record;
  assign issue_final_o = send_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_slot_q   <= '0;
      send_active_q <= 1'b0;
      send_beat_q   <= '0;
    end else begin
      if (head_go || (data_go && data_last)) begin
        send_active_q <= head_go;
      end
      if (head_go || (data_go && !data_last)) begin
        send_beat_q <= head_go ? '0 : send_beat_q + PART_LEN_W'(1);
      end
      if (data_go && data_last) begin
        send_slot_q <= next_slot(send_slot_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_full_q   <= '0;
      slot_hdr_q    <= '0;
      slot_node_q   <= '0;
      slot_record_q <= '0;
      slot_after_q  <= '0;
      slot_final_q  <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (fill_store && fill_slot_q == SLOT_W'(i)) begin
          if (fill_beat_q == '0) begin
            slot_hdr_q[i].strb   <= '0;
            slot_hdr_q[i].wtrace <= '0;
          end
          slot_hdr_q[i].strb[fill_beat_q[PART_LEN_W-1:0]]   <= w_strb;
          slot_hdr_q[i].wtrace[fill_beat_q[PART_LEN_W-1:0]] <= w_trace;

          if (fill_last) begin
            slot_full_q[i]       <= 1'b1;
            slot_hdr_q[i].kind   <= part_hdr_i.kind;
            slot_hdr_q[i].addr   <= part_hdr_i.addr;
            slot_hdr_q[i].len    <= part_hdr_i.len;
            slot_hdr_q[i].size   <= part_hdr_i.size;
            slot_hdr_q[i].burst  <= part_hdr_i.burst;
            slot_hdr_q[i].cache  <= part_hdr_i.cache;
            slot_hdr_q[i].prot   <= part_hdr_i.prot;
            slot_hdr_q[i].qos    <= part_hdr_i.qos;
            slot_hdr_q[i].region <= part_hdr_i.region;
            slot_hdr_q[i].trace  <= part_hdr_i.trace;
            slot_node_q[i]       <= part_node_i;
            slot_record_q[i]     <= part_record_i;
            slot_after_q[i]      <= part_after_i;
            slot_final_q[i]      <= part_final_i;
          end
        end

        if (data_go && data_last && send_slot_q == SLOT_W'(i)) begin
          slot_full_q[i] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Beat storage
  // --------------------------------------------------------------------------
  logic [AXI_DATA_W-1:0] ram_rd_data;

  sw_ram_2p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (fill_store),
      .wr_addr_i(ram_addr(fill_slot_q, fill_beat_q[PART_LEN_W-1:0])),
      .wr_data_i(w_data),
      .rd_addr_i(ram_addr(send_slot_q, send_beat_q)),
      .rd_data_o(ram_rd_data)
  );

  // --------------------------------------------------------------------------
  // Packet output register
  // --------------------------------------------------------------------------
  sw_axi_req_hdr_t head_hdr;

  always_comb begin
    head_hdr     = send_hdr;
    head_hdr.tag = tag_index_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_beat_q  <= '0;
      out_len_q   <= '0;
    end else if (out_load) begin
      out_valid_q <= head_go || data_go;
      if (head_go || data_go) begin
        out_beat_q.data <= head_go ? AXI_DATA_W'(head_hdr) : ram_rd_data;
        out_beat_q.last <= !head_go && data_last;
      end
      if (head_go) begin
        out_beat_q.node      <= send_node;
        out_beat_q.msg_class <= CLASS_REQ;
        out_len_q            <= PKT_LEN_W'(send_hdr.len) + PKT_LEN_W'(2);
      end
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_beat_o  = out_beat_q;
  assign req_len_o   = out_len_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (req_valid_o && req_ready_i) begin
      in_packet_q <= !req_beat_o.last;
    end
  end

  `SW_ASSERT_HANDSHAKE(a_req_hold, req_valid_o, req_ready_i, {req_beat_o, req_len_o})
  `SW_ASSERT(a_req_no_bubble, in_packet_q |-> req_valid_o)
  `SW_ASSERT(
      a_req_len,
      req_valid_o |-> (req_len_o >= PKT_LEN_W'(2)) && (req_len_o <= PKT_LEN_W'(WR_PART_BEATS + 1)))
  `SW_ASSERT(a_fill_free_slot, fill_store |-> !fill_full)
  `SW_ASSERT(a_fill_part_beats, fill_store |-> fill_beat_q < AXI_LEN_W'(WR_PART_BEATS))
  `SW_ASSERT(a_head_full_slot, head_go |-> send_full)
  `SW_ASSERT(a_send_full_slot, send_active_q |-> send_full)
  `SW_ASSERT(a_slot_range, (fill_slot_q <= LAST_SLOT) && (send_slot_q <= LAST_SLOT))

endmodule
