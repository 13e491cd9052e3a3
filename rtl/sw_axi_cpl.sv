// ============================================================================
// sw_axi_cpl.sv : AXI5 network interface completer
// ============================================================================

`include "sw_assert.svh"

module sw_axi_cpl
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AW
    output logic                          m_axi_awvalid_o,
    input  logic                          m_axi_awready_i,
    output logic         [  CPL_ID_W-1:0] m_axi_awid_o,
    output logic         [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic         [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic         [AXI_SIZE_W-1:0] m_axi_awsize_o,
    output logic         [           1:0] m_axi_awburst_o,
    output logic                          m_axi_awlock_o,
    output logic         [           3:0] m_axi_awcache_o,
    output logic         [           2:0] m_axi_awprot_o,
    output logic         [           3:0] m_axi_awqos_o,
    output logic         [           3:0] m_axi_awregion_o,
    output logic                          m_axi_awtrace_o,
    output logic                          m_axi_awidunq_o,
    output logic                          m_axi_awakeup_o,
    // W
    output logic                          m_axi_wvalid_o,
    input  logic                          m_axi_wready_i,
    output logic         [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic         [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                          m_axi_wlast_o,
    output logic                          m_axi_wtrace_o,
    // B
    input  logic                          m_axi_bvalid_i,
    output logic                          m_axi_bready_o,
    input  logic         [  CPL_ID_W-1:0] m_axi_bid_i,
    input  logic         [           1:0] m_axi_bresp_i,
    input  logic                          m_axi_btrace_i,
    input  logic                          m_axi_bidunq_i,
    // AR
    output logic                          m_axi_arvalid_o,
    input  logic                          m_axi_arready_i,
    output logic         [  CPL_ID_W-1:0] m_axi_arid_o,
    output logic         [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic         [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic         [AXI_SIZE_W-1:0] m_axi_arsize_o,
    output logic         [           1:0] m_axi_arburst_o,
    output logic                          m_axi_arlock_o,
    output logic         [           3:0] m_axi_arcache_o,
    output logic         [           2:0] m_axi_arprot_o,
    output logic         [           3:0] m_axi_arqos_o,
    output logic         [           3:0] m_axi_arregion_o,
    output logic                          m_axi_artrace_o,
    output logic                          m_axi_aridunq_o,
    // R
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o,
    input  logic         [  CPL_ID_W-1:0] m_axi_rid_i,
    input  logic         [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic         [           1:0] m_axi_rresp_i,
    input  logic                          m_axi_rlast_i,
    input  logic                          m_axi_rtrace_i,
    input  logic                          m_axi_ridunq_i,
    // Request packets from ejection
    input  logic                          req_valid_i,
    input  sw_axi_beat_t                  req_beat_i,
    output logic                          class0_ready_o,
    // Response packets to injection
    output logic                          rsp_valid_o,
    input  logic                          rsp_ready_i,
    output sw_axi_beat_t                  rsp_beat_o,
    output logic         [ PKT_LEN_W-1:0] rsp_len_o,
    output logic         [           4:0] entries_used_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Write data staging: one flop array of the largest allowed size
  localparam int unsigned STAGE_BEATS = 16;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_BEATS + 1);
  localparam int unsigned USED_W = $clog2(MAX_ENTRIES + 1);
  localparam int unsigned ENTRY_W = $clog2(CPL_ENTRIES);

  // Packets that the node egress may deliver after class 0 ready is seen
  // high: one picked earlier whose head is still to come, and one picked in
  // the cycle of the sample.
  localparam int unsigned READY_PACKETS = 2;

  // --------------------------------------------------------------------------
  // Port state
  // --------------------------------------------------------------------------
  // R and B are taken from the second cycle out of reset, never during it
  logic port_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  assign m_axi_rready_o  = port_open_q;
  assign m_axi_bready_o  = port_open_q;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_awidunq_o = 1'b1;
  assign m_axi_aridunq_o = 1'b1;

  // --------------------------------------------------------------------------
  // Tracker
  // --------------------------------------------------------------------------
  logic      [CPL_ENTRIES-1:0]                 used_q;
  logic      [CPL_ENTRIES-1:0]                 entry_write_q;
  logic      [CPL_ENTRIES-1:0][PART_LEN_W-1:0] entry_len_q;
  logic      [CPL_ENTRIES-1:0][     TAG_W-1:0] entry_tag_q;
  sw_coord_t [CPL_ENTRIES-1:0]                 entry_node_q;
  logic      [     USED_W-1:0]                 used_count_q;
  logic                                        alloc_ok;
  logic      [   CPL_ID_W-1:0]                 alloc_entry;
  logic                                        free_valid;
  logic      [   CPL_ID_W-1:0]                 free_entry;

  // Lowest free entry
  always_comb begin
    alloc_ok    = 1'b0;
    alloc_entry = '0;
    for (int e = CPL_ENTRIES - 1; e >= 0; e--) begin
      if (!used_q[e]) begin
        alloc_ok    = 1'b1;
        alloc_entry = CPL_ID_W'(e);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request intake
  // --------------------------------------------------------------------------
  sw_axi_req_hdr_t                     head_hdr;
  logic                                head;
  logic                                head_write;
  logic                                head_take;
  logic                                in_packet_q;
  logic                                drop_q;
  logic                                cur_write_q;
  logic            [   PART_LEN_W-1:0] cur_len_q;
  logic            [    PKT_LEN_W-1:0] data_beat_q;
  logic                                body;
  logic                                data_valid;
  logic                                tail;
  logic            [STAGE_COUNT_W-1:0] stage_free_q;
  logic            [STAGE_COUNT_W-1:0] stage_taken_q;
  logic            [STAGE_COUNT_W-1:0] stage_room_left;

  // Staging room for each header length
  // The staging beats of a write head leave the free count one cycle late,
  // in stage_taken_q, to keep the late head off the count's adder. Every
  // use of the count subtracts that pending amount.
  localparam int unsigned LEN_VALUES = 2 ** PART_LEN_W;

  logic [LEN_VALUES-1:0] stage_room;

  assign stage_room_left = stage_free_q - stage_taken_q;

  always_comb begin
    for (int l = 0; l < LEN_VALUES; l++) begin
      stage_room[l] = (stage_room_left >= STAGE_COUNT_W'(l + 1));
    end
  end

  // The header comes late from the node, so its length only selects among
  // compares made on registers.
  assign head_hdr   = sw_axi_req_hdr_t'(req_beat_i.data);
  assign head       = req_valid_i && !in_packet_q;
  assign head_write = (head_hdr.kind == KIND_WR_REQ);
  assign head_take  = head && alloc_ok && (!head_write || stage_room[head_hdr.len]);
  assign body       = req_valid_i && in_packet_q && !drop_q;
  assign data_valid = body && cur_write_q && (data_beat_q <= PKT_LEN_W'(cur_len_q));
  assign tail       = body && req_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      drop_q      <= 1'b0;
      cur_write_q <= 1'b0;
      cur_len_q   <= '0;
      data_beat_q <= '0;
    end else if (head) begin
      in_packet_q <= !req_beat_i.last;
      drop_q      <= !head_take;
      cur_write_q <= head_write;
      cur_len_q   <= head_hdr.len;
      data_beat_q <= '0;
    end else if (req_valid_i) begin
      in_packet_q <= !req_beat_i.last;
      data_beat_q <= data_beat_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Entry allocation and release
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      used_count_q <= '0;
    end else begin
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        if (head_take && (alloc_entry == CPL_ID_W'(e))) begin
          used_q[e] <= 1'b1;
        end else if (free_valid && (free_entry == CPL_ID_W'(e))) begin
          used_q[e] <= 1'b0;
        end
      end
      used_count_q <= used_count_q + USED_W'(head_take) - USED_W'(free_valid);
    end
  end

  // Entry fields
  // The fields are written in the cycle after the head from a registered
  // copy, to keep the late head beat off the enables of every entry. The
  // queue slots of the same request are written in that cycle too, and
  // nothing reads an entry before its request has left a queue.
  logic                       fill_valid_q;
  logic      [  CPL_ID_W-1:0] fill_entry_q;
  logic                       fill_write_q;
  logic      [PART_LEN_W-1:0] fill_len_q;
  logic      [     TAG_W-1:0] fill_tag_q;
  sw_coord_t                  fill_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_entry_q <= '0;
    end else begin
      fill_valid_q <= head_take;
      fill_entry_q <= alloc_entry;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_write_q <= head_write;
    fill_len_q   <= head_hdr.len;
    fill_tag_q   <= head_hdr.tag;
    fill_node_q  <= req_beat_i.node;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_write_q <= '0;
      entry_len_q   <= '0;
      entry_tag_q   <= '0;
      entry_node_q  <= '0;
    end else begin
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        if (fill_valid_q && (fill_entry_q == CPL_ID_W'(e))) begin
          entry_write_q[e] <= fill_write_q;
          entry_len_q[e]   <= fill_len_q;
          entry_tag_q[e]   <= fill_tag_q;
          entry_node_q[e]  <= fill_node_q;
        end
      end
    end
  end

  assign entries_used_o  = 5'(used_count_q);
  assign m_axi_awakeup_o = |used_q;

  // --------------------------------------------------------------------------
  // Class 0 ready
  // --------------------------------------------------------------------------
  // Computed from the state after this cycle's beat and releases, so the
  // registered ready describes the state of the cycle in which it is seen.
  // The head beat arrives late from the node, so the ready is prepared for
  // both outcomes of the take from the room left by everything else, and the
  // take only selects.
  localparam int unsigned SPARE_W = ((STAGE_COUNT_W > USED_W) ? STAGE_COUNT_W : USED_W) + 2;

  logic        [STAGE_COUNT_W-1:0] stage_free_d;
  logic        [STAGE_COUNT_W-1:0] stage_taken_d;
  logic        [   LEN_VALUES-1:0] ready_if_written;
  logic                            w_fire;
  logic                            class0_ready_q;
  logic                            class0_ready_d;
  logic signed [      SPARE_W-1:0] entries_spare;
  logic signed [      SPARE_W-1:0] stage_spare;
  logic                            ready_if_kept;
  logic                            ready_if_taken;

  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign stage_free_d = stage_room_left + STAGE_COUNT_W'(w_fire);

  assign entries_spare = SPARE_W'(CPL_ENTRIES - READY_PACKETS) - SPARE_W'(used_count_q) +
      SPARE_W'(free_valid);
  assign stage_spare = SPARE_W'(stage_room_left) + SPARE_W'(w_fire) -
      SPARE_W'(READY_PACKETS * WR_PART_BEATS);
  assign ready_if_kept = (entries_spare >= 0) && (stage_spare >= 0);
  assign ready_if_taken = (entries_spare >= 1) && (stage_spare >= 0);

  // Ready after a write head, for each length
  always_comb begin
    for (int l = 0; l < LEN_VALUES; l++) begin
      ready_if_written[l] = (entries_spare >= 1) && (stage_spare >= $signed(SPARE_W'(l + 1)));
    end
  end

  always_comb begin
    if (head_take && head_write) begin
      stage_taken_d  = STAGE_COUNT_W'(head_hdr.len) + 1'b1;
      class0_ready_d = ready_if_written[head_hdr.len];
    end else if (head_take) begin
      stage_taken_d  = '0;
      class0_ready_d = ready_if_taken;
    end else begin
      stage_taken_d  = '0;
      class0_ready_d = ready_if_kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_free_q   <= STAGE_COUNT_W'(STAGE_BEATS);
      stage_taken_q  <= '0;
      class0_ready_q <= 1'b0;
    end else begin
      stage_free_q   <= stage_free_d;
      stage_taken_q  <= stage_taken_d;
      class0_ready_q <= class0_ready_d;
    end
  end

  assign class0_ready_o = class0_ready_q;

  // --------------------------------------------------------------------------
  // AR, AW and W issue
  // --------------------------------------------------------------------------
  sw_axi_cpl_issue #(
      .CPL_ENTRIES(CPL_ENTRIES),
      .STAGE_BEATS(STAGE_BEATS)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (head_take),
      .head_write_i    (head_write),
      .head_entry_i    (alloc_entry),
      .head_hdr_i      (head_hdr),
      .data_valid_i    (data_valid),
      .data_i          (req_beat_i.data),
      .tail_valid_i    (tail),
      .tail_write_i    (cur_write_q),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awqos_o   (m_axi_awqos_o),
      .m_axi_awregion_o(m_axi_awregion_o),
      .m_axi_awtrace_o (m_axi_awtrace_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wtrace_o  (m_axi_wtrace_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arqos_o   (m_axi_arqos_o),
      .m_axi_arregion_o(m_axi_arregion_o),
      .m_axi_artrace_o (m_axi_artrace_o)
  );

  // --------------------------------------------------------------------------
  // R and B capture and response packets
  // --------------------------------------------------------------------------
  logic r_fire;
  logic b_fire;
  logic r_done;

  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;

  sw_axi_cpl_resp #(
      .CPL_ENTRIES(CPL_ENTRIES)
  ) u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_write_i(entry_write_q),
      .entry_len_i  (entry_len_q),
      .entry_tag_i  (entry_tag_q),
      .entry_node_i (entry_node_q),
      .r_fire_i     (r_fire),
      .r_id_i       (m_axi_rid_i),
      .r_data_i     (m_axi_rdata_i),
      .r_resp_i     (sw_axi_resp_e'(m_axi_rresp_i)),
      .r_trace_i    (m_axi_rtrace_i),
      .b_fire_i     (b_fire),
      .b_id_i       (m_axi_bid_i),
      .b_resp_i     (sw_axi_resp_e'(m_axi_bresp_i)),
      .b_trace_i    (m_axi_btrace_i),
      .r_done_o     (r_done),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_beat_o   (rsp_beat_o),
      .rsp_len_o    (rsp_len_o),
      .free_valid_o (free_valid),
      .free_entry_o (free_entry)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Entry phases seen by the checks only
  logic [CPL_ENTRIES-1:0] issued_q;
  logic [CPL_ENTRIES-1:0] done_q;
  logic [    ENTRY_W-1:0] alloc_index;
  logic [    ENTRY_W-1:0] free_index;
  logic [    ENTRY_W-1:0] ar_index;
  logic [    ENTRY_W-1:0] aw_index;
  logic [    ENTRY_W-1:0] r_index;
  logic [    ENTRY_W-1:0] b_index;
  logic [CPL_ENTRIES-1:0] request_phase;

  assign alloc_index   = alloc_entry[ENTRY_W-1:0];
  assign free_index    = free_entry[ENTRY_W-1:0];
  assign ar_index      = m_axi_arid_o[ENTRY_W-1:0];
  assign aw_index      = m_axi_awid_o[ENTRY_W-1:0];
  assign r_index       = m_axi_rid_i[ENTRY_W-1:0];
  assign b_index       = m_axi_bid_i[ENTRY_W-1:0];

  assign request_phase = used_q & ~issued_q & ~done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        if ((m_axi_arvalid_o && m_axi_arready_i && m_axi_arid_o == CPL_ID_W'(e)) ||
            (m_axi_awvalid_o && m_axi_awready_i && m_axi_awid_o == CPL_ID_W'(e))) begin
          issued_q[e] <= 1'b1;
        end else if ((r_done && m_axi_rid_i == CPL_ID_W'(e)) ||
                     (b_fire && m_axi_bid_i == CPL_ID_W'(e))) begin
          issued_q[e] <= 1'b0;
          done_q[e]   <= 1'b1;
        end else if (free_valid && free_entry == CPL_ID_W'(e)) begin
          done_q[e] <= 1'b0;
        end
      end
    end
  end

  `SW_ASSERT_HANDSHAKE(a_ar_hold, m_axi_arvalid_o, m_axi_arready_i, {
                       m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                       m_axi_arburst_o, m_axi_arcache_o, m_axi_arprot_o, m_axi_arqos_o,
                       m_axi_arregion_o, m_axi_artrace_o})
  `SW_ASSERT_HANDSHAKE(a_aw_hold, m_axi_awvalid_o, m_axi_awready_i, {
                       m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                       m_axi_awburst_o, m_axi_awcache_o, m_axi_awprot_o, m_axi_awqos_o,
                       m_axi_awregion_o, m_axi_awtrace_o})
  `SW_ASSERT_HANDSHAKE(a_w_hold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                  m_axi_wlast_o, m_axi_wtrace_o})

  // Entries
  `SW_ASSERT(a_alloc_unused,
             head_take |-> !used_q[alloc_index] && !issued_q[alloc_index] && !done_q[alloc_index])
  `SW_ASSERT(a_free_done, free_valid |-> used_q[free_index] && done_q[free_index])
  `SW_ASSERT(a_count_matches, int'(used_count_q) == $countones(used_q))
  `SW_ASSERT(a_fill_in_use, fill_valid_q |-> used_q[fill_entry_q])
  `SW_ASSERT(a_ar_entry, m_axi_arvalid_o |-> request_phase[ar_index] && !entry_write_q[ar_index])
  `SW_ASSERT(a_aw_entry, m_axi_awvalid_o |-> request_phase[aw_index] && entry_write_q[aw_index])
  `SW_ASSERT(a_rready_reset, !rst_ni |=> !m_axi_rready_o, clk_i, 1'b1)
  `SW_ASSERT(a_bready_reset, !rst_ni |=> !m_axi_bready_o, clk_i, 1'b1)
  `SW_ASSERT(a_r_id_range, r_fire |-> int'(m_axi_rid_i) < CPL_ENTRIES)
  `SW_ASSERT(a_b_id_range, b_fire |-> int'(m_axi_bid_i) < CPL_ENTRIES)
  `SW_ASSERT(a_r_entry, r_fire |-> used_q[r_index] && !entry_write_q[r_index] && issued_q[r_index])
  `SW_ASSERT(a_b_entry, b_fire |-> used_q[b_index] && entry_write_q[b_index] && issued_q[b_index])
  `SW_ASSERT(a_rlast_matches, r_fire |-> (m_axi_rlast_i == r_done))
  `SW_ASSERT(a_ridunq, r_fire |-> m_axi_ridunq_i)
  `SW_ASSERT(a_bidunq, b_fire |-> m_axi_bidunq_i)

  // Request packets
  `SW_ASSERT(a_head_room, head |-> head_take)
  `SW_ASSERT(a_head_kind, head |-> head_hdr.kind inside {KIND_RD_REQ, KIND_WR_REQ})
  `SW_ASSERT(a_head_class, head |-> req_beat_i.msg_class == CLASS_REQ)
  `SW_ASSERT(a_no_runt, head |-> !req_beat_i.last)
  `SW_ASSERT(a_read_length, tail && !cur_write_q |-> data_beat_q == '0)
  `SW_ASSERT(a_write_length, tail && cur_write_q |-> data_beat_q == PKT_LEN_W'(cur_len_q))
  `SW_ASSERT(a_stage_bound, int'(stage_free_q) <= STAGE_BEATS)
  `SW_ASSERT(a_stage_taken_bound, stage_taken_q <= stage_free_q)

  `SW_ASSERT_KNOWN(a_inputs_known, {req_valid_i, rsp_ready_i, m_axi_arready_i, m_axi_awready_i,
                                    m_axi_wready_i, m_axi_rvalid_i, m_axi_bvalid_i})
  `SW_ASSERT_KNOWN(a_outputs_known, {class0_ready_o, rsp_valid_o, m_axi_arvalid_o, m_axi_awvalid_o,
                                     m_axi_wvalid_o, m_axi_awakeup_o})
`endif

endmodule
