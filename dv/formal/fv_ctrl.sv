// ============================================================================
// fv_ctrl.sv : regulation controller state table proof harness
// ============================================================================

module fv_ctrl
  import sw_pkg::*;
#(
    parameter int unsigned MX = 2,
    parameter int unsigned MY = 2,
    parameter int unsigned MZ = 4
) (
    input logic                             clk_i,
    input logic                             is_root_i,
    input sw_ctrl_cfg_t                     cfg_i,
    input logic            [NUM_EPOCHS-1:0] root_idle_i,
    input logic            [    TEMP_W-1:0] root_temp_i
);

  localparam logic [LTH_W-1:0] LTH_NONE = LTH_W'(MZ);
  localparam logic [LTH_W-1:0] LTH_TOP = LTH_W'(MZ - 1);
  localparam sw_state_word_t RESET_WORD = reset_state_word(MZ);
  localparam logic [SAMPLE_PERIOD_W-1:0] FIRST_COUNT = CTRL_CFG_RESET.sample_period - 1'b1;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // --------------------------------------------------------------------------
  // Controller
  // --------------------------------------------------------------------------
  sw_state_word_t  state;
  sw_ctrl_status_t status;
  logic            drain_stall;

  sw_ctrl #(
      .MX(MX),
      .MY(MY),
      .MZ(MZ)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_root_i    (is_root_i),
      .cfg_i        (cfg_i),
      .root_idle_i  (root_idle_i),
      .root_temp_i  (root_temp_i),
      .state_o      (state),
      .status_o     (status),
      .drain_stall_o(drain_stall)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The register block keeps T_S below T_L and a nonzero period and floor.
  // The root strap is fixed, and idle flags and temperature are free.
  logic is_root_q;

  always_ff @(posedge clk_i) is_root_q <= is_root_i;

  always_comb begin
    assume (cfg_i.t_s < cfg_i.t_l);
    assume (cfg_i.sample_period != '0);
    assume (cfg_i.floor != '0);
    if (rst_ni) begin
      assume (is_root_i == is_root_q);
    end
  end

  // --------------------------------------------------------------------------
  // Sample timer
  // --------------------------------------------------------------------------
  logic [SAMPLE_PERIOD_W-1:0] count_q;
  logic                       sample;

  assign sample = is_root_i && cfg_i.enable && (count_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= FIRST_COUNT;
    end else if (!is_root_i || !cfg_i.enable || (count_q == '0)) begin
      count_q <= cfg_i.sample_period - 1'b1;
    end else begin
      count_q <= count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Held change
  // --------------------------------------------------------------------------
  sw_route_state_t current;
  logic            held_valid_q;
  sw_route_state_t held_q;
  logic            held_apply;
  logic            unconfirmed;

  assign current     = '{mode: state.mode, lth: state.lth};
  assign held_apply  = state.drained && held_valid_q && (held_q != current);
  assign unconfirmed = !state.drained || held_apply;

  // --------------------------------------------------------------------------
  // Table of the regulation state machine
  // --------------------------------------------------------------------------
  // A held change applied in this cycle is the last applied state for a
  // sample of the same cycle.
  sw_route_state_t base;
  sw_route_state_t hot_target;
  sw_route_state_t cold_target;
  logic            hot_moves;
  logic            cold_moves;
  logic            hot;
  logic            cold;
  logic            hold;

  assign base = held_apply ? held_q : current;
  assign hot  = root_temp_i > cfg_i.t_l;
  assign cold = !hot && (root_temp_i < cfg_i.t_s);

  always_comb begin
    hot_moves   = 1'b1;
    hot_target  = base;
    cold_moves  = 1'b1;
    cold_target = base;
    if (base.mode == MODE_TRB) begin
      hot_target = '{mode: MODE_THB, lth: LTH_TOP};
      cold_moves = 1'b0;
    end else begin
      if (base.lth == '0) begin
        hot_moves = 1'b0;
      end else begin
        hot_target.lth = base.lth - 1'b1;
      end
      if (base.lth == LTH_NONE) begin
        cold_target.mode = MODE_TRB;
      end else begin
        cold_target.lth = LTH_NONE;
      end
    end
  end

  assign hold = sample && cold && cold_moves && unconfirmed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (hold) begin
      held_valid_q <= 1'b1;
      held_q       <= cold_target;
    end else if (state.drained) begin
      held_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Expected next state word
  // --------------------------------------------------------------------------
  sw_state_word_t expect_d;
  sw_state_word_t expect_q;
  logic           stall_d;
  logic           stall_q;
  logic           flip;
  logic           checking_q;

  always_comb begin
    expect_d = state;
    flip     = 1'b0;

    if (held_apply) begin
      flip          = 1'b1;
      expect_d.mode = held_q.mode;
      expect_d.lth  = held_q.lth;
    end else if (sample && hot && hot_moves && !unconfirmed) begin
      flip          = 1'b1;
      expect_d.mode = hot_target.mode;
      expect_d.lth  = hot_target.lth;
    end else if (sample && cold && cold_moves && !unconfirmed) begin
      flip          = 1'b1;
      expect_d.mode = cold_target.mode;
      expect_d.lth  = cold_target.lth;
    end

    if (flip) begin
      expect_d.epoch   = !state.epoch;
      expect_d.drained = 1'b0;
    end else if (!state.drained && root_idle_i[!state.epoch]) begin
      expect_d.drained = 1'b1;
    end

    if (sample && hot && (unconfirmed || !hot_moves)) begin
      expect_d.throttle = 1'b1;
    end else if (sample && cold) begin
      expect_d.throttle = 1'b0;
    end

    expect_d.t_l   = cfg_i.t_l;
    expect_d.floor = cfg_i.floor;

    if (!is_root_i) begin
      expect_d = RESET_WORD;
    end
  end

  assign stall_d = sample && hot && unconfirmed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
      expect_q   <= expect_d;
      stall_q    <= stall_d;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  sw_state_word_t past_q;

  always_ff @(posedge clk_i) past_q <= state;

  always_comb begin
    if (rst_ni) begin
      if (!checking_q) begin
        assert (state == RESET_WORD);
      end else begin
        // Next word and stall pulse per the table
        assert (state == expect_q);
        assert (drain_stall == stall_q);

        // At most one unconfirmed change
        if (state.epoch != past_q.epoch) begin
          assert (past_q.drained);
          assert (!state.drained);
        end
      end
      assert (status.change_held == held_valid_q);
      assert (state.lth <= LTH_NONE);
      assert ((state.mode != MODE_TRB) || (state.lth == LTH_NONE));
    end
  end

  // Internal state agrees with the model, for the induction only
  always_comb begin
    if (rst_ni) begin
      assert (dut.sample_count_q == count_q);
      assert (dut.held_valid_q == held_valid_q);
      if (held_valid_q) begin
        assert (dut.held_q == held_q);
        assert (held_q.lth <= LTH_NONE);
        assert ((held_q.mode != MODE_TRB) || (held_q.lth == LTH_NONE));
      end
      if (!is_root_i) begin
        assert (state == RESET_WORD && !held_valid_q);
      end
    end
  end

endmodule
