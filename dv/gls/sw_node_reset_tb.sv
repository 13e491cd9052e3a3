// ============================================================================
// sw_node_reset_tb.sv : reset from unknown state of the node netlist
// ============================================================================

module sw_node_reset_tb
  import sw_pkg::*;
#(
    parameter int unsigned MX            = 2,
    parameter int unsigned MY            = 2,
    parameter int unsigned MZ            = 2,
    parameter bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned NUM_DUTS = 2;
  localparam int unsigned CLOCK_PS = 3125;
  localparam int unsigned PRE_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned TEMP_CODE = 10'h155;
  localparam int unsigned LOW_W = 2 * NUM_DIRS + 3;
  localparam int unsigned OTHER_W = 2 + NUM_DIRS * (NUM_EPOCHS + $bits(sw_state_word_t));

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(CLOCK_PS / 2) clk = ~clk;

  // --------------------------------------------------------------------------
  // Nodes: the root and the far corner
  // --------------------------------------------------------------------------
  // Data inputs stay unknown throughout and only the valids, selects and
  // readies are driven, so a control output that depends on idle data shows.
  sw_credit_t  [NUM_DUTS-1:0][NUM_DIRS-1:0] link_credit_out;
  sw_flit_t    [NUM_DUTS-1:0][NUM_DIRS-1:0] link_flit_out;
  sw_sb_link_t [NUM_DUTS-1:0][NUM_DIRS-1:0] sb_out;
  logic        [NUM_DUTS-1:0]               s_axis_tready;
  logic        [NUM_DUTS-1:0]               m_axis_tvalid;
  logic        [NUM_DUTS-1:0]               pready;
  logic        [NUM_DUTS-1:0]               pslverr;
  logic        [NUM_DUTS-1:0]               irq;

  sw_flit_t    [NUM_DIRS-1:0]               idle_flit;
  sw_credit_t  [NUM_DIRS-1:0]               idle_credit;

  always_comb begin
    for (int d = 0; d < NUM_DIRS; d++) begin
      idle_flit[d]         = 'x;
      idle_flit[d].valid   = 1'b0;
      idle_credit[d]       = 'x;
      idle_credit[d].valid = 1'b0;
    end
  end

  for (genvar n = 0; n < NUM_DUTS; n++) begin : g_dut
    sw_coord_t coord;

    assign coord.x = n == 0 ? '0 : X_W'(MX - 1);
    assign coord.y = n == 0 ? '0 : Y_W'(MY - 1);
    assign coord.z = n == 0 ? '0 : Z_W'(MZ - 1);

    sw_node #(
        .MX           (MX),
        .MY           (MY),
        .MZ           (MZ),
        .THERMAL_EN   (THERMAL_EN),
        .NONMINIMAL_EN(NONMINIMAL_EN)
    ) u_node (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .node_coord_i   (coord),
        .link_flit_i    (idle_flit),
        .link_credit_o  (link_credit_out[n]),
        .link_flit_o    (link_flit_out[n]),
        .link_credit_i  (idle_credit),
        .sb_i           ('0),
        .sb_o           (sb_out[n]),
        .s_axis_tvalid_i(1'b0),
        .s_axis_tready_o(s_axis_tready[n]),
        .s_axis_tdata_i ('x),
        .s_axis_tlast_i (1'bx),
        .s_axis_tdest_i ('x),
        .s_axis_tuser_i (1'bx),
        .m_axis_tvalid_o(m_axis_tvalid[n]),
        .m_axis_tready_i(1'b1),
        .m_axis_tdata_o (),
        .m_axis_tlast_o (),
        .m_axis_tid_o   (),
        .m_axis_tuser_o (),
        .psel_i         (1'b0),
        .penable_i      (1'b0),
        .pwrite_i       (1'bx),
        .paddr_i        ('x),
        .pwdata_i       ('x),
        .pstrb_i        ('x),
        .pprot_i        ('x),
        .prdata_o       (),
        .pready_o       (pready[n]),
        .pslverr_o      (pslverr[n]),
        .temp_code_i    (TEMP_W'(TEMP_CODE)),
        .irq_o          (irq[n])
    );
  end

  // --------------------------------------------------------------------------
  // Output groups
  // --------------------------------------------------------------------------
  // Outputs that the datasheet holds low in reset, and the further control
  // outputs that must be known once reset is released.
  function automatic logic [LOW_W-1:0] low_in_reset(int n);
    for (int d = 0; d < NUM_DIRS; d++) begin
      low_in_reset[d]          = link_flit_out[n][d].valid;
      low_in_reset[NUM_DIRS+d] = link_credit_out[n][d].valid;
    end
    low_in_reset[2*NUM_DIRS]   = m_axis_tvalid[n];
    low_in_reset[2*NUM_DIRS+1] = s_axis_tready[n];
    low_in_reset[2*NUM_DIRS+2] = pready[n];
  endfunction

  function automatic logic [OTHER_W-1:0] other_control(int n);
    other_control = {irq[n], pslverr[n]};
    for (int d = 0; d < NUM_DIRS; d++) begin
      other_control = {other_control, sb_out[n][d].partial.idle, sb_out[n][d].state};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned unknown_before = 0;

  task automatic check_cycle(string phase, bit in_reset);
    logic [  LOW_W-1:0] low;
    logic [OTHER_W-1:0] other;
    for (int n = 0; n < NUM_DUTS; n++) begin
      low   = low_in_reset(n);
      other = other_control(n);
      if (in_reset && low !== '0) begin
        errors++;
        $error("node %0d %s: valid or ready not low in reset (%b)", n, phase, low);
      end
      if (!in_reset && ($isunknown(low) || $isunknown(other))) begin
        errors++;
        $error("node %0d %s: unknown control output (valid/ready %b, other %b)", n, phase, low,
               other);
      end
    end
  endtask

  initial begin
    // Clocks with reset released: every register is still unknown
    repeat (PRE_CYCLES) @(posedge clk);
    #(CLOCK_PS / 4);
    for (int n = 0; n < NUM_DUTS; n++) begin
      if ($isunknown(low_in_reset(n))) unknown_before++;
    end

    // Asynchronous reset assertion away from the clock edge
    rst_n = 1'b0;
    #(CLOCK_PS / 8);
    check_cycle("at reset assertion", 1'b1);
    for (int c = 0; c < RESET_CYCLES; c++) begin
      @(posedge clk);
      #(CLOCK_PS / 4);
      check_cycle($sformatf("reset cycle %0d", c), 1'b1);
    end

    // Release, then every control output known
    @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CHECK_CYCLES; c++) begin
      @(posedge clk);
      #(CLOCK_PS / 4);
      check_cycle($sformatf("cycle %0d after reset", c), 1'b0);
    end

    // The start must really have been unknown, or the check proves nothing
    if (unknown_before != NUM_DUTS) begin
      errors++;
      $error("only %0d of %0d nodes showed unknown outputs before reset", unknown_before, NUM_DUTS);
    end

    if (errors == 0) begin
      $display("RESET-X PASS: %0d nodes, %0d reset cycles, %0d cycles checked after reset",
               NUM_DUTS, RESET_CYCLES, CHECK_CYCLES);
    end else begin
      $display("RESET-X FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
