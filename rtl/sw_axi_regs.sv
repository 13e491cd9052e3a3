// ============================================================================
// sw_axi_regs.sv : APB register block of the AXI5 network interface
// ============================================================================

`include "sw_assert.svh"

module sw_axi_regs
  import sw_pkg::*;
  import sw_axi_pkg::*;
  import sw_axi_reg_pkg::*;
(
    input  logic                         clk_i,
    // The assertion macros sample the asynchronous reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic        [APB_ADDR_W-1:0] paddr_i,
    input  logic        [APB_DATA_W-1:0] pwdata_i,
    input  logic        [           3:0] pstrb_i,
    input  logic        [           2:0] pprot_i,
    output logic        [APB_DATA_W-1:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         irq_o,
    input  sw_axi_err_t                  rd_err_req_i,
    input  sw_axi_err_t                  rd_err_rsp_i,
    input  sw_axi_err_t                  wr_err_req_i,
    input  sw_axi_err_t                  wr_err_rsp_i,
    input  logic        [           4:0] rd_records_used_i,
    input  logic        [           4:0] wr_records_used_i,
    input  logic        [           5:0] rd_tags_used_i,
    input  logic        [           5:0] wr_tags_used_i,
    input  logic        [           4:0] cpl_entries_used_i
);

  // --------------------------------------------------------------------------
  // APB phases
  // --------------------------------------------------------------------------
  logic        setup;
  logic        access;
  sw_axi_reg_e reg_sel;
  logic        in_map;

  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i;
  assign reg_sel = sw_axi_reg_e'(paddr_i[APB_ADDR_W-1:2]);
  assign in_map  = (paddr_i[APB_ADDR_W-1:2] <= NI_WORD_W'(NI_REG_TAGS_IN_USE));

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  localparam logic [NI_COUNT_W-1:0] COUNT_MAX = '1;

  logic                    [NI_ERR_COUNT-1:0]                 err_status_d;
  logic                    [NI_ERR_COUNT-1:0]                 err_status_q;
  logic                    [NI_ERR_COUNT-1:0]                 irq_enable_d;
  logic                    [NI_ERR_COUNT-1:0]                 irq_enable_q;
  logic                                                       irq_d;
  logic                                                       irq_q;
  logic                    [NI_ERR_COUNT-1:0][NI_COUNT_W-1:0] count_d;
  logic                    [NI_ERR_COUNT-1:0][NI_COUNT_W-1:0] count_q;
  sw_axi_err_t                                                first_d;
  sw_axi_err_t                                                first_q;
  logic                                                       setup_seen_q;
  logic                    [  APB_DATA_W-1:0]                 prdata_d;
  logic                    [  APB_DATA_W-1:0]                 prdata_q;
  logic                                                       pslverr_d;
  logic                                                       pslverr_q;

  // --------------------------------------------------------------------------
  // Read data and access checks, captured in the setup phase
  // --------------------------------------------------------------------------
  sw_axi_first_info_reg_t                                     first_info;
  sw_axi_outstanding_reg_t                                    outstanding;
  sw_axi_tags_reg_t                                           tags;
  logic                    [  APB_DATA_W-1:0]                 read_value;
  logic                                                       read_only;

  always_comb begin
    first_info       = '0;
    first_info.valid = first_q.valid;
    first_info.write = first_q.write;
    first_info.kind  = first_q.kind;
    first_info.id    = first_q.id;
  end

  always_comb begin
    outstanding             = '0;
    outstanding.rd_records  = rd_records_used_i;
    outstanding.wr_records  = wr_records_used_i;
    outstanding.cpl_entries = cpl_entries_used_i;
  end

  always_comb begin
    tags         = '0;
    tags.rd_tags = rd_tags_used_i;
    tags.wr_tags = wr_tags_used_i;
  end

  always_comb begin
    read_value = '0;
    read_only  = 1'b1;
    unique case (reg_sel)
      NI_REG_ERR_STATUS: begin
        read_value = APB_DATA_W'(err_status_q);
        read_only  = 1'b0;
      end
      NI_REG_IRQ_ENABLE: begin
        read_value = APB_DATA_W'(irq_enable_q);
        read_only  = 1'b0;
      end
      NI_REG_CNT_DECODE:        read_value = APB_DATA_W'(count_q[NI_ERR_DECODE]);
      NI_REG_CNT_UNSUPPORTED:   read_value = APB_DATA_W'(count_q[NI_ERR_UNSUPPORTED]);
      NI_REG_CNT_UNMATCHED:     read_value = APB_DATA_W'(count_q[NI_ERR_UNMATCHED]);
      NI_REG_FIRST_ERR_ADDR_LO: read_value = first_q.addr[31:0];
      NI_REG_FIRST_ERR_ADDR_HI: read_value = APB_DATA_W'(first_q.addr[AXI_ADDR_W-1:32]);
      NI_REG_FIRST_ERR_INFO:    read_value = first_info;
      NI_REG_OUTSTANDING:       read_value = outstanding;
      NI_REG_TAGS_IN_USE:       read_value = tags;
      default:                  read_value = '0;
    endcase
  end

  always_comb begin
    prdata_d  = '0;
    pslverr_d = 1'b0;
    if (setup) begin
      if (!in_map) begin
        pslverr_d = 1'b1;
      end else if (pwrite_i) begin
        pslverr_d = read_only || (pstrb_i != NI_STRB_W'('1));
      end else begin
        prdata_d = read_value;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  logic write;

  // The error flag of the setup phase blocks the write. An access phase that
  // no setup phase preceded completes with PSLVERR low and PRDATA zero and
  // writes nothing, because both outputs come from flops loaded in the setup
  // phase and the block cannot flag it without a path from PENABLE.
  assign write = access && pwrite_i && setup_seen_q && !pslverr_q;

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------
  // Reports in capture priority, first wins when several meet in one cycle
  localparam int unsigned NUM_REPORTS = 4;

  sw_axi_err_t [ NUM_REPORTS-1:0]      report;
  logic        [NI_ERR_COUNT-1:0][2:0] events;

  assign report[0] = rd_err_req_i;
  assign report[1] = wr_err_req_i;
  assign report[2] = rd_err_rsp_i;
  assign report[3] = wr_err_rsp_i;

  function automatic int unsigned status_bit(sw_axi_err_e kind);
    int unsigned bit_index;
    unique case (kind)
      ERR_DECODE:      bit_index = NI_ERR_DECODE;
      ERR_UNSUPPORTED: bit_index = NI_ERR_UNSUPPORTED;
      default:         bit_index = NI_ERR_UNMATCHED;
    endcase
    return bit_index;
  endfunction

  // Each kind counts its own matches, so no status index is ever out of range
  always_comb begin
    events = '0;
    for (int k = 0; k < NI_ERR_COUNT; k++) begin
      for (int r = 0; r < NUM_REPORTS; r++) begin
        if (report[r].valid && report[r].kind != ERR_NONE && status_bit(report[r].kind) == k) begin
          events[k] = events[k] + 3'd1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status, enable and interrupt
  // --------------------------------------------------------------------------
  logic [NI_ERR_COUNT-1:0] err_event;
  logic [NI_ERR_COUNT-1:0] err_clear;
  logic                    status_write;

  for (genvar k = 0; k < NI_ERR_COUNT; k++) begin : g_event
    assign err_event[k] = (events[k] != '0);
  end

  // Set wins over a clear of the same bit
  assign status_write = write && (reg_sel == NI_REG_ERR_STATUS);
  assign err_clear = status_write ? pwdata_i[NI_ERR_COUNT-1:0] : '0;
  assign err_status_d = (err_status_q & ~err_clear) | err_event;
  assign irq_enable_d = (write && reg_sel == NI_REG_IRQ_ENABLE) ? pwdata_i[NI_ERR_COUNT-1:0]
                                                                 : irq_enable_q;
  assign irq_d = |(err_status_d & irq_enable_d);

  // --------------------------------------------------------------------------
  // Counters, saturating
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < NI_ERR_COUNT; k++) begin : g_count
    logic [NI_COUNT_W:0] sum;

    assign sum        = {1'b0, count_q[k]} + (NI_COUNT_W + 1)'(events[k]);
    assign count_d[k] = sum[NI_COUNT_W] ? COUNT_MAX : sum[NI_COUNT_W-1:0];
  end

  // --------------------------------------------------------------------------
  // First error capture
  // --------------------------------------------------------------------------
  // Armed while nothing is held. A write to ERR_STATUS that leaves it zero
  // re-arms the capture, and an event of that same cycle is not captured.
  always_comb begin
    first_d = first_q;
    if (status_write && err_status_d == '0) begin
      first_d = '0;
    end else if (!first_q.valid) begin
      for (int r = NUM_REPORTS - 1; r >= 0; r--) begin
        if (report[r].valid && report[r].kind != ERR_NONE) begin
          first_d = report[r];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flops
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      first_q      <= '0;
      setup_seen_q <= 1'b0;
      prdata_q     <= '0;
      pslverr_q    <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= irq_d;
      first_q      <= first_d;
      setup_seen_q <= setup;
      prdata_q     <= prdata_d;
      pslverr_q    <= pslverr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // PREADY waits for a flag set at the first edge out of reset. The reset net
  // feeds only the asynchronous reset of flops, never logic.
  logic awake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign pready_o  = awake_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;
  assign irq_o     = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSUME(m_apb_access_follows_setup, psel_i && !penable_i |=> psel_i && penable_i)
  `SW_ASSUME(m_apb_stable, psel_i && !penable_i |=> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `SW_ASSUME(m_apb_known, !$isunknown({psel_i, penable_i}))

  `SW_ASSERT(a_irq_level, irq_o == |(err_status_q & irq_enable_q))
  `SW_ASSERT(a_pslverr_in_access, pslverr_o |-> psel_i && penable_i)
  `SW_ASSERT(a_lone_access_quiet, access && !setup_seen_q |-> !pslverr_o && prdata_o == '0)
  `SW_ASSERT(a_lone_access_no_write, access && !setup_seen_q |=> $stable(irq_enable_q))
  `SW_ASSERT(a_pready_in_reset, !rst_ni |=> !pready_o, clk_i, 1'b1)
  `SW_ASSERT(a_pready_first_cycle, rst_ni && !$past(rst_ni) |-> !pready_o, clk_i, 1'b1)
  `SW_ASSERT(a_pready_after_first, rst_ni && $past(rst_ni) |-> pready_o, clk_i, 1'b1)
  `SW_ASSERT_KNOWN(a_pready_known, pready_o)
  `SW_ASSERT(a_event_sets_status, |err_event |=> |err_status_q)
  `SW_ASSERT(a_count_saturates, $past(count_q[NI_ERR_UNMATCHED])
                                == COUNT_MAX |-> count_q[NI_ERR_UNMATCHED] == COUNT_MAX)
  `SW_ASSERT(a_first_held, $past(first_q.valid) && first_q.valid |-> $stable(first_q))
  `SW_ASSERT(a_first_with_status, first_q.valid |-> err_status_q != '0)
  `SW_ASSERT(a_refused_no_effect, access && pslverr_o |=> $stable(irq_enable_q))
  `SW_ASSERT_KNOWN(a_apb_outputs_known, {prdata_o, pslverr_o, irq_o})

  `SW_COVER(c_w1c_meets_event, |(err_clear & err_event))
  `SW_COVER(c_two_events_one_kind, events[NI_ERR_DECODE] > 3'd1)

endmodule
