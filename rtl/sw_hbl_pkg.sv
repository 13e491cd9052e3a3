// ============================================================================
// sw_hbl_pkg.sv : hybrid-bond link controller types and constants
// ============================================================================

package sw_hbl_pkg;

  import sw_pkg::*;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  localparam int unsigned GROUP_LANES = 32;
  localparam int unsigned GROUP_SPARES = 2;
  localparam int unsigned GROUP_PHYS = GROUP_LANES + GROUP_SPARES;
  localparam int unsigned NUM_GROUPS = 14;
  localparam int unsigned LOGICAL_LANES = NUM_GROUPS * GROUP_LANES;
  localparam int unsigned PHYS_LANES = NUM_GROUPS * GROUP_PHYS;
  localparam int unsigned MGMT_LANES = 4;
  localparam int unsigned PHYS_POS_W = $clog2(GROUP_PHYS);
  localparam int unsigned GROUP_W = $clog2(NUM_GROUPS);

  // Lane multiplexer select: logical lane i of a group on physical lane
  // i + shift
  typedef enum logic [1:0] {
    SHIFT_0 = 2'd0,
    SHIFT_1 = 2'd1,
    SHIFT_2 = 2'd2
  } sw_hbl_shift_e;

  // --------------------------------------------------------------------------
  // Repair map
  // --------------------------------------------------------------------------
  // Failed physical lanes of one group, lowest first. Entries past count are
  // zero.
  typedef struct packed {
    logic [1:0]            count;
    logic [PHYS_POS_W-1:0] first;
    logic [PHYS_POS_W-1:0] second;
  } sw_hbl_group_map_t;

  typedef sw_hbl_group_map_t [NUM_GROUPS-1:0] sw_hbl_map_t;

  localparam int unsigned GROUP_MAP_W = $bits(sw_hbl_group_map_t);
  localparam int unsigned MAP_W = $bits(sw_hbl_map_t);

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned RUN_CREDIT_W = 4;
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h1EDC_6F41;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef logic [SEQ_W-1:0] sw_hbl_seq_t;

  // Fields covered by the CRC
  typedef struct packed {
    sw_flit_t                             flit;
    sw_hbl_seq_t                          seq;
    sw_hbl_seq_t                          ack;
    logic                                 nak;
    logic [MAX_VCS-1:0][RUN_CREDIT_W-1:0] credits;
  } sw_hbl_body_t;

  typedef struct packed {
    sw_hbl_body_t     body;
    logic [CRC_W-1:0] crc;
  } sw_hbl_frame_t;

  localparam int unsigned BODY_W = $bits(sw_hbl_body_t);
  localparam int unsigned FRAME_W = $bits(sw_hbl_frame_t);

  // --------------------------------------------------------------------------
  // Logical lane layout
  // --------------------------------------------------------------------------
  // Bit i is logical lane i. The frame takes lanes 0 to 350, the first
  // sideband copy 351 to 387 and the second 388 to 424. The two copies of
  // every sideband bit lie 37 lanes apart, so always in different groups.
  localparam int unsigned SB_W = $bits(sw_sb_link_t);
  localparam int unsigned USED_LANES = FRAME_W + 2 * SB_W;
  localparam int unsigned SPARE_LANES = LOGICAL_LANES - USED_LANES;

  typedef struct packed {
    logic [SPARE_LANES-1:0] unused;
    sw_sb_link_t            sb_second;
    sw_sb_link_t            sb_first;
    sw_hbl_frame_t          frame;
  } sw_hbl_lanes_t;

  localparam int unsigned SB_FIRST_LSB = FRAME_W;
  localparam int unsigned SB_SECOND_LSB = FRAME_W + SB_W;

  // Groups that hold sideband lanes
  localparam int unsigned SB_GROUP_FIRST = SB_FIRST_LSB / GROUP_LANES;
  localparam int unsigned SB_GROUP_LAST = (USED_LANES - 1) / GROUP_LANES;

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------
  localparam int unsigned REPLAY_SLOTS = 20;
  localparam int unsigned SLOT_W = $clog2(REPLAY_SLOTS);
  localparam int unsigned REPLAY_ROWS = REPLAY_SLOTS / 2;
  localparam int unsigned ROW_W = $clog2(REPLAY_ROWS);
  localparam int unsigned TIMEOUT_W = 10;

  typedef logic [SLOT_W-1:0] sw_hbl_slot_t;

  // --------------------------------------------------------------------------
  // Link states
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LINK_RESET   = 3'd0,
    LINK_PATTERN = 3'd1,
    LINK_MAP     = 3'd2,
    LINK_READY   = 3'd3,
    LINK_ACTIVE  = 3'd4,
    LINK_DOWN    = 3'd5
  } sw_hbl_link_state_e;

  // Transmit lane source
  typedef enum logic [1:0] {
    TX_IDLE    = 2'd0,
    TX_PATTERN = 2'd1,
    TX_FRAMES  = 2'd2
  } sw_hbl_tx_mode_e;

  // --------------------------------------------------------------------------
  // Management messages
  // --------------------------------------------------------------------------
  localparam int unsigned ATTEMPT_W = 4;
  localparam int unsigned MGMT_CRC_W = 16;
  localparam logic [MGMT_CRC_W-1:0] MGMT_CRC_POLY = 16'h1021;
  localparam logic [MGMT_CRC_W-1:0] MGMT_CRC_INIT = 16'hFFFF;

  // Seventeen ones and a zero. No body holds more than 16 ones in a row, so
  // this pattern marks the start of a message and nothing else.
  localparam int unsigned MGMT_SYNC_W = 18;
  localparam logic [MGMT_SYNC_W-1:0] MGMT_SYNC = 18'h3_FFFE;

  // Body bits between framing zeros
  localparam int unsigned MGMT_BLOCK = 16;

  // The form field keeps a copy of one form at least five bits away from a
  // good copy of the other, together with the kind
  localparam int unsigned MSG_FORM_W = 4;
  localparam logic [MSG_FORM_W-1:0] MSG_FORM_SHORT = 4'b0000;
  localparam logic [MSG_FORM_W-1:0] MSG_FORM_LONG = 4'b1111;

  // TRAIN announces the pattern and is sent once per attempt. PATTERN
  // follows it until the pattern step ends.
  typedef enum logic [2:0] {
    MSG_NONE    = 3'd0,
    MSG_TRAIN   = 3'd1,
    MSG_MAP     = 3'd2,
    MSG_READY   = 3'd3,
    MSG_ACTIVE  = 3'd4,
    MSG_DOWN    = 3'd5,
    MSG_PATTERN = 3'd6
  } sw_hbl_msg_kind_e;

  typedef struct packed {
    sw_hbl_msg_kind_e     kind;
    logic [ATTEMPT_W-1:0] attempt;
    sw_hbl_map_t          map;
  } sw_hbl_msg_t;

  localparam int unsigned MSG_W = $bits(sw_hbl_msg_t);
  localparam int unsigned MSG_KIND_W = $bits(sw_hbl_msg_kind_e);
  localparam int unsigned MSG_HEAD_W = MSG_KIND_W + ATTEMPT_W;

  // Body as sent: kind, form, attempt, then the map in the long form
  localparam int unsigned MSG_SHORT_BODY = MSG_KIND_W + MSG_FORM_W + ATTEMPT_W;
  localparam int unsigned MSG_LONG_BODY = MSG_SHORT_BODY + MAP_W;
  localparam int unsigned MSG_SHORT_FRAMED = MSG_SHORT_BODY + (MSG_SHORT_BODY + MGMT_BLOCK - 1) / MGMT_BLOCK;
  localparam int unsigned MSG_LONG_FRAMED = MSG_LONG_BODY + (MSG_LONG_BODY + MGMT_BLOCK - 1) / MGMT_BLOCK;

  // Bits covered by the CRC check (framed body and CRC field) and bits on a
  // lane, the final framing zero included
  localparam int unsigned MSG_SHORT_CHECK = MSG_SHORT_FRAMED + MGMT_CRC_W;
  localparam int unsigned MSG_LONG_CHECK = MSG_LONG_FRAMED + MGMT_CRC_W;
  localparam int unsigned MSG_SHORT_LEN = MGMT_SYNC_W + MSG_SHORT_CHECK + 1;
  localparam int unsigned MSG_LONG_LEN = MGMT_SYNC_W + MSG_LONG_CHECK + 1;
  localparam int unsigned MSG_LEN_W = $clog2(MSG_LONG_LEN + 1);

  // Position of body bit j in a message, counted from the first bit sent
  function automatic int unsigned msg_body_position(int unsigned j);
    return MGMT_SYNC_W + j + j / MGMT_BLOCK;
  endfunction

  // Bits of a message that are the same in every copy of the form: the sync
  // word, the form field and the framing zeros, the final zero excluded.
  // Bit 0 is the last bit before the final zero.
  function automatic logic [MSG_LONG_LEN-2:0] msg_fixed_mask(logic long_form);
    int unsigned length;
    int unsigned framed;
    logic [MSG_LONG_LEN-2:0] mask;
    length = long_form ? MSG_LONG_LEN : MSG_SHORT_LEN;
    framed = long_form ? MSG_LONG_FRAMED : MSG_SHORT_FRAMED;
    mask   = '0;
    for (int unsigned i = 0; i < MGMT_SYNC_W; i++) begin
      mask[length-2-i] = 1'b1;
    end
    for (int unsigned i = 0; i < MSG_FORM_W; i++) begin
      mask[length-2-(MGMT_SYNC_W+MSG_KIND_W+i)] = 1'b1;
    end
    for (int unsigned f = 0; f < MSG_LONG_FRAMED; f++) begin
      if (f < framed && (f % (MGMT_BLOCK + 1) == MGMT_BLOCK || f == framed - 1)) begin
        mask[length-2-(MGMT_SYNC_W+f)] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [MSG_LONG_LEN-2:0] msg_fixed_value(logic long_form);
    int unsigned length;
    logic [MSG_LONG_LEN-2:0] value;
    length = long_form ? MSG_LONG_LEN : MSG_SHORT_LEN;
    value = '0;
    for (int unsigned i = 0; i < MGMT_SYNC_W; i++) begin
      value[length-2-i] = MGMT_SYNC[MGMT_SYNC_W-1-i];
    end
    for (int unsigned i = 0; i < MSG_FORM_W; i++) begin
      value[length-2-MGMT_SYNC_W-MSG_KIND_W-i] = long_form ? MSG_FORM_LONG[MSG_FORM_W-1-i]
                                                            : MSG_FORM_SHORT[MSG_FORM_W-1-i];
    end
    return value;
  endfunction

  // Cycles from the last bit of TRAIN on the lanes to the first pattern cycle
  localparam int unsigned PATTERN_LEAD = 8;

  // Only the map-carrying kinds use the long form
  function automatic logic msg_has_map(sw_hbl_msg_kind_e kind);
    return kind inside {MSG_MAP, MSG_READY, MSG_ACTIVE};
  endfunction

  function automatic logic [MGMT_CRC_W-1:0] mgmt_crc_step(logic [MGMT_CRC_W-1:0] crc, logic data);
    return {crc[MGMT_CRC_W-2:0], 1'b0} ^ ((crc[MGMT_CRC_W-1] ^ data) ? MGMT_CRC_POLY : '0);
  endfunction

  function automatic logic [MGMT_CRC_W-1:0] mgmt_crc_zeros(logic [MGMT_CRC_W-1:0] crc,
                                                           int unsigned count);
    logic [MGMT_CRC_W-1:0] value;
    value = crc;
    for (int unsigned step = 0; step < count; step++) begin
      value = mgmt_crc_step(value, 1'b0);
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration and events
  // --------------------------------------------------------------------------
  localparam int unsigned TRAIN_LEN_W = 16;
  localparam int unsigned RETRIES_W = 4;
  localparam int unsigned LANE_LIMIT_W = 8;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned COUNTER_W = 16;

  typedef struct packed {
    logic [TRAIN_LEN_W-1:0]  train_len;
    logic [RETRIES_W-1:0]    train_retries;
    logic [LANE_LIMIT_W-1:0] lane_err_limit;
    logic [TIMEOUT_W-1:0]    replay_timeout;
    logic [WINDOW_W-1:0]     err_window;
    logic [WINDOW_W-1:0]     err_threshold;
    logic [TRAIN_LEN_W-1:0]  step_timeout;
    logic [PHYS_LANES-1:0]   lane_disable;
  } sw_hbl_cfg_t;

  localparam sw_hbl_cfg_t HBL_CFG_RESET = '{
      train_len: TRAIN_LEN_W'(1024),
      train_retries: RETRIES_W'(3),
      lane_err_limit: LANE_LIMIT_W'(8),
      replay_timeout: TIMEOUT_W'(32),
      err_window: WINDOW_W'(1024),
      err_threshold: WINDOW_W'(64),
      step_timeout: TRAIN_LEN_W'(4096),
      lane_disable: '0
  };

  // One-cycle events toward the counters and interrupt
  typedef struct packed {
    logic crc_error;
    logic replay;
    logic retrain;
    logic train_fail;
    logic sb_mismatch;
    logic link_down;
    logic map_changed;
  } sw_hbl_events_t;

endpackage
