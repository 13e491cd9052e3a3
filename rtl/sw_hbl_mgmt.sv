// ============================================================================
// sw_hbl_mgmt.sv : management channel on four redundant serial lanes
// ============================================================================

`include "sw_assert.svh"

module sw_hbl_mgmt
  import sw_pkg::*;
  import sw_hbl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  sw_hbl_msg_t                  msg_i,
    input  logic                         send_i,
    output logic                         copy_end_o,
    output logic        [MGMT_LANES-1:0] bond_mgmt_o,
    input  logic        [MGMT_LANES-1:0] bond_mgmt_i,
    output logic                         msg_valid_o,
    output sw_hbl_msg_t                  msg_o,
    output logic        [MGMT_LANES-1:0] lane_good_o
);

  // Receive check constants. A window's CRC from the all-ones start equals
  // its CRC from zero plus the CRC of as many zeros, and a bit leaving the
  // window takes back the CRC of a one followed by the window's length.
  localparam logic [MGMT_CRC_W-1:0] SHORT_GOOD = mgmt_crc_zeros(MGMT_CRC_INIT, MSG_SHORT_CHECK);
  localparam logic [MGMT_CRC_W-1:0] LONG_GOOD = mgmt_crc_zeros(MGMT_CRC_INIT, MSG_LONG_CHECK);
  localparam logic [MGMT_CRC_W-1:0] SHORT_DROP = mgmt_crc_zeros(MGMT_CRC_POLY, MSG_SHORT_CHECK);
  localparam logic [MGMT_CRC_W-1:0] LONG_DROP = mgmt_crc_zeros(MGMT_CRC_POLY, MSG_LONG_CHECK);
  localparam logic [MSG_LONG_LEN-2:0] SHORT_MASK = msg_fixed_mask(1'b0);
  localparam logic [MSG_LONG_LEN-2:0] LONG_MASK = msg_fixed_mask(1'b1);
  localparam logic [MSG_LONG_LEN-2:0] SHORT_FIXED = msg_fixed_value(1'b0);
  localparam logic [MSG_LONG_LEN-2:0] LONG_FIXED = msg_fixed_value(1'b1);
  localparam int unsigned SYNC_INDEX_W = $clog2(MGMT_SYNC_W);
  localparam int unsigned BLOCK_W = $clog2(MGMT_BLOCK + 1);
  localparam int unsigned LEFT_W = $clog2(MSG_LONG_BODY + 1);

  // ==========================================================================
  // Transmit
  // ==========================================================================
  // The latest message repeats back to back. send_i abandons the copy in
  // flight and starts msg_i in the next cycle.
  logic                     busy_q;
  logic                     long_q;
  logic [    MSG_LEN_W-1:0] index_q;
  logic [MSG_LONG_BODY-1:0] body_q;
  logic [   MGMT_CRC_W-1:0] crc_q;
  logic [      BLOCK_W-1:0] block_q;
  logic [       LEFT_W-1:0] left_q;
  logic [   MGMT_LANES-1:0] lanes_q;

  logic                     last_bit;
  logic                     start_copy;
  logic [    MSG_LEN_W-1:0] next_index;
  logic [    MSG_LEN_W-1:0] body_end;
  logic [    MSG_LEN_W-1:0] crc_end;
  logic                     next_bit;
  logic [MSG_LONG_BODY-1:0] load_body;
  logic                     busy_d;
  logic                     long_d;
  logic [    MSG_LEN_W-1:0] index_d;
  logic [MSG_LONG_BODY-1:0] body_d;
  logic [   MGMT_CRC_W-1:0] crc_d;
  logic [      BLOCK_W-1:0] block_d;
  logic [       LEFT_W-1:0] left_d;

  assign last_bit = busy_q && (index_q == MSG_LEN_W'(long_q ? MSG_LONG_LEN - 1 : MSG_SHORT_LEN - 1));
  assign start_copy = send_i || last_bit;
  assign next_index = index_q + 1'b1;
  assign body_end = MSG_LEN_W'(MGMT_SYNC_W) + (long_q ? MSG_LEN_W'(MSG_LONG_FRAMED) : MSG_LEN_W'(MSG_SHORT_FRAMED));
  assign crc_end = body_end + MSG_LEN_W'(MGMT_CRC_W);

  // Kind, form and attempt lead the body in both forms
  always_comb begin
    load_body = '0;
    if (msg_has_map(msg_i.kind)) begin
      load_body = {msg_i.kind, MSG_FORM_LONG, msg_i.attempt, msg_i.map};
    end else begin
      load_body[MSG_LONG_BODY-1-:MSG_SHORT_BODY] = {msg_i.kind, MSG_FORM_SHORT, msg_i.attempt};
    end
  end

  always_comb begin
    busy_d   = busy_q;
    long_d   = long_q;
    index_d  = index_q;
    body_d   = body_q;
    crc_d    = crc_q;
    block_d  = block_q;
    left_d   = left_q;
    next_bit = 1'b0;

    if (start_copy) begin
      busy_d   = 1'b1;
      long_d   = msg_has_map(msg_i.kind);
      index_d  = '0;
      body_d   = load_body;
      crc_d    = MGMT_CRC_INIT;
      block_d  = '0;
      left_d   = msg_has_map(msg_i.kind) ? LEFT_W'(MSG_LONG_BODY) : LEFT_W'(MSG_SHORT_BODY);
      next_bit = MGMT_SYNC[MGMT_SYNC_W-1];
    end else if (busy_q) begin
      index_d = next_index;
      if (next_index < MSG_LEN_W'(MGMT_SYNC_W)) begin
        // Seventeen ones, then the zero that ends the sync word
        next_bit = next_index != MSG_LEN_W'(MGMT_SYNC_W - 1);
      end else if (next_index < body_end) begin
        // A framing zero after every full block and after the last body bit
        if (block_q == BLOCK_W'(MGMT_BLOCK) || left_q == '0) begin
          next_bit = 1'b0;
          block_d  = '0;
        end else begin
          next_bit = body_q[MSG_LONG_BODY-1];
          body_d   = {body_q[MSG_LONG_BODY-2:0], 1'b0};
          block_d  = block_q + 1'b1;
          left_d   = left_q - 1'b1;
        end
        crc_d = mgmt_crc_step(crc_q, next_bit);
      end else if (next_index < crc_end) begin
        next_bit = crc_q[MGMT_CRC_W-1];
        crc_d    = {crc_q[MGMT_CRC_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      long_q  <= 1'b0;
      index_q <= '0;
      body_q  <= '0;
      crc_q   <= '0;
      block_q <= '0;
      left_q  <= '0;
      lanes_q <= '0;
    end else begin
      busy_q  <= busy_d;
      long_q  <= long_d;
      index_q <= index_d;
      body_q  <= body_d;
      crc_q   <= crc_d;
      block_q <= block_d;
      left_q  <= left_d;
      lanes_q <= {MGMT_LANES{next_bit}};
    end
  end

  assign bond_mgmt_o = lanes_q;
  assign copy_end_o  = last_bit;

  // ==========================================================================
  // Receive
  // ==========================================================================
  // Every lane, and a stream voted bit by bit from the four lanes, checks
  // both message forms at every bit position, so the receiver needs no lock
  // to the stream. The voted stream is checked because a fault that moves
  // from lane to lane within a long copy can leave no lane with a whole good
  // copy, while every bit is still right on three lanes.
  localparam int unsigned STREAMS = MGMT_LANES + 1;
  localparam int unsigned VOTED = MGMT_LANES;
  localparam int unsigned COUNT_W = $clog2(MGMT_LANES + 1);

  logic [MGMT_LANES-1:0]                   in_q;
  logic [   COUNT_W-1:0]                   ones;
  logic                                    voted;
  logic [   STREAMS-1:0]                   stream;
  logic [   STREAMS-1:0][MSG_LONG_LEN-1:0] shift_q;
  logic [   STREAMS-1:0][  MGMT_CRC_W-1:0] short_crc_q;
  logic [   STREAMS-1:0][  MGMT_CRC_W-1:0] long_crc_q;

  // Bitwise vote, a tie taking lane 0
  assign ones   = COUNT_W'($countones(in_q));
  assign voted  = (2 * ones > MGMT_LANES) || ((2 * ones == MGMT_LANES) && in_q[0]);
  assign stream = {voted, in_q};

  // The rolling CRCs cover the newest MSG_SHORT_CHECK and MSG_LONG_CHECK
  // bits, which are the framed body and CRC field of a copy whose final zero
  // arrives next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q        <= '0;
      shift_q     <= '0;
      short_crc_q <= '0;
      long_crc_q  <= '0;
    end else begin
      in_q <= bond_mgmt_i;
      for (int index = 0; index < STREAMS; index++) begin
        shift_q[index] <= {shift_q[index][MSG_LONG_LEN-2:0], stream[index]};
        short_crc_q[index] <= mgmt_crc_step(
            short_crc_q[index], stream[index]
        ) ^ (shift_q[index][MSG_SHORT_CHECK-1] ? SHORT_DROP : '0);
        long_crc_q[index] <= mgmt_crc_step(
            long_crc_q[index], stream[index]
        ) ^ (shift_q[index][MSG_LONG_CHECK-1] ? LONG_DROP : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window checks, one cycle ahead
  // --------------------------------------------------------------------------
  // One cycle before a copy's final zero enters the shift register, the
  // register holds every other bit of the copy. The sync word, form field,
  // framing zeros, kind and CRC are checked then and registered, which keeps
  // the wide compares out of the take path.
  logic             [STREAMS-1:0] short_head;
  logic             [STREAMS-1:0] long_head;
  logic             [STREAMS-1:0] short_head_q;
  logic             [STREAMS-1:0] long_head_q;
  sw_hbl_msg_kind_e [STREAMS-1:0] short_kind;
  sw_hbl_msg_kind_e [STREAMS-1:0] long_kind;

  always_comb begin
    for (int index = 0; index < STREAMS; index++) begin
      short_kind[index] = sw_hbl_msg_kind_e'(
          shift_q[index][MSG_SHORT_LEN-2-MGMT_SYNC_W-:MSG_KIND_W]);
      long_kind[index] = sw_hbl_msg_kind_e'(
          shift_q[index][MSG_LONG_LEN-2-MGMT_SYNC_W-:MSG_KIND_W]);
      short_head[index] = ((shift_q[index][MSG_SHORT_LEN-2:0] & SHORT_MASK[MSG_SHORT_LEN-2:0])
                           == SHORT_FIXED[MSG_SHORT_LEN-2:0])
          && (short_crc_q[index] == SHORT_GOOD)
          && (short_kind[index] inside {MSG_TRAIN, MSG_PATTERN, MSG_DOWN});
      long_head[index] = ((shift_q[index][MSG_LONG_LEN-2:0] & LONG_MASK) == LONG_FIXED)
          && (long_crc_q[index] == LONG_GOOD) && msg_has_map(long_kind[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_head_q <= '0;
      long_head_q  <= '0;
    end else begin
      short_head_q <= short_head;
      long_head_q  <= long_head;
    end
  end

  // --------------------------------------------------------------------------
  // Copy checks and take
  // --------------------------------------------------------------------------
  logic [STREAMS-1:0] short_good;
  logic [STREAMS-1:0] long_good;

  always_comb begin
    for (int index = 0; index < STREAMS; index++) begin
      short_good[index] = short_head_q[index] && !shift_q[index][0];
      long_good[index]  = long_head_q[index] && !shift_q[index][0];
    end
  end

  logic [MGMT_LANES-1:0] lane_good;
  assign lane_good = short_good[MGMT_LANES-1:0] | long_good[MGMT_LANES-1:0];

  // Fields of a whole copy, past the framing zeros. The form field is fixed
  // and checked with the sync word.
  function automatic sw_hbl_msg_t copy_fields(logic [MSG_LONG_LEN-1:0] window, logic long_form);
    int unsigned length;
    logic [MSG_W-1:0] fields;
    length = long_form ? MSG_LONG_LEN : MSG_SHORT_LEN;
    fields = '0;
    for (int unsigned j = 0; j < MSG_LONG_BODY; j++) begin
      if (j < MSG_KIND_W) begin
        fields[MSG_W-1-j] = window[length-1-msg_body_position(j)];
      end else if (j >= MSG_KIND_W + MSG_FORM_W && (long_form || j < MSG_SHORT_BODY)) begin
        fields[MSG_W-1-(j-MSG_FORM_W)] = window[length-1-msg_body_position(j)];
      end
    end
    return sw_hbl_msg_t'(fields);
  endfunction

  // Lowest lane with a good copy, the voted stream last
  logic        take;
  sw_hbl_msg_t taken;

  always_comb begin
    take  = 1'b0;
    taken = '0;
    for (int index = STREAMS - 1; index >= 0; index--) begin
      if (long_good[index]) begin
        take  = 1'b1;
        taken = copy_fields(shift_q[index], 1'b1);
      end else if (short_good[index]) begin
        take  = 1'b1;
        taken = copy_fields(shift_q[index], 1'b0);
      end
    end
  end

  logic                         msg_valid_q;
  sw_hbl_msg_t                  msg_q;
  logic        [MGMT_LANES-1:0] lane_good_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
      lane_good_q <= '0;
    end else begin
      msg_valid_q <= take;
      lane_good_q <= lane_good;
      if (take) begin
        msg_q <= taken;
      end
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_o       = msg_q;
  assign lane_good_o = lane_good_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Ones in a row on the lanes before the current bit, saturating at the
  // sync word's seventeen
  logic [SYNC_INDEX_W-1:0] ones_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ones_before_q <= '0;
    end else if (!bond_mgmt_o[0]) begin
      ones_before_q <= '0;
    end else if (ones_before_q != SYNC_INDEX_W'(MGMT_SYNC_W - 1)) begin
      ones_before_q <= ones_before_q + 1'b1;
    end
  end

  // Seventeen ones and a zero are sent only as a sync word, and the body of
  // a copy ends on its last framing zero
  `SW_ASSERT(sync_pattern_only_at_sync,
             !bond_mgmt_o[0] && ones_before_q == SYNC_INDEX_W'(MGMT_SYNC_W - 1)
             |-> busy_q && index_q == MSG_LEN_W'(MGMT_SYNC_W - 1))
  `SW_ASSERT(body_ends_on_zero,
             busy_q && index_q == body_end - 1'b1 |-> left_q == '0 && !bond_mgmt_o[0])
  `SW_ASSERT(copy_ends_on_zero, copy_end_o |-> !bond_mgmt_o[0])
  `SW_ASSERT(one_form_per_window, (short_good & long_good) == '0)
`endif

  // The message in use may change only with send_i
  `SW_ASSERT(msg_held_between_sends, busy_q && !send_i |-> $stable(msg_i))
  `SW_ASSERT(index_in_copy, busy_q |-> index_q < MSG_LEN_W'(MSG_LONG_LEN))
  `SW_ASSERT(short_index_in_copy, busy_q && !long_q |-> index_q < MSG_LEN_W'(MSG_SHORT_LEN))
  `SW_ASSERT(lanes_carry_one_stream, bond_mgmt_o == {MGMT_LANES{bond_mgmt_o[0]}})
  `SW_ASSERT(taken_kind_known, msg_valid_o |-> msg_o.kind != MSG_NONE)
  `SW_ASSERT_KNOWN(msg_valid_known, msg_valid_o)
  `SW_ASSERT_KNOWN(lanes_known, bond_mgmt_o)
  `SW_COVER(taken_from_vote_alone, (short_good[VOTED] || long_good[VOTED]) && lane_good == '0)

endmodule
