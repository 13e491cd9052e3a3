// ============================================================================
// sw_hbl_train_tb.sv : two training halves joined by management lanes
// ============================================================================

module sw_hbl_train_tb
  import sw_pkg::*;
  import sw_hbl_pkg::*;
#(
    parameter  int unsigned RX_DONE_LATENCY = 2,
    localparam int unsigned HALVES          = 2,
    localparam int unsigned BUS_W           = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Settings and requests of each half, half A in the low bits
    input  logic [            HALVES-1:0] retrain_req_i,
    input  logic [            HALVES-1:0] frame_i,
    input  logic [            HALVES-1:0] crc_error_i,
    input  logic [            HALVES-1:0] sb_mismatch_i,
    // Frames checked as the peer sends them: good while the peer sends
    // frames, bad otherwise or when forced, with the test's errors on top.
    // Without it frame_i and crc_error_i are taken as they are.
    input  logic [            HALVES-1:0] peer_frames_i,
    input  logic [            HALVES-1:0] frames_bad_i,
    input  logic [HALVES*TRAIN_LEN_W-1:0] train_len_i,
    input  logic [  HALVES*RETRIES_W-1:0] train_retries_i,
    input  logic [HALVES*TRAIN_LEN_W-1:0] step_timeout_i,
    input  logic [   HALVES*WINDOW_W-1:0] err_window_i,
    input  logic [   HALVES*WINDOW_W-1:0] err_threshold_i,
    // Result of the bench lane test of each half's incoming direction
    input  logic [      HALVES*MAP_W-1:0] bench_map_i,
    input  logic [            HALVES-1:0] bench_ok_i,
    // Management lanes into each half that are corrupted
    input  logic [ HALVES*MGMT_LANES-1:0] mgmt_bad_i,
    // Management lanes into each half driven by the test instead of the
    // peer, the same bit on all four
    input  logic [            HALVES-1:0] mgmt_drive_i,
    input  logic [            HALVES-1:0] mgmt_bit_i,
    // Observed
    output logic [ HALVES*MGMT_LANES-1:0] mgmt_o,
    output logic [          HALVES*3-1:0] state_o,
    output logic [  HALVES*ATTEMPT_W-1:0] attempt_o,
    output logic [            HALVES-1:0] active_o,
    output logic [            HALVES-1:0] resume_o,
    output logic [            HALVES-1:0] counting_o,
    output logic [            HALVES-1:0] crc_error_o,
    output logic [          HALVES*2-1:0] tx_mode_o,
    output logic [         HALVES*16-1:0] train_cycles_o,
    output logic [            HALVES-1:0] retrain_o,
    output logic [            HALVES-1:0] train_fail_o,
    output logic [            HALVES-1:0] link_down_o,
    output logic [            HALVES-1:0] map_changed_o,
    output logic [      HALVES*MAP_W-1:0] tx_map_o,
    output logic [      HALVES*MAP_W-1:0] rx_map_o,
    output logic [            HALVES-1:0] pattern_tx_start_o,
    output logic [            HALVES-1:0] pattern_rx_start_o,
    output logic [      HALVES*BUS_W-1:0] bus_o,
    output logic [         HALVES*16-1:0] windows_o,
    output logic [         HALVES*16-1:0] window_errors_o
);

  // Hold the halves in reset from time zero until the testbench's reset is
  // seen, because a random start state may leave rst_ni high before that
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  logic unit_rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign unit_rst_n = rst_ni & reset_seen;

  logic            [HALVES-1:0][MGMT_LANES-1:0] lanes_out;
  logic            [HALVES-1:0][MGMT_LANES-1:0] lanes_in;
  logic            [HALVES-1:0][     BUS_W-1:0] bus;
  sw_hbl_tx_mode_e [HALVES-1:0]                 tx_mode;

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    localparam int unsigned PEER = 1 - half;

    // ------------------------------------------------------------------------
    // Half under test
    // ------------------------------------------------------------------------
    sw_hbl_cfg_t                          cfg;
    sw_hbl_msg_t                          msg_out;
    sw_hbl_msg_t                          msg_in;
    logic                                 send;
    logic                                 copy_end;
    logic                                 msg_valid;
    logic                                 tx_start;
    logic                                 rx_start;
    logic                                 rx_done;
    logic                                 tx_load;
    logic                                 rx_load;
    sw_hbl_map_t                          tx_map;
    sw_hbl_map_t                          rx_map;
    sw_hbl_map_t                          bench_map;
    sw_hbl_link_state_e                   state;
    logic                                 active;
    logic                                 window_bad_q;
    logic                                 peer_sent_q;
    logic                                 frame;
    logic                                 crc_error;
    logic               [TRAIN_LEN_W-1:0] train_len;

    // verilator lint_off UNUSEDSIGNAL
    logic               [ MGMT_LANES-1:0] lane_good;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      cfg               = HBL_CFG_RESET;
      cfg.train_len     = train_len_i[half*TRAIN_LEN_W+:TRAIN_LEN_W];
      cfg.train_retries = train_retries_i[half*RETRIES_W+:RETRIES_W];
      cfg.step_timeout  = step_timeout_i[half*TRAIN_LEN_W+:TRAIN_LEN_W];
      cfg.err_window    = err_window_i[half*WINDOW_W+:WINDOW_W];
      cfg.err_threshold = err_threshold_i[half*WINDOW_W+:WINDOW_W];
    end

    assign bench_map = bench_map_i[half*MAP_W+:MAP_W];

    sw_hbl_mgmt u_mgmt (
        .clk_i      (clk_i),
        .rst_ni     (unit_rst_n),
        .msg_i      (msg_out),
        .send_i     (send),
        .copy_end_o (copy_end),
        .bond_mgmt_o(lanes_out[half]),
        .bond_mgmt_i(lanes_in[half]),
        .msg_valid_o(msg_valid),
        .msg_o      (msg_in),
        .lane_good_o(lane_good)
    );

    sw_hbl_link_ctrl #(
        .RX_DONE_LATENCY(RX_DONE_LATENCY)
    ) u_link_ctrl (
        .clk_i             (clk_i),
        .rst_ni            (unit_rst_n),
        .cfg_i             (cfg),
        .retrain_req_i     (retrain_req_i[half]),
        .frame_i           (frame),
        .crc_error_i       (crc_error),
        .sb_mismatch_i     (sb_mismatch_i[half]),
        .tx_mode_o         (tx_mode[half]),
        .active_o          (active),
        .resume_o          (resume_o[half]),
        .counting_o        (counting_o[half]),
        .train_len_o       (train_len),
        .pattern_tx_start_o(tx_start),
        .pattern_rx_start_o(rx_start),
        .pattern_rx_done_i (rx_done),
        .rx_map_i          (bench_map),
        .rx_map_ok_i       (bench_ok_i[half] && !window_bad_q),
        .tx_map_o          (tx_map),
        .tx_load_o         (tx_load),
        .rx_map_o          (rx_map),
        .rx_load_o         (rx_load),
        .msg_o             (msg_out),
        .send_o            (send),
        .copy_end_i        (copy_end),
        .msg_valid_i       (msg_valid),
        .msg_i             (msg_in),
        .state_o           (state),
        .attempt_o         (attempt_o[half*ATTEMPT_W+:ATTEMPT_W]),
        .train_cycles_o    (train_cycles_o[half*16+:16]),
        .retrain_o         (retrain_o[half]),
        .train_fail_o      (train_fail_o[half]),
        .link_down_o       (link_down_o[half]),
        .map_changed_o     (map_changed_o[half])
    );

    // ------------------------------------------------------------------------
    // Frames from the peer
    // ------------------------------------------------------------------------
    // The peer's frame of one cycle is checked in the next, from the lane
    // register
    always_ff @(posedge clk_i or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        peer_sent_q <= 1'b0;
      end else begin
        peer_sent_q <= tx_mode[PEER] == TX_FRAMES;
      end
    end

    assign frame = peer_frames_i[half] || frame_i[half];
    assign crc_error = peer_frames_i[half]
        ? active && (!peer_sent_q || frames_bad_i[half] || crc_error_i[half]) : crc_error_i[half];
    assign crc_error_o[half] = crc_error;

    assign state_o[half*3+:3] = state;
    assign active_o[half] = active;
    assign tx_mode_o[half*2+:2] = tx_mode[half];
    assign pattern_tx_start_o[half] = tx_start;
    assign pattern_rx_start_o[half] = rx_start;
    assign mgmt_o[half*MGMT_LANES+:MGMT_LANES] = lanes_out[half];

    // ------------------------------------------------------------------------
    // Management lanes from the peer, each one corruptible, or from the test
    // ------------------------------------------------------------------------
    logic [MGMT_LANES-1:0][15:0] noise_q;

    always_ff @(posedge clk_i or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        for (int lane = 0; lane < MGMT_LANES; lane++) begin
          noise_q[lane] <= 16'hACE1 ^ 16'(37 * (lane + 1) + 101 * half);
        end
      end else begin
        for (int lane = 0; lane < MGMT_LANES; lane++) begin
          noise_q[lane] <= {
            noise_q[lane][14:0],
            noise_q[lane][15] ^ noise_q[lane][13] ^ noise_q[lane][12] ^ noise_q[lane][10]
          };
        end
      end
    end

    for (genvar lane = 0; lane < MGMT_LANES; lane++) begin : g_lane
      assign lanes_in[half][lane] = mgmt_drive_i[half] ? mgmt_bit_i[half]
          : lanes_out[PEER][lane] ^ (mgmt_bad_i[half*MGMT_LANES+lane] & noise_q[lane][0]);
    end

    // ------------------------------------------------------------------------
    // Bench lane test
    // ------------------------------------------------------------------------
    // The outgoing bus carries the pattern cycle number, and the incoming
    // window must see number k in the lane register exactly k cycles after
    // rx_start.
    logic [BUS_W-2:0] tx_index_q;
    logic [BUS_W-2:0] tx_index;

    assign tx_index = tx_start ? '0 : tx_index_q;

    always_comb begin
      unique case (tx_mode[half])
        TX_PATTERN: bus[half] = {1'b1, tx_index};
        TX_FRAMES:  bus[half] = 16'h4000;
        default:    bus[half] = '0;
      endcase
    end

    logic [          BUS_W-1:0] lane_q;
    logic                       window_q;
    logic [          BUS_W-2:0] window_index_q;
    logic [RX_DONE_LATENCY-1:0] done_q;
    logic [               15:0] windows_q;
    logic [               15:0] window_errors_q;

    logic                       checking;
    logic [          BUS_W-2:0] window_index;
    logic                       mismatch;
    logic                       last;

    assign checking     = rx_start || window_q;
    assign window_index = rx_start ? '0 : window_index_q;
    assign mismatch     = checking && (lane_q != {1'b1, window_index});
    assign last         = checking && (32'(window_index) + 1 >= 32'(train_len));
    assign rx_done      = done_q[RX_DONE_LATENCY-1];

    always_ff @(posedge clk_i or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        tx_index_q      <= '0;
        lane_q          <= '0;
        window_q        <= 1'b0;
        window_index_q  <= '0;
        window_bad_q    <= 1'b0;
        done_q          <= '0;
        windows_q       <= '0;
        window_errors_q <= '0;
      end else begin
        tx_index_q     <= tx_index + 1'b1;
        lane_q         <= bus[PEER];
        done_q         <= {done_q[RX_DONE_LATENCY-2:0], last};
        window_q       <= checking && !last;
        window_index_q <= window_index + 1'b1;
        if (rx_start) begin
          window_bad_q <= mismatch;
        end else if (mismatch) begin
          window_bad_q <= 1'b1;
        end
        if (last) begin
          windows_q <= windows_q + 1'b1;
          if (mismatch || (window_bad_q && !rx_start)) begin
            window_errors_q <= window_errors_q + 1'b1;
          end
        end
      end
    end

    assign bus_o[half*BUS_W+:BUS_W]     = bus[half];
    assign windows_o[half*16+:16]       = windows_q;
    assign window_errors_o[half*16+:16] = window_errors_q;

    // ------------------------------------------------------------------------
    // Bench lane map
    // ------------------------------------------------------------------------
    sw_hbl_map_t tx_loaded_q;
    sw_hbl_map_t rx_loaded_q;

    always_ff @(posedge clk_i or negedge unit_rst_n) begin
      if (!unit_rst_n) begin
        tx_loaded_q <= '0;
        rx_loaded_q <= '0;
      end else begin
        if (tx_load) begin
          tx_loaded_q <= tx_map;
        end
        if (rx_load) begin
          rx_loaded_q <= rx_map;
        end
      end
    end

    assign tx_map_o[half*MAP_W+:MAP_W] = tx_loaded_q;
    assign rx_map_o[half*MAP_W+:MAP_W] = rx_loaded_q;
  end

endmodule
