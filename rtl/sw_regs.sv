// ============================================================================
// sw_regs.sv : APB register block of the node
// ============================================================================

`include "sw_assert.svh"

module sw_regs
  import sw_pkg::*;
  import sw_reg_pkg::*;
#(
    parameter int unsigned MX            = 8,
    parameter int unsigned MY            = 8,
    parameter int unsigned MZ            = 4,
    parameter bit          THERMAL_EN    = THERMAL_EN_DEFAULT,
    parameter bit          NONMINIMAL_EN = NONMINIMAL_EN_DEFAULT
) (
    input  logic                             clk_i,
    // The assertion macros sample the asynchronous reset in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sw_coord_t                        node_coord_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic            [APB_ADDR_W-1:0] paddr_i,
    input  logic            [APB_DATA_W-1:0] pwdata_i,
    input  logic            [           3:0] pstrb_i,
    input  logic            [           2:0] pprot_i,
    output logic            [APB_DATA_W-1:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    input  sw_state_word_t                   state_i,
    input  logic                             ni_epoch_i,
    input  logic                             ni_throttle_active_i,
    input  logic            [    TEMP_W-1:0] temp_i,
    input  logic                             ni_err_runt_i,
    input  logic                             ni_err_long_i,
    input  logic                             ni_err_dest_i,
    output sw_ctrl_cfg_t                     cfg_o,
    input  sw_ctrl_status_t                  ctrl_status_i,
    input  logic                             ctrl_drain_stall_i,
    output logic                             irq_o
);

  // --------------------------------------------------------------------------
  // Node identity
  // --------------------------------------------------------------------------
  logic is_root;
  logic ctrl_active;

  assign is_root     = (node_coord_i == '0);
  assign ctrl_active = THERMAL_EN && is_root;

  // --------------------------------------------------------------------------
  // APB phases
  // --------------------------------------------------------------------------
  logic    setup;
  logic    access;
  sw_reg_e reg_sel;
  logic    in_map;

  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i;
  assign reg_sel = sw_reg_e'(paddr_i[APB_ADDR_W-1:2]);
  assign in_map  = (paddr_i[APB_ADDR_W-1:2] <= WORD_W'(REG_TEMP_MAX));

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  sw_ctrl_cfg_t                          cfg_q;
  logic                [  IRQ_COUNT-1:0] irq_status_d;
  logic                [  IRQ_COUNT-1:0] irq_status_q;
  logic                [  IRQ_COUNT-1:0] irq_enable_d;
  logic                [  IRQ_COUNT-1:0] irq_enable_q;
  logic                                  irq_d;
  logic                                  irq_q;
  logic                [ERR_COUNT_W-1:0] err_runt_q;
  logic                [ERR_COUNT_W-1:0] err_long_q;
  logic                [ERR_COUNT_W-1:0] err_dest_q;
  logic                                  throttle_seen_q;
  logic                                  setup_seen_q;
  logic                [ APB_DATA_W-1:0] prdata_d;
  logic                [ APB_DATA_W-1:0] prdata_q;
  logic                                  pslverr_d;
  logic                                  pslverr_q;

  // --------------------------------------------------------------------------
  // Read data and access checks, captured in the setup phase
  // --------------------------------------------------------------------------
  sw_node_reg_t                          node_value;
  sw_state_reg_t                         state_value;
  sw_ctrl_status_reg_t                   ctrl_status_value;
  sw_thresh_reg_t                        thresh_value;
  sw_thresh_reg_t                        thresh_write;
  logic                [ APB_DATA_W-1:0] read_value;
  logic                                  read_only;
  logic                                  refused;

  always_comb begin
    node_value               = '0;
    node_value.coord         = node_coord_i;
    node_value.thermal_en    = THERMAL_EN;
    node_value.nonminimal_en = NONMINIMAL_EN;
    node_value.root          = is_root;
    node_value.mx_minus_1    = X_W'(MX - 1);
    node_value.my_minus_1    = Y_W'(MY - 1);
    node_value.mz_minus_1    = Z_W'(MZ - 1);
  end

  always_comb begin
    state_value                 = '0;
    state_value.mode            = state_i.mode;
    state_value.lth             = state_i.lth;
    state_value.epoch           = state_i.epoch;
    state_value.drained         = state_i.drained;
    state_value.throttle        = state_i.throttle;
    state_value.ni_epoch        = ni_epoch_i;
    state_value.throttle_active = ni_throttle_active_i;
    state_value.temp            = temp_i;
  end

  always_comb begin
    ctrl_status_value             = '0;
    ctrl_status_value.mode        = ctrl_status_i.state.mode;
    ctrl_status_value.lth         = ctrl_status_i.state.lth;
    ctrl_status_value.epoch       = ctrl_status_i.state.epoch;
    ctrl_status_value.drained     = ctrl_status_i.state.drained;
    ctrl_status_value.throttle    = ctrl_status_i.state.throttle;
    ctrl_status_value.change_held = ctrl_status_i.change_held;
    ctrl_status_value.drain_stall = ctrl_status_i.drain_stall;
    ctrl_status_value.last_max    = ctrl_status_i.last_max;
  end

  always_comb begin
    thresh_value     = '0;
    thresh_value.t_l = cfg_q.t_l;
    thresh_value.t_s = cfg_q.t_s;
  end

  assign thresh_write = sw_thresh_reg_t'(pwdata_i);

  always_comb begin
    read_value = '0;
    read_only  = 1'b0;
    refused    = 1'b0;
    unique case (reg_sel)
      REG_ID: begin
        read_value = {ID_MAGIC, ID_VERSION, 8'h00};
        read_only  = 1'b1;
      end
      REG_NODE: begin
        read_value = node_value;
        read_only  = 1'b1;
      end
      REG_STATE: begin
        read_value = state_value;
        read_only  = 1'b1;
      end
      REG_IRQ_STATUS: begin
        read_value = APB_DATA_W'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        read_value = APB_DATA_W'(irq_enable_q);
      end
      REG_ERR_RUNT: begin
        read_value = APB_DATA_W'(err_runt_q);
        read_only  = 1'b1;
      end
      REG_ERR_LONG: begin
        read_value = APB_DATA_W'(err_long_q);
        read_only  = 1'b1;
      end
      REG_ERR_DEST: begin
        read_value = APB_DATA_W'(err_dest_q);
        read_only  = 1'b1;
      end
      REG_THRESH: begin
        read_value = thresh_value;
        refused    = (thresh_write.t_s >= thresh_write.t_l);
      end
      REG_SAMPLE_PERIOD: begin
        read_value = APB_DATA_W'(cfg_q.sample_period);
        refused    = (pwdata_i[SAMPLE_PERIOD_W-1:0] == '0);
      end
      REG_THROTTLE_FLOOR: begin
        read_value = APB_DATA_W'(cfg_q.floor);
        refused    = (pwdata_i[FLOOR_W-1:0] == '0);
      end
      REG_CTRL: begin
        read_value = APB_DATA_W'(cfg_q.enable);
      end
      REG_CTRL_STATUS: begin
        read_value = ctrl_status_value;
        read_only  = 1'b1;
      end
      REG_STATE_CHANGES: begin
        read_value = ctrl_status_i.state_changes;
        read_only  = 1'b1;
      end
      REG_DRAIN_CYCLES: begin
        read_value = ctrl_status_i.drain_cycles;
        read_only  = 1'b1;
      end
      REG_TEMP_MAX: begin
        read_value = APB_DATA_W'(ctrl_status_i.temp_max);
        read_only  = 1'b1;
      end
      default: begin
        read_value = '0;
      end
    endcase

    // Controller window reads as zero and ignores writes off an active controller
    if (reg_sel >= REG_THRESH && !ctrl_active) begin
      read_value = '0;
      read_only  = 1'b0;
      refused    = 1'b0;
    end
  end

  always_comb begin
    prdata_d  = '0;
    pslverr_d = 1'b0;
    if (setup) begin
      if (!in_map) begin
        pslverr_d = 1'b1;
      end else if (pwrite_i) begin
        pslverr_d = read_only || refused || (pstrb_i != STRB_W'('1));
      end else begin
        prdata_d = read_value;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  logic write;
  logic ctrl_write;

  // The error flag of the setup phase blocks the write. An access phase that
  // no setup phase preceded completes with PSLVERR low and PRDATA zero and
  // writes nothing, because both outputs come from flops loaded in the setup
  // phase and the block cannot flag it without a path from PENABLE.
  assign write      = access && pwrite_i && setup_seen_q && !pslverr_q;
  assign ctrl_write = write && ctrl_active;

  // --------------------------------------------------------------------------
  // Interrupt status and enable
  // --------------------------------------------------------------------------
  logic [IRQ_COUNT-1:0] irq_event;
  logic [IRQ_COUNT-1:0] irq_clear;

  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_RUNT]        = ni_err_runt_i;
    irq_event[IRQ_LONG]        = ni_err_long_i;
    irq_event[IRQ_DEST]        = ni_err_dest_i;
    irq_event[IRQ_THROTTLE]    = THERMAL_EN && state_i.throttle && !throttle_seen_q;
    irq_event[IRQ_DRAIN_STALL] = ctrl_active && ctrl_drain_stall_i;
  end

  // Set wins over a clear of the same bit
  assign irq_clear = (write && reg_sel == REG_IRQ_STATUS) ? pwdata_i[IRQ_COUNT-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (write && reg_sel == REG_IRQ_ENABLE) ? pwdata_i[IRQ_COUNT-1:0] : irq_enable_q;
  assign irq_d = |(irq_status_d & irq_enable_d);

  // --------------------------------------------------------------------------
  // Flops
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_q           <= 1'b0;
      throttle_seen_q <= 1'b0;
      setup_seen_q    <= 1'b0;
      prdata_q        <= '0;
      pslverr_q       <= 1'b0;
    end else begin
      irq_status_q    <= irq_status_d;
      irq_enable_q    <= irq_enable_d;
      irq_q           <= irq_d;
      throttle_seen_q <= state_i.throttle;
      setup_seen_q    <= setup;
      prdata_q        <= prdata_d;
      pslverr_q       <= pslverr_d;
    end
  end

  // --------------------------------------------------------------------------
  // Error counters, saturating
  // --------------------------------------------------------------------------
  localparam logic [ERR_COUNT_W-1:0] ERR_COUNT_MAX = '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_runt_q <= '0;
      err_long_q <= '0;
      err_dest_q <= '0;
    end else begin
      if (ni_err_runt_i && (err_runt_q != ERR_COUNT_MAX)) begin
        err_runt_q <= err_runt_q + ERR_COUNT_W'(1);
      end
      if (ni_err_long_i && (err_long_q != ERR_COUNT_MAX)) begin
        err_long_q <= err_long_q + ERR_COUNT_W'(1);
      end
      if (ni_err_dest_i && (err_dest_q != ERR_COUNT_MAX)) begin
        err_dest_q <= err_dest_q + ERR_COUNT_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Controller configuration
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CTRL_CFG_RESET;
    end else if (ctrl_write) begin
      unique case (reg_sel)
        REG_THRESH: begin
          cfg_q.t_l <= thresh_write.t_l;
          cfg_q.t_s <= thresh_write.t_s;
        end
        REG_SAMPLE_PERIOD: begin
          cfg_q.sample_period <= pwdata_i[SAMPLE_PERIOD_W-1:0];
        end
        REG_THROTTLE_FLOOR: begin
          cfg_q.floor <= pwdata_i[FLOOR_W-1:0];
        end
        REG_CTRL: begin
          cfg_q.enable <= pwdata_i[0];
        end
        default: begin
        end
      endcase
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
  assign cfg_o     = cfg_q;
  assign irq_o     = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    pprot_i,
    paddr_i[1:0],
    state_i.t_l,
    state_i.floor,
    ctrl_status_i.state.t_l,
    ctrl_status_i.state.floor,
    thresh_write.reserved,
    thresh_write.reserved_low
  };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSUME(m_apb_access_follows_setup, psel_i && !penable_i |=> psel_i && penable_i)
  `SW_ASSUME(m_apb_stable, psel_i && !penable_i |=> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `SW_ASSUME(m_apb_known, !$isunknown({psel_i, penable_i}))

  `SW_ASSERT(a_irq_level, irq_o == |(irq_status_q & irq_enable_q))
  `SW_ASSERT(a_pslverr_in_access, pslverr_o |-> psel_i && penable_i)
  `SW_ASSERT(a_lone_access_quiet, access && !setup_seen_q |-> !pslverr_o && prdata_o == '0)
  `SW_ASSERT(a_lone_access_no_write, access && !setup_seen_q |=> $stable({cfg_q, irq_enable_q}))
  `SW_ASSERT(a_pready_in_reset, !rst_ni |=> !pready_o, clk_i, 1'b1)
  `SW_ASSERT(a_pready_first_cycle, rst_ni && !$past(rst_ni) |-> !pready_o, clk_i, 1'b1)
  `SW_ASSERT(a_pready_after_first, rst_ni && $past(rst_ni) |-> pready_o, clk_i, 1'b1)
  `SW_ASSERT_KNOWN(a_pready_known, pready_o)
  `SW_ASSERT(a_thresholds_ordered, cfg_q.t_s < cfg_q.t_l)
  `SW_ASSERT(a_period_nonzero, cfg_q.sample_period != '0)
  `SW_ASSERT(a_floor_nonzero, cfg_q.floor != '0)
  `SW_ASSERT(a_cfg_fixed_off_root, !ctrl_active |-> (cfg_q == CTRL_CFG_RESET))
  `SW_ASSERT(a_err_runt_saturates, $past(err_runt_q)
                                   == ERR_COUNT_MAX |-> err_runt_q == ERR_COUNT_MAX)
  `SW_ASSERT(a_irq_event_sets, irq_event[IRQ_THROTTLE] |=> irq_status_q[IRQ_THROTTLE])
  `SW_ASSERT(a_refused_no_effect, access && pslverr_o |=> $stable(cfg_q) && $stable(irq_enable_q))
  `SW_ASSERT_KNOWN(a_apb_outputs_known, {prdata_o, pslverr_o, irq_o})

  `SW_COVER(c_refused_thresh, access && pslverr_o && reg_sel == REG_THRESH)
  `SW_COVER(c_w1c_meets_event, |(irq_clear & irq_event))

endmodule
