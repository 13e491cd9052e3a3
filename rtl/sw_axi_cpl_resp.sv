// ============================================================================
// sw_axi_cpl_resp.sv : completer R and B capture and response packets
// ============================================================================

`include "sw_assert.svh"

module sw_axi_cpl_resp
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Tracker fields
    input  logic         [CPL_ENTRIES-1:0]                 entry_write_i,
    input  logic         [CPL_ENTRIES-1:0][PART_LEN_W-1:0] entry_len_i,
    input  logic         [CPL_ENTRIES-1:0][     TAG_W-1:0] entry_tag_i,
    input  sw_coord_t    [CPL_ENTRIES-1:0]                 entry_node_i,
    // R and B transfers
    input  logic                                           r_fire_i,
    input  logic         [   CPL_ID_W-1:0]                 r_id_i,
    input  logic         [ AXI_DATA_W-1:0]                 r_data_i,
    input  sw_axi_resp_e                                   r_resp_i,
    input  logic                                           r_trace_i,
    input  logic                                           b_fire_i,
    input  logic         [   CPL_ID_W-1:0]                 b_id_i,
    input  sw_axi_resp_e                                   b_resp_i,
    input  logic                                           b_trace_i,
    output logic                                           r_done_o,
    // Response packets
    output logic                                           rsp_valid_o,
    input  logic                                           rsp_ready_i,
    output sw_axi_beat_t                                   rsp_beat_o,
    output logic         [  PKT_LEN_W-1:0]                 rsp_len_o,
    output logic                                           free_valid_o,
    output logic         [   CPL_ID_W-1:0]                 free_entry_o
);

  localparam int unsigned RF_DEPTH = MAX_ENTRIES * REGION_BEATS;
  localparam int unsigned RF_ADDR_W = $clog2(RF_DEPTH);
  localparam int unsigned ENTRY_W = $clog2(CPL_ENTRIES);
  localparam int unsigned DONE_PTR_W = $clog2(CPL_ENTRIES);
  localparam int unsigned DONE_COUNT_W = $clog2(CPL_ENTRIES + 1);

  // --------------------------------------------------------------------------
  // R and B capture
  // --------------------------------------------------------------------------
  logic         [       BEAT_W-1:0] count_q [CPL_ENTRIES];
  sw_axi_resp_e [RD_PART_BEATS-1:0] resp_q  [CPL_ENTRIES];
  logic         [RD_PART_BEATS-1:0] trace_q [CPL_ENTRIES];
  logic         [       BEAT_W-1:0] r_beat;
  logic                             r_last;
  logic         [      ENTRY_W-1:0] r_entry;
  logic         [      ENTRY_W-1:0] b_entry;

  // Identifiers above the pool size are flagged by the assertions below
  assign r_entry  = r_id_i[ENTRY_W-1:0];
  assign b_entry  = b_id_i[ENTRY_W-1:0];

  assign r_beat   = count_q[r_entry];
  assign r_last   = (r_beat == BEAT_W'(entry_len_i[r_entry]));
  assign r_done_o = r_fire_i && r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < CPL_ENTRIES; e++) begin
        count_q[e] <= '0;
      end
    end else if (r_fire_i) begin
      count_q[r_entry] <= r_last ? '0 : r_beat + 1'b1;
    end
  end

  // Per-beat responses are written before the entry completes and are
  // masked beyond its length, so they need no reset. The write is decoded
  // per entry and beat because a beat index of RD_PART_BEATS would select
  // past the row, which synthesis fills with an undefined value.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < CPL_ENTRIES; e++) begin
      for (int b = 0; b < RD_PART_BEATS; b++) begin
        if (r_fire_i && (r_entry == ENTRY_W'(e)) && (r_beat == BEAT_W'(b))) begin
          resp_q[e][b]  <= r_resp_i;
          trace_q[e][b] <= r_trace_i;
        end
      end
      if (b_fire_i && (b_entry == ENTRY_W'(e))) begin
        resp_q[e][0]  <= b_resp_i;
        trace_q[e][0] <= b_trace_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data buffer
  // --------------------------------------------------------------------------
  logic                  rf_rd_en;
  logic [ RF_ADDR_W-1:0] rf_rd_addr;
  logic [AXI_DATA_W-1:0] rf_rd_data;

  sw_axi_rf #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RF_DEPTH)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (r_fire_i),
      .wr_addr_i({r_id_i, r_beat}),
      .wr_data_i(r_data_i),
      .rd_en_i  (rf_rd_en),
      .rd_addr_i(rf_rd_addr),
      .rd_data_o(rf_rd_data)
  );

  // --------------------------------------------------------------------------
  // Completed entries, in completion order
  // --------------------------------------------------------------------------
  logic [    CPL_ID_W-1:0] done_q        [CPL_ENTRIES];
  logic [    DONE_PTR_W:0] done_wr_ptr_q;
  logic [    DONE_PTR_W:0] done_rd_ptr_q;
  logic [  DONE_PTR_W-1:0] done_wr_slot;
  logic [  DONE_PTR_W-1:0] done_rd_slot;
  logic [DONE_COUNT_W-1:0] done_count;
  logic                    done_valid;
  logic [    CPL_ID_W-1:0] done_entry;
  logic [     ENTRY_W-1:0] done_index;
  logic                    start;

  // The pointers carry a wrap bit instead of a count beside them, because
  // start follows the node's ready late in the cycle and may only step the
  // read pointer.
  assign done_wr_slot = done_wr_ptr_q[DONE_PTR_W-1:0];
  assign done_rd_slot = done_rd_ptr_q[DONE_PTR_W-1:0];
  assign done_count   = DONE_COUNT_W'(done_wr_ptr_q - done_rd_ptr_q);
  assign done_valid   = (done_wr_ptr_q != done_rd_ptr_q);
  assign done_entry   = done_q[done_rd_slot];
  assign done_index   = done_entry[ENTRY_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wr_ptr_q <= '0;
      done_rd_ptr_q <= '0;
    end else begin
      done_wr_ptr_q <= done_wr_ptr_q + (DONE_PTR_W + 1)'(r_done_o) + (DONE_PTR_W + 1)'(b_fire_i);
      done_rd_ptr_q <= done_rd_ptr_q + (DONE_PTR_W + 1)'(start);
    end
  end

  // An R completion and a B in one cycle take two slots, R first
  always_ff @(posedge clk_i) begin
    if (r_done_o) begin
      done_q[done_wr_slot] <= r_id_i;
    end
    if (b_fire_i) begin
      done_q[done_wr_slot+DONE_PTR_W'(r_done_o)] <= b_id_i;
    end
  end

  // --------------------------------------------------------------------------
  // Response header
  // --------------------------------------------------------------------------
  sw_axi_rsp_hdr_t                  header;
  logic                             start_write;
  logic            [PART_LEN_W-1:0] start_len;

  assign start_write = entry_write_i[done_index];
  assign start_len   = start_write ? '0 : entry_len_i[done_index];

  always_comb begin
    header      = '0;
    header.kind = start_write ? KIND_WR_RSP : KIND_RD_RSP;
    header.tag  = entry_tag_i[done_index];
    header.len  = start_len;
    for (int b = 0; b < RD_PART_BEATS; b++) begin
      if (b <= int'(start_len)) begin
        header.resp[b]  = resp_q[done_index][b];
        header.trace[b] = trace_q[done_index][b];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packet streaming
  // --------------------------------------------------------------------------
  // The buffer read of the next data beat is issued while the current beat
  // waits at the output, so a packet streams without a bubble. to_load counts
  // the beats not yet moved into the output register.
  logic                       out_valid_q;
  logic                       out_last_q;
  logic      [AXI_DATA_W-1:0] out_data_q;
  sw_coord_t                  out_node_q;
  logic      [ PKT_LEN_W-1:0] out_len_q;
  logic      [  CPL_ID_W-1:0] cur_entry_q;
  logic                       cur_write_q;
  logic      [ PKT_LEN_W-1:0] to_load_q;
  logic      [    BEAT_W-1:0] rd_next_q;
  logic      [ PKT_LEN_W-1:0] rd_left_q;
  logic                       prefetch_q;
  logic                       fire;
  logic                       load;
  logic                       take;
  logic                       read_more;

  assign fire      = out_valid_q && rsp_ready_i;
  assign load      = !out_valid_q || fire;
  assign take      = load && (to_load_q != '0);
  assign start     = load && (to_load_q == '0) && done_valid;
  assign read_more = (rd_left_q != '0) && (!prefetch_q || take);

  always_comb begin
    rf_rd_en   = 1'b0;
    rf_rd_addr = {cur_entry_q, rd_next_q};
    if (start && !start_write) begin
      rf_rd_en   = 1'b1;
      rf_rd_addr = {done_entry, BEAT_W'(0)};
    end else if (read_more) begin
      rf_rd_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_len_q   <= '0;
      cur_entry_q <= '0;
      cur_write_q <= 1'b0;
      to_load_q   <= '0;
      rd_next_q   <= '0;
      rd_left_q   <= '0;
      prefetch_q  <= 1'b0;
    end else begin
      if (start) begin
        out_valid_q <= 1'b1;
        out_last_q  <= 1'b0;
        out_len_q   <= PKT_LEN_W'(start_len) + PKT_LEN_W'(2);
        cur_entry_q <= done_entry;
        cur_write_q <= start_write;
        to_load_q   <= PKT_LEN_W'(start_len) + 1'b1;
        rd_next_q   <= BEAT_W'(1);
        rd_left_q   <= start_write ? '0 : PKT_LEN_W'(start_len);
        prefetch_q  <= !start_write;
      end else begin
        if (take) begin
          to_load_q  <= to_load_q - 1'b1;
          out_last_q <= (to_load_q == PKT_LEN_W'(1));
        end else if (fire) begin
          out_valid_q <= 1'b0;
        end
        if (read_more) begin
          rd_next_q  <= rd_next_q + 1'b1;
          rd_left_q  <= rd_left_q - 1'b1;
          prefetch_q <= 1'b1;
        end else if (take) begin
          prefetch_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start || take) begin
      out_data_q <= start ? header : (cur_write_q ? '0 : rf_rd_data);
    end
    if (start) begin
      out_node_q <= entry_node_i[done_index];
    end
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_beat_o = '{
          data: out_data_q,
          last: out_last_q,
          node: out_node_q,
          msg_class: CLASS_RSP
      };

  assign rsp_len_o = out_len_q;
  assign free_valid_o = fire && out_last_q;
  assign free_entry_o = cur_entry_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT_HANDSHAKE(a_rsp_hold, rsp_valid_o, rsp_ready_i, {rsp_beat_o, rsp_len_o})
  `SW_ASSERT(a_rsp_no_bubble, fire && !rsp_beat_o.last |=> rsp_valid_o)
  `SW_ASSERT(a_rsp_len_stable, rsp_valid_o && !(fire && rsp_beat_o.last) |=> $stable(rsp_len_o))
  `SW_ASSERT(a_prefetch_ready, take && !cur_write_q |-> prefetch_q)
  `SW_ASSERT(a_start_clean, start |-> !prefetch_q && rd_left_q == '0)
  `SW_ASSERT(a_r_beat_range, r_fire_i |-> int'(r_beat) < RD_PART_BEATS)
  `SW_ASSERT(a_done_room, int'(done_count) <= CPL_ENTRIES)

endmodule
