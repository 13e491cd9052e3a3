// ============================================================================
// sw_axi_cpl_issue.sv : completer AR, AW and W issue with write staging
// ============================================================================

`include "sw_assert.svh"

module sw_axi_cpl_issue
  import sw_pkg::*;
  import sw_axi_pkg::*;
#(
    parameter  int unsigned CPL_ENTRIES = CPL_ENTRIES_DEFAULT,
    parameter  int unsigned STAGE_BEATS = 16,
    localparam int unsigned STAGE_PTR_W = $clog2(STAGE_BEATS)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Request packets from the intake
    input  logic                             head_valid_i,
    input  logic                             head_write_i,
    input  logic            [  CPL_ID_W-1:0] head_entry_i,
    input  sw_axi_req_hdr_t                  head_hdr_i,
    input  logic                             data_valid_i,
    input  logic            [AXI_DATA_W-1:0] data_i,
    input  logic                             tail_valid_i,
    input  logic                             tail_write_i,
    // AW
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic            [  CPL_ID_W-1:0] m_axi_awid_o,
    output logic            [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic            [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic            [AXI_SIZE_W-1:0] m_axi_awsize_o,
    output logic            [           1:0] m_axi_awburst_o,
    output logic            [           3:0] m_axi_awcache_o,
    output logic            [           2:0] m_axi_awprot_o,
    output logic            [           3:0] m_axi_awqos_o,
    output logic            [           3:0] m_axi_awregion_o,
    output logic                             m_axi_awtrace_o,
    // W
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    output logic            [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic            [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wtrace_o,
    // AR
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    output logic            [  CPL_ID_W-1:0] m_axi_arid_o,
    output logic            [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic            [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic            [AXI_SIZE_W-1:0] m_axi_arsize_o,
    output logic            [           1:0] m_axi_arburst_o,
    output logic            [           3:0] m_axi_arcache_o,
    output logic            [           2:0] m_axi_arprot_o,
    output logic            [           3:0] m_axi_arqos_o,
    output logic            [           3:0] m_axi_arregion_o,
    output logic                             m_axi_artrace_o
);

  // --------------------------------------------------------------------------
  // Address queues
  // --------------------------------------------------------------------------
  // Entry and the address-channel fields of the request header
  localparam int unsigned AX_W = CPL_ID_W + AXI_ADDR_W + PART_LEN_W + AXI_SIZE_W + 2 + 4 + 3 + 4 +
      4 + 1;

  logic [      AX_W-1:0] ax_fields;
  logic [      AX_W-1:0] ar_data;
  logic [      AX_W-1:0] aw_data;
  logic [PART_LEN_W-1:0] ar_len;
  logic [PART_LEN_W-1:0] aw_len;

  assign ax_fields = {
    head_entry_i,
    head_hdr_i.addr,
    head_hdr_i.len,
    head_hdr_i.size,
    head_hdr_i.burst,
    head_hdr_i.cache,
    head_hdr_i.prot,
    head_hdr_i.qos,
    head_hdr_i.region,
    head_hdr_i.trace
  };

  // --------------------------------------------------------------------------
  // Head capture
  // --------------------------------------------------------------------------
  // The queues write their open slots in the cycle after the head, from a
  // copy of its fields, to keep the late node beat off the wide write
  // enables. The tail commits in that cycle at the earliest, so a slot is
  // always complete when it joins its queue.
  localparam int unsigned WQ_W = PART_LEN_W + WR_PART_BEATS + WR_PART_BEATS * AXI_STRB_W;

  logic [AX_W-1:0] ax_fields_q;
  logic [WQ_W-1:0] w_fields_q;
  logic            ar_write_q;
  logic            aw_write_q;

  always_ff @(posedge clk_i) begin
    ax_fields_q <= ax_fields;
    w_fields_q  <= {head_hdr_i.len, head_hdr_i.wtrace, head_hdr_i.strb};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_write_q <= 1'b0;
      aw_write_q <= 1'b0;
    end else begin
      ar_write_q <= head_valid_i && !head_write_i;
      aw_write_q <= head_valid_i && head_write_i;
    end
  end

  sw_axi_cpl_queue #(
      .WIDTH(AX_W),
      .DEPTH(CPL_ENTRIES)
  ) u_ar_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ar_write_q),
      .wr_data_i(ax_fields_q),
      .commit_i (tail_valid_i && !tail_write_i),
      .pop_i    (m_axi_arvalid_o && m_axi_arready_i),
      .valid_o  (m_axi_arvalid_o),
      .data_o   (ar_data)
  );

  sw_axi_cpl_queue #(
      .WIDTH(AX_W),
      .DEPTH(CPL_ENTRIES)
  ) u_aw_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (aw_write_q),
      .wr_data_i(ax_fields_q),
      .commit_i (tail_valid_i && tail_write_i),
      .pop_i    (m_axi_awvalid_o && m_axi_awready_i),
      .valid_o  (m_axi_awvalid_o),
      .data_o   (aw_data)
  );

  assign {
    m_axi_arid_o,
    m_axi_araddr_o,
    ar_len,
    m_axi_arsize_o,
    m_axi_arburst_o,
    m_axi_arcache_o,
    m_axi_arprot_o,
    m_axi_arqos_o,
    m_axi_arregion_o,
    m_axi_artrace_o
  } = ar_data;

  assign {
    m_axi_awid_o,
    m_axi_awaddr_o,
    aw_len,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awcache_o,
    m_axi_awprot_o,
    m_axi_awqos_o,
    m_axi_awregion_o,
    m_axi_awtrace_o
  } = aw_data;

  // Kind and tag stay with the tracker
  logic unused_header;
  assign unused_header = ^{head_hdr_i.reserved, head_hdr_i.tag, head_hdr_i.kind};

  assign m_axi_arlen_o = AXI_LEN_W'(ar_len);
  assign m_axi_awlen_o = AXI_LEN_W'(aw_len);

  // --------------------------------------------------------------------------
  // Write strobe queue
  // --------------------------------------------------------------------------
  logic [                    WQ_W-1:0] wq_data;
  logic [              PART_LEN_W-1:0] w_len;
  logic [           WR_PART_BEATS-1:0] w_trace;
  logic [WR_PART_BEATS*AXI_STRB_W-1:0] w_strb;
  logic [              PART_LEN_W-1:0] w_beat_q;
  logic                                w_fire;
  logic                                w_last;

  sw_axi_cpl_queue #(
      .WIDTH(WQ_W),
      .DEPTH(CPL_ENTRIES)
  ) u_w_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (aw_write_q),
      .wr_data_i(w_fields_q),
      .commit_i (tail_valid_i && tail_write_i),
      .pop_i    (w_fire && w_last),
      .valid_o  (m_axi_wvalid_o),
      .data_o   (wq_data)
  );

  assign {w_len, w_trace, w_strb} = wq_data;

  // --------------------------------------------------------------------------
  // Write data staging
  // --------------------------------------------------------------------------
  logic [STAGE_PTR_W-1:0] stage_wr_ptr_q;
  logic [STAGE_PTR_W-1:0] stage_rd_ptr_q;
  logic [STAGE_PTR_W-1:0] stage_base_q;
  logic [ PART_LEN_W-1:0] stage_len_q;

  sw_ram_2p #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(STAGE_BEATS)
  ) u_stage (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (data_valid_i),
      .wr_addr_i(stage_wr_ptr_q),
      .wr_data_i(data_i),
      .rd_addr_i(stage_rd_ptr_q),
      .rd_data_o(m_axi_wdata_o)
  );

  // A packet always ends on its reserved beats, so a short packet cannot
  // shift the data of the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_wr_ptr_q <= '0;
      stage_base_q   <= '0;
      stage_len_q    <= '0;
    end else begin
      if (head_valid_i && head_write_i) begin
        stage_base_q <= stage_wr_ptr_q;
        stage_len_q  <= head_hdr_i.len;
      end
      if (tail_valid_i && tail_write_i) begin
        stage_wr_ptr_q <= stage_base_q + STAGE_PTR_W'(stage_len_q) + 1'b1;
      end else if (data_valid_i) begin
        stage_wr_ptr_q <= stage_wr_ptr_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // W issue
  // --------------------------------------------------------------------------
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last = (w_beat_q == w_len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q       <= '0;
      stage_rd_ptr_q <= '0;
    end else if (w_fire) begin
      w_beat_q       <= w_last ? '0 : w_beat_q + 1'b1;
      stage_rd_ptr_q <= stage_rd_ptr_q + 1'b1;
    end
  end

  always_comb begin
    m_axi_wstrb_o  = '0;
    m_axi_wtrace_o = 1'b0;
    for (int b = 0; b < WR_PART_BEATS; b++) begin
      if (w_beat_q == PART_LEN_W'(b)) begin
        m_axi_wstrb_o  = w_strb[b*AXI_STRB_W+:AXI_STRB_W];
        m_axi_wtrace_o = w_trace[b];
      end
    end
  end

  assign m_axi_wlast_o = w_last;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(a_stage_power_of_two, (1 << STAGE_PTR_W) == STAGE_BEATS)
  `SW_ASSERT(a_write_part_len,
             head_valid_i && head_write_i |-> int'(head_hdr_i.len) < WR_PART_BEATS)
  `SW_ASSERT(a_w_beat_range, m_axi_wvalid_o |-> int'(w_beat_q) < WR_PART_BEATS)
  `SW_ASSERT(a_read_part_len,
             head_valid_i && !head_write_i |-> int'(head_hdr_i.len) < RD_PART_BEATS)

endmodule
