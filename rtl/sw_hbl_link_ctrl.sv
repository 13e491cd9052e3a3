// ============================================================================
// sw_hbl_link_ctrl.sv : link training, retries and retrain triggers
// ============================================================================

`include "sw_assert.svh"

module sw_hbl_link_ctrl
  import sw_pkg::*;
  import sw_hbl_pkg::*;
#(
    // Cycles from the last pattern cycle in the lane register to rx_done
    parameter int unsigned RX_DONE_LATENCY = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  sw_hbl_cfg_t                          cfg_i,
    input  logic                                 retrain_req_i,
    // Error window
    input  logic                                 frame_i,
    input  logic                                 crc_error_i,
    input  logic                                 sb_mismatch_i,
    // Data path
    output sw_hbl_tx_mode_e                      tx_mode_o,
    output logic                                 active_o,
    output logic                                 resume_o,
    output logic                                 counting_o,
    // Lane test
    output logic               [TRAIN_LEN_W-1:0] train_len_o,
    output logic                                 pattern_tx_start_o,
    output logic                                 pattern_rx_start_o,
    input  logic                                 pattern_rx_done_i,
    input  sw_hbl_map_t                          rx_map_i,
    input  logic                                 rx_map_ok_i,
    // Lane map
    output sw_hbl_map_t                          tx_map_o,
    output logic                                 tx_load_o,
    output sw_hbl_map_t                          rx_map_o,
    output logic                                 rx_load_o,
    // Management channel
    output sw_hbl_msg_t                          msg_o,
    output logic                                 send_o,
    input  logic                                 copy_end_i,
    input  logic                                 msg_valid_i,
    input  sw_hbl_msg_t                          msg_i,
    // Status and events
    output sw_hbl_link_state_e                   state_o,
    output logic               [  ATTEMPT_W-1:0] attempt_o,
    output logic               [           15:0] train_cycles_o,
    output logic                                 retrain_o,
    output logic                                 train_fail_o,
    output logic                                 link_down_o,
    output logic                                 map_changed_o
);

  localparam int unsigned LEAD_W = $clog2(MSG_SHORT_LEN + PATTERN_LEAD + 1);
  localparam int unsigned RX_COUNT_W = TRAIN_LEN_W + 1;
  localparam int unsigned RUN_LIMIT = 32;
  localparam int unsigned RUN_W = $clog2(RUN_LIMIT + 1);
  localparam int unsigned TIMER_W = TRAIN_LEN_W + 1;
  localparam logic [ATTEMPT_W-1:0] ATTEMPT_HALF = ATTEMPT_W'(2 ** (ATTEMPT_W - 1));

  // Least step time-out in use: the pattern step lasts up to TRAIN_LEN + 110
  // cycles and the map and ready steps up to 519 without errors
  localparam int unsigned PATTERN_STEP_MARGIN = 120;
  localparam int unsigned STEP_TIMEOUT_MIN = 530;

  // The peer's pattern is in the lane register PATTERN_LEAD + 1 cycles after
  // the last bit of its TRAIN was on the lanes, which the management channel
  // reports three cycles after that bit.
  localparam logic [LEAD_W-1:0] RX_LEAD = LEAD_W'(PATTERN_LEAD - 3);
  localparam logic [LEAD_W-1:0] TX_LEAD = LEAD_W'(MSG_SHORT_LEN + PATTERN_LEAD);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  sw_hbl_link_state_e state_q, state_d;
  logic [ATTEMPT_W-1:0] attempt_q, attempt_d;
  logic [RETRIES_W-1:0] retries_q, retries_d;
  sw_hbl_msg_kind_e kind_q, kind_d;
  logic send_q, send_d;
  logic [ATTEMPT_W-1:0] msg_attempt_q;

  // Own pattern
  logic [LEAD_W-1:0] lead_q, lead_d;
  sw_hbl_tx_mode_e tx_mode_q, tx_mode_d;
  logic [TRAIN_LEN_W-1:0] tx_count_q, tx_count_d;
  logic tx_start_q, tx_start_d;

  // Peer's pattern
  logic aligned_q, aligned_d;
  logic [LEAD_W-1:0] rx_lead_q, rx_lead_d;
  logic rx_start_q, rx_start_d;
  logic rx_wait_q, rx_wait_d;
  logic [RX_COUNT_W-1:0] rx_count_q, rx_count_d;

  // Maps
  sw_hbl_map_t rx_map_q, rx_map_d;
  sw_hbl_map_t peer_map_q, peer_map_d;
  logic has_tx_q, has_tx_d;
  logic peer_ready_q, peer_ready_d;
  sw_hbl_map_t tx_used_q, tx_used_d;
  sw_hbl_map_t rx_used_q, rx_used_d;
  logic tx_load_q, tx_load_d;
  logic rx_load_q, rx_load_d;
  logic loaded_q, loaded_d;
  logic changed_q, changed_d;

  // Step timer and training length
  logic [TRAIN_LEN_W-1:0] train_len_q, train_len_d;
  logic [TIMER_W-1:0] step_limit_q, step_limit_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [15:0] train_count_q, train_count_d;
  logic [15:0] train_cycles_q, train_cycles_d;
  logic resume_q, resume_d;

  // Error window. The receiver's checks arrive late in their cycle, so they
  // are registered before they are counted. Errors count only once a good
  // frame has been taken in this activation, since a peer that is not yet
  // active, or has left active, sends no frames at all.
  logic frame_q;
  logic good_q;
  logic error_q;
  logic receiving_q, receiving_d;
  logic [WINDOW_W-1:0] win_frames_q, win_frames_d;
  logic [WINDOW_W-1:0] win_errors_q, win_errors_d;
  logic [RUN_W-1:0] run_q, run_d;
  logic trigger_q, trigger_d;

  // Set out of reset and by a request that starts a training, cleared on
  // becoming active and on giving up. A down half with the flag rejoins the
  // peer's newer attempt, so requests on the two halves need not meet.
  logic rejoin_q, rejoin_d;

  // Events
  logic retrain_q, retrain_d;
  logic fail_event_q, fail_event_d;
  logic down_event_q, down_event_d;
  logic changed_event_q, changed_event_d;

  // --------------------------------------------------------------------------
  // Attempt numbers
  // --------------------------------------------------------------------------
  // One attempt is newer than another when it is less than half the modulus
  // ahead of it. Exactly half the modulus apart, the larger number is newer,
  // so that two halves whose numbers drifted that far apart still agree
  // which attempt is newer instead of ignoring each other.
  logic [ATTEMPT_W-1:0] attempt_ahead;
  logic                 msg_ahead;
  logic                 msg_wins_tie;
  logic                 msg_newer;
  logic                 msg_older;
  logic                 msg_same;

  assign attempt_ahead = msg_i.attempt - attempt_q;
  assign msg_ahead     = (attempt_ahead != '0) && !attempt_ahead[ATTEMPT_W-1];
  assign msg_wins_tie  = (attempt_ahead == ATTEMPT_HALF) && (msg_i.attempt > attempt_q);
  assign msg_newer     = msg_valid_i && (msg_ahead || msg_wins_tie);
  assign msg_older     = msg_valid_i && (attempt_ahead != '0) && !msg_ahead && !msg_wins_tie;
  assign msg_same      = msg_valid_i && (attempt_ahead == '0);

  // A down half with the rejoin flag leaves down on this message. Without a
  // retry to spend it only notes a kind other than TRAIN, as it would
  // otherwise give up while already down.
  logic rejoin_newer;
  assign rejoin_newer = (state_q == LINK_DOWN) && rejoin_q && msg_newer
                      && ((msg_i.kind == MSG_TRAIN)
                          || ((msg_i.kind != MSG_DOWN) && (cfg_i.train_retries != '0)));

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  logic                   training;
  logic                   timed_out;
  logic                   waiting_frame;
  logic                   frame_timed_out;
  logic                   window_done;
  logic                   error;
  logic                   frame;
  logic [TRAIN_LEN_W-1:0] train_len;
  logic [    TIMER_W-1:0] step_floor;

  // Decisions of this cycle
  logic                   go_start;
  logic                   request_start;
  logic [  ATTEMPT_W-1:0] start_attempt;
  logic                   start_aligned;
  logic                   new_training;
  logic                   go_fail;
  logic [  ATTEMPT_W-1:0] fail_attempt;
  logic                   go_down;
  logic [  ATTEMPT_W-1:0] down_attempt;
  logic                   go_map;
  logic                   go_ready;
  logic                   go_active;
  logic                   stepped;

  assign training = state_q inside {LINK_PATTERN, LINK_MAP, LINK_READY};
  assign timed_out = training && (timer_q + 1'b1 >= step_limit_q);

  // An active half that has taken no good frame yet times out like a step
  assign waiting_frame = (state_q == LINK_ACTIVE) && !receiving_q && !good_q;
  assign frame_timed_out = waiting_frame && (timer_q + 1'b1 >= step_limit_q);
  assign window_done = rx_wait_q && (rx_count_q == '0) && pattern_rx_done_i;
  assign error = error_q;
  assign frame = frame_q;
  assign train_len = (cfg_i.train_len == '0) ? TRAIN_LEN_W'(1) : cfg_i.train_len;

  // TRAIN_LEN is taken at the start of every attempt, so that a write during
  // a training cannot move the end of a window that runs. The step time-out
  // never drops below what a training without errors needs.
  assign step_floor = (TIMER_W'(train_len_q) + TIMER_W'(PATTERN_STEP_MARGIN) > TIMER_W'(STEP_TIMEOUT_MIN))
                    ? TIMER_W'(train_len_q) + TIMER_W'(PATTERN_STEP_MARGIN) : TIMER_W'(STEP_TIMEOUT_MIN);
  assign step_limit_d = (TIMER_W'(cfg_i.step_timeout) > step_floor) ? TIMER_W'(cfg_i.step_timeout)
                                                                     : step_floor;

  always_comb begin
    state_d         = state_q;
    attempt_d       = attempt_q;
    retries_d       = retries_q;
    kind_d          = kind_q;
    send_d          = 1'b0;
    lead_d          = lead_q;
    tx_mode_d       = tx_mode_q;
    tx_count_d      = tx_count_q;
    tx_start_d      = 1'b0;
    aligned_d       = aligned_q;
    rx_lead_d       = rx_lead_q;
    rx_start_d      = 1'b0;
    rx_wait_d       = rx_wait_q;
    rx_count_d      = rx_count_q;
    rx_map_d        = rx_map_q;
    peer_map_d      = peer_map_q;
    has_tx_d        = has_tx_q;
    peer_ready_d    = peer_ready_q;
    tx_used_d       = tx_used_q;
    rx_used_d       = rx_used_q;
    tx_load_d       = 1'b0;
    rx_load_d       = 1'b0;
    loaded_d        = loaded_q;
    changed_d       = changed_q;
    timer_d         = timer_q;
    train_len_d     = train_len_q;
    train_count_d   = train_count_q;
    train_cycles_d  = train_cycles_q;
    resume_d        = 1'b0;
    win_frames_d    = win_frames_q;
    win_errors_d    = win_errors_q;
    run_d           = run_q;
    receiving_d     = (state_q == LINK_ACTIVE) && (receiving_q || good_q);
    trigger_d       = 1'b0;
    rejoin_d        = rejoin_q;
    retrain_d       = 1'b0;
    fail_event_d    = 1'b0;
    down_event_d    = 1'b0;
    changed_event_d = 1'b0;

    go_start        = 1'b0;
    request_start   = 1'b0;
    start_attempt   = attempt_q + 1'b1;
    start_aligned   = 1'b0;
    new_training    = 1'b0;
    go_fail         = 1'b0;
    fail_attempt    = attempt_q;
    go_down         = 1'b0;
    down_attempt    = attempt_q;
    go_map          = 1'b0;
    go_ready        = 1'b0;
    go_active       = 1'b0;
    stepped         = 1'b0;

    // ------------------------------------------------------------------------
    // Counters of the current step
    // ------------------------------------------------------------------------
    // Announcement, then own pattern
    if (lead_q != '0) begin
      lead_d = lead_q - 1'b1;
      if (lead_q == LEAD_W'(PATTERN_LEAD + 1) && state_q == LINK_PATTERN) begin
        kind_d = MSG_PATTERN;
        send_d = 1'b1;
      end
      if (lead_q == LEAD_W'(1)) begin
        tx_start_d = 1'b1;
        tx_mode_d  = TX_PATTERN;
        tx_count_d = train_len_q;
      end
    end
    if (tx_mode_q == TX_PATTERN) begin
      tx_count_d = tx_count_q - 1'b1;
      if (tx_count_q == TRAIN_LEN_W'(1)) begin
        tx_mode_d = TX_IDLE;
      end
    end

    // Peer's pattern window
    if (rx_lead_q != '0) begin
      rx_lead_d = rx_lead_q - 1'b1;
      if (rx_lead_q == LEAD_W'(1)) begin
        rx_start_d = 1'b1;
        rx_wait_d  = 1'b1;
        rx_count_d = RX_COUNT_W'(train_len_q) - 1'b1 + RX_COUNT_W'(RX_DONE_LATENCY);
      end
    end
    if (rx_wait_q && rx_count_q != '0) begin
      rx_count_d = rx_count_q - 1'b1;
    end

    if ((training || waiting_frame) && timer_q != '1) begin
      timer_d = timer_q + 1'b1;
    end
    if (training && train_count_q != '1) begin
      train_count_d = train_count_q + 1'b1;
    end

    // ------------------------------------------------------------------------
    // Error window
    // ------------------------------------------------------------------------
    if (state_q == LINK_ACTIVE && receiving_q) begin
      if (frame) begin
        win_frames_d = win_frames_q + 1'b1;
      end
      if (error) begin
        win_errors_d = win_errors_q + 1'b1;
        run_d        = (run_q == RUN_W'(RUN_LIMIT)) ? run_q : run_q + 1'b1;
      end else if (frame) begin
        run_d = '0;
      end
      trigger_d = error && (((cfg_i.err_threshold != '0)
                            && (32'(win_errors_q) + 1 >= 32'(cfg_i.err_threshold)))
                            || (32'(run_q) + 1 >= RUN_LIMIT));
      if (frame && (32'(win_frames_q) + 1 >= 32'(cfg_i.err_window))) begin
        win_frames_d = '0;
        win_errors_d = '0;
      end
    end else if (state_q != LINK_ACTIVE) begin
      win_frames_d = '0;
      win_errors_d = '0;
      run_d        = '0;
    end

    // ------------------------------------------------------------------------
    // Steps
    // ------------------------------------------------------------------------
    unique case (state_q)
      LINK_RESET: begin
        go_start      = 1'b1;
        start_attempt = '0;
        new_training  = 1'b1;
      end

      // A down half notes every newer attempt number and announces it at
      // once in a new DOWN copy, so a peer training in that attempt goes
      // down too. It leaves down on its own request, which starts the
      // attempt after the newest seen. With the rejoin flag it takes a newer
      // message other than DOWN as a training half does, because the
      // peer's single TRAIN may have been lost.
      LINK_DOWN: begin
        if (msg_newer) begin
          attempt_d     = msg_i.attempt;
          start_attempt = msg_i.attempt + 1'b1;
          kind_d        = MSG_DOWN;
          send_d        = 1'b1;
        end
        if (retrain_req_i) begin
          go_start      = 1'b1;
          request_start = 1'b1;
          new_training  = 1'b1;
        end else if (rejoin_newer) begin
          new_training = 1'b1;
          if (msg_i.kind == MSG_TRAIN) begin
            go_start      = 1'b1;
            start_attempt = msg_i.attempt;
            start_aligned = 1'b1;
          end else begin
            go_fail      = 1'b1;
            fail_attempt = msg_i.attempt;
          end
        end
      end

      default: begin
        // A half with the rejoin flag answers a newer DOWN with the attempt
        // after it, because the peer may have been asked to train as well and
        // be down only until it reads this half's TRAIN
        if (msg_newer && msg_i.kind == MSG_DOWN && rejoin_q) begin
          go_start      = 1'b1;
          start_attempt = msg_i.attempt + 1'b1;
        end else if (msg_valid_i && !msg_older && msg_i.kind == MSG_DOWN) begin
          go_down      = 1'b1;
          down_attempt = msg_i.attempt;
        end else if (msg_newer) begin
          // Join the peer's attempt. Without its announcement the peer's
          // pattern cannot be checked, so the step fails at once.
          new_training = (state_q == LINK_ACTIVE);
          retrain_d    = (state_q == LINK_ACTIVE);
          if (msg_i.kind == MSG_TRAIN) begin
            go_start      = 1'b1;
            start_attempt = msg_i.attempt;
            start_aligned = 1'b1;
          end else begin
            go_fail      = 1'b1;
            fail_attempt = msg_i.attempt;
          end
        end else if (state_q == LINK_ACTIVE) begin
          // The first good frame proves the peer active, so it can no longer
          // time out in its ready step, and the retries restart. Without one
          // the half fails a step and keeps its count.
          if (retrain_req_i || trigger_q) begin
            go_start      = 1'b1;
            request_start = retrain_req_i;
            new_training  = 1'b1;
            retries_d     = '0;
            retrain_d     = 1'b1;
          end else if (frame_timed_out) begin
            go_fail      = 1'b1;
            new_training = 1'b1;
          end else if (good_q && !receiving_q) begin
            retries_d = '0;
          end
        end else begin
          // Messages of this attempt
          if (msg_same) begin
            unique case (msg_i.kind)
              MSG_TRAIN: begin
                if (state_q == LINK_PATTERN && !aligned_q) begin
                  aligned_d = 1'b1;
                  rx_lead_d = RX_LEAD;
                end
              end
              MSG_PATTERN: begin
                if (state_q == LINK_PATTERN && !aligned_q) begin
                  go_fail = 1'b1;
                end
              end
              MSG_MAP, MSG_READY, MSG_ACTIVE: begin
                if (state_q inside {LINK_PATTERN, LINK_MAP}) begin
                  peer_map_d = msg_i.map;
                  has_tx_d   = 1'b1;
                end
                if (state_q == LINK_MAP) begin
                  go_ready     = 1'b1;
                  peer_ready_d = (msg_i.kind != MSG_MAP);
                end
                if (state_q == LINK_READY && msg_i.kind != MSG_MAP) begin
                  go_active = 1'b1;
                end
              end
              default: ;
            endcase
          end

          // Window over: the map of the incoming direction
          if (!go_fail && state_q == LINK_PATTERN && window_done) begin
            if (!rx_map_ok_i) begin
              go_fail = 1'b1;
            end else begin
              rx_map_d = rx_map_i;
              if (has_tx_d) begin
                go_ready = 1'b1;
              end else begin
                go_map = 1'b1;
              end
            end
          end

          // The peer's ready came with its map
          if (state_q == LINK_READY && peer_ready_q) begin
            go_active = 1'b1;
          end

          stepped = go_fail || go_map || go_ready || go_active;
          if (!stepped && timed_out) begin
            go_fail = 1'b1;
          end
        end
      end
    endcase

    // ------------------------------------------------------------------------
    // Failed step: next attempt, or down once the retries are used up
    // ------------------------------------------------------------------------
    if (go_fail) begin
      fail_event_d = 1'b1;
      if (retries_q >= cfg_i.train_retries) begin
        go_down      = 1'b1;
        down_attempt = fail_attempt;
        rejoin_d     = 1'b0;
      end else begin
        retries_d     = retries_q + 1'b1;
        go_start      = 1'b1;
        start_attempt = fail_attempt + 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Step entries
    // ------------------------------------------------------------------------
    if (go_map) begin
      state_d = LINK_MAP;
      kind_d  = MSG_MAP;
      send_d  = 1'b1;
      timer_d = '0;
    end

    if (go_ready) begin
      state_d   = LINK_READY;
      kind_d    = MSG_READY;
      send_d    = 1'b1;
      timer_d   = '0;
      tx_used_d = peer_map_d;
      rx_used_d = rx_map_d;
      tx_load_d = 1'b1;
      rx_load_d = 1'b1;
      loaded_d  = 1'b1;
      changed_d = (peer_map_d != tx_used_q) || (rx_map_d != rx_used_q);
    end

    if (go_active) begin
      state_d         = LINK_ACTIVE;
      kind_d          = MSG_ACTIVE;
      send_d          = 1'b1;
      tx_mode_d       = TX_FRAMES;
      lead_d          = '0;
      rx_lead_d       = '0;
      rx_wait_d       = 1'b0;
      peer_ready_d    = 1'b0;
      resume_d        = 1'b1;
      timer_d         = '0;
      train_cycles_d  = (train_count_q == '1) ? train_count_q : train_count_q + 1'b1;
      changed_event_d = changed_q;
      rejoin_d        = 1'b0;
    end

    if (go_start) begin
      state_d      = LINK_PATTERN;
      attempt_d    = start_attempt;
      kind_d       = MSG_TRAIN;
      send_d       = 1'b1;
      lead_d       = TX_LEAD;
      tx_mode_d    = TX_IDLE;
      tx_count_d   = '0;
      aligned_d    = start_aligned;
      rx_lead_d    = start_aligned ? RX_LEAD : '0;
      rx_wait_d    = 1'b0;
      rx_count_d   = '0;
      has_tx_d     = 1'b0;
      peer_ready_d = 1'b0;
      loaded_d     = 1'b0;
      timer_d      = '0;
      receiving_d  = 1'b0;
      train_len_d  = train_len;
      if (new_training) begin
        train_count_d = 16'd1;
      end
      if (request_start) begin
        rejoin_d  = 1'b1;
        retries_d = '0;
      end
    end

    if (go_down) begin
      state_d      = LINK_DOWN;
      attempt_d    = down_attempt;
      retries_d    = '0;
      kind_d       = MSG_DOWN;
      send_d       = 1'b1;
      lead_d       = '0;
      tx_mode_d    = TX_IDLE;
      tx_count_d   = '0;
      aligned_d    = 1'b0;
      rx_lead_d    = '0;
      rx_wait_d    = 1'b0;
      has_tx_d     = 1'b0;
      peer_ready_d = 1'b0;
      loaded_d     = 1'b0;
      timer_d      = '0;
      receiving_d  = 1'b0;
      down_event_d = 1'b1;
      tx_start_d   = 1'b0;
      rx_start_d   = 1'b0;
    end

    if (go_start || go_down || window_done) begin
      rx_wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= LINK_RESET;
      attempt_q       <= '0;
      retries_q       <= '0;
      kind_q          <= MSG_NONE;
      msg_attempt_q   <= '0;
      send_q          <= 1'b0;
      lead_q          <= '0;
      tx_mode_q       <= TX_IDLE;
      tx_count_q      <= '0;
      tx_start_q      <= 1'b0;
      aligned_q       <= 1'b0;
      rx_lead_q       <= '0;
      rx_start_q      <= 1'b0;
      rx_wait_q       <= 1'b0;
      rx_count_q      <= '0;
      rx_map_q        <= '0;
      peer_map_q      <= '0;
      has_tx_q        <= 1'b0;
      peer_ready_q    <= 1'b0;
      tx_used_q       <= '0;
      rx_used_q       <= '0;
      tx_load_q       <= 1'b0;
      rx_load_q       <= 1'b0;
      loaded_q        <= 1'b0;
      changed_q       <= 1'b0;
      timer_q         <= '0;
      train_len_q     <= HBL_CFG_RESET.train_len;
      step_limit_q    <= TIMER_W'(HBL_CFG_RESET.step_timeout);
      train_count_q   <= '0;
      train_cycles_q  <= '0;
      resume_q        <= 1'b0;
      frame_q         <= 1'b0;
      good_q          <= 1'b0;
      error_q         <= 1'b0;
      receiving_q     <= 1'b0;
      win_frames_q    <= '0;
      win_errors_q    <= '0;
      run_q           <= '0;
      trigger_q       <= 1'b0;
      rejoin_q        <= 1'b1;
      retrain_q       <= 1'b0;
      fail_event_q    <= 1'b0;
      down_event_q    <= 1'b0;
      changed_event_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      attempt_q <= attempt_d;
      retries_q <= retries_d;
      kind_q    <= kind_d;
      if (send_d) begin
        msg_attempt_q <= attempt_d;
      end
      send_q          <= send_d;
      lead_q          <= lead_d;
      tx_mode_q       <= tx_mode_d;
      tx_count_q      <= tx_count_d;
      tx_start_q      <= tx_start_d;
      aligned_q       <= aligned_d;
      rx_lead_q       <= rx_lead_d;
      rx_start_q      <= rx_start_d;
      rx_wait_q       <= rx_wait_d;
      rx_count_q      <= rx_count_d;
      rx_map_q        <= rx_map_d;
      peer_map_q      <= peer_map_d;
      has_tx_q        <= has_tx_d;
      peer_ready_q    <= peer_ready_d;
      tx_used_q       <= tx_used_d;
      rx_used_q       <= rx_used_d;
      tx_load_q       <= tx_load_d;
      rx_load_q       <= rx_load_d;
      loaded_q        <= loaded_d;
      changed_q       <= changed_d;
      timer_q         <= timer_d;
      train_len_q     <= train_len_d;
      step_limit_q    <= step_limit_d;
      train_count_q   <= train_count_d;
      train_cycles_q  <= train_cycles_d;
      resume_q        <= resume_d;
      frame_q         <= frame_i && active_o;
      good_q          <= frame_i && !crc_error_i && active_o;
      error_q         <= (crc_error_i || sb_mismatch_i) && active_o;
      receiving_q     <= receiving_d;
      win_frames_q    <= win_frames_d;
      win_errors_q    <= win_errors_d;
      run_q           <= run_d;
      trigger_q       <= trigger_d;
      rejoin_q        <= rejoin_d;
      retrain_q       <= retrain_d;
      fail_event_q    <= fail_event_d;
      down_event_q    <= down_event_d;
      changed_event_q <= changed_event_d;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    msg_o         = '0;
    msg_o.kind    = kind_q;
    msg_o.attempt = msg_attempt_q;
    msg_o.map     = rx_map_q;
  end

  assign send_o             = send_q;
  assign tx_mode_o          = tx_mode_q;
  assign active_o           = (state_q == LINK_ACTIVE);
  assign resume_o           = resume_q;
  assign counting_o         = active_o && (receiving_q || good_q);
  assign train_len_o        = train_len_q;
  assign pattern_tx_start_o = tx_start_q;
  assign pattern_rx_start_o = rx_start_q;
  assign tx_map_o           = tx_used_q;
  assign rx_map_o           = rx_used_q;
  assign tx_load_o          = tx_load_q;
  assign rx_load_o          = rx_load_q;
  assign state_o            = state_q;
  assign attempt_o          = attempt_q;
  assign train_cycles_o     = train_cycles_q;
  assign retrain_o          = retrain_q;
  assign train_fail_o       = fail_event_q;
  assign link_down_o        = down_event_q;
  assign map_changed_o      = changed_event_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `SW_ASSERT(never_back_to_reset, state_q != LINK_RESET |=> state_q != LINK_RESET)
  // The reset is sampled as well, so that the edge at which a synchronizer
  // releases it starts no attempt while the state still reads reset
  `SW_ASSERT(reset_starts_training, state_q == LINK_RESET && rst_ni |=> state_q == LINK_PATTERN)
  `SW_ASSERT(
      pattern_steps,
      state_q == LINK_PATTERN |=> state_q inside {LINK_PATTERN, LINK_MAP, LINK_READY, LINK_DOWN})
  `SW_ASSERT(map_steps,
             state_q == LINK_MAP |=> state_q inside {LINK_MAP, LINK_READY, LINK_PATTERN, LINK_DOWN})
  `SW_ASSERT(
      ready_steps,
      state_q == LINK_READY |=> state_q inside {LINK_READY, LINK_ACTIVE, LINK_PATTERN, LINK_DOWN})
  `SW_ASSERT(active_steps,
             state_q == LINK_ACTIVE |=> state_q inside {LINK_ACTIVE, LINK_PATTERN, LINK_DOWN})
  `SW_ASSERT(down_steps, state_q == LINK_DOWN |=> state_q inside {LINK_DOWN, LINK_PATTERN})
  `SW_ASSERT(down_needs_request_or_rejoin,
             state_q == LINK_DOWN && !retrain_req_i && !rejoin_newer |=> state_q == LINK_DOWN)
  `SW_ASSERT(rejoin_without_train_fails,
             rejoin_newer && msg_i.kind != MSG_TRAIN && !retrain_req_i
             |=> train_fail_o && state_q == LINK_PATTERN)
  `SW_ASSERT(down_event_only_on_entry, link_down_o |-> $past(state_q) != LINK_DOWN)
  `SW_ASSERT(rejoin_clear_while_active, active_o |-> !rejoin_q)
  `SW_ASSERT(giving_up_clears_rejoin, train_fail_o && link_down_o |-> !rejoin_q)
  `SW_ASSERT(retrain_only_from_active, retrain_o |-> $past(state_q) == LINK_ACTIVE)
  `SW_ASSERT(newer_down_restarts_with_rejoin,
             training && rejoin_q && msg_newer && msg_i.kind == MSG_DOWN |=> state_q == LINK_PATTERN)
  `SW_ASSERT(active_with_both_maps, active_o |-> loaded_q && has_tx_q)
  `SW_ASSERT(ready_holds_maps, state_q == LINK_READY |-> loaded_q && has_tx_q)
  `SW_ASSERT(maps_loaded_before_frames, tx_load_o || rx_load_o |-> !active_o)
  `SW_ASSERT(frames_only_active, (tx_mode_o == TX_FRAMES) == active_o)
  `SW_ASSERT(pattern_only_training,
             tx_mode_o == TX_PATTERN |-> state_q inside {LINK_PATTERN, LINK_MAP, LINK_READY})
  `SW_ASSERT(pattern_start_sends_pattern, pattern_tx_start_o |-> tx_mode_o == TX_PATTERN)
  `SW_ASSERT(resume_on_first_active, resume_o == (active_o && !$past(active_o)))
  `SW_ASSERT(map_step_sends_map, state_q == LINK_MAP |-> msg_o.kind == MSG_MAP)
  `SW_ASSERT(ready_step_sends_ready, state_q == LINK_READY |-> msg_o.kind == MSG_READY)
  `SW_ASSERT(active_sends_active, state_q == LINK_ACTIVE |-> msg_o.kind == MSG_ACTIVE)
  `SW_ASSERT(down_sends_down, state_q == LINK_DOWN |-> msg_o.kind == MSG_DOWN)
  `SW_ASSERT(pattern_step_sends_pattern,
             state_q == LINK_PATTERN |-> msg_o.kind inside {MSG_TRAIN, MSG_PATTERN})
  `SW_ASSERT(announcement_is_one_copy,
             lead_q == LEAD_W'(PATTERN_LEAD) |-> copy_end_i && msg_o.kind == MSG_PATTERN && send_o)
  `SW_ASSERT(done_on_time_when_waiting,
             rx_wait_q && rx_count_q == '0 && state_q == LINK_PATTERN |-> pattern_rx_done_i)
  `SW_ASSERT(done_only_on_time, rx_wait_q && pattern_rx_done_i |-> rx_count_q == '0)
  `SW_ASSERT(message_names_attempt, state_q != LINK_DOWN |-> msg_attempt_q == attempt_q)
  `SW_ASSERT(down_clears_retries, state_q == LINK_DOWN |-> retries_q == '0)
  `SW_ASSERT(receiving_only_active, receiving_q |-> active_o)
  `SW_ASSERT(trigger_needs_good_frame, trigger_q && active_o |-> receiving_q)
  `SW_ASSERT(window_idle_before_good_frame,
             active_o && !receiving_q |-> win_frames_q == '0 && win_errors_q == '0 && run_q == '0)
  `SW_ASSERT(down_event_enters_down, link_down_o |-> state_q == LINK_DOWN)
  `SW_ASSERT(map_changed_on_active, map_changed_o |-> active_o && $past(state_q) == LINK_READY)
  `SW_ASSERT_KNOWN(state_known, state_q)
  `SW_ASSERT_KNOWN(tx_mode_known, tx_mode_o)
  `SW_COVER(joined_an_attempt, msg_newer && msg_i.kind == MSG_TRAIN && training)
  `SW_COVER(ready_with_peer_ready, state_q == LINK_READY && peer_ready_q)
  `SW_COVER(retries_used_up, train_fail_o && link_down_o)
  `SW_COVER(no_good_frame_in_time, frame_timed_out)
  `SW_COVER(down_announces_newer, state_q == LINK_DOWN && msg_newer)
  `SW_COVER(joined_from_down, rejoin_newer && msg_i.kind == MSG_TRAIN && !retrain_req_i)
  `SW_COVER(failed_from_down, rejoin_newer && msg_i.kind != MSG_TRAIN && !retrain_req_i)
  `SW_COVER(restarted_on_newer_down, training && rejoin_q && msg_newer && msg_i.kind == MSG_DOWN)

endmodule
