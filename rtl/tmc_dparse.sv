module tmc_dparse
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic                  i_halt,
    input logic [BEAT_OFS_W-1:0] i_head,
    input logic [     LEN_W-1:0] i_src_len,
    input logic [    SIZE_W-1:0] i_page_size,
    input logic [    SIZE_W-1:0] i_dict_bytes,

    input  logic              i_beat_valid,
    input  logic [DATA_W-1:0] i_beat_data,
    output logic              o_beat_ready,

    input  logic                     i_seg_room,
    output logic  [PUSH_COUNT_W-1:0] o_push_count,
    output dseg_t                    o_push_seg  [SLOTS],
    output logic  [       SLOTS-1:0] o_late_mark,

    output logic               o_done,
    output logic               o_err_valid,
    output cause_e             o_err_cause,
    output logic               o_starved,
    output logic   [LEN_W-1:0] o_ip,
    output logic               o_retract
);

  typedef enum logic [2:0] {
    PS_IDLE      = 3'd0,
    PS_TOKEN     = 3'd1,
    PS_LIT_EXT   = 3'd2,
    PS_LITERALS  = 3'd3,
    PS_OFFSET    = 3'd4,
    PS_MATCH_EXT = 3'd5,
    PS_DONE      = 3'd6,
    PS_ERROR     = 3'd7
  } pstate_e;

  // input bytes taken by one step
  typedef enum logic [3:0] {
    STEP_NONE    = 4'd0,
    STEP_BYTE    = 4'd1,
    STEP_SPAN    = 4'd2,
    STEP_LAST    = 4'd3,
    STEP_ONE     = 4'd4,
    STEP_TWO     = 4'd5,
    STEP_ONE_EXT = 4'd6,
    STEP_THREE   = 4'd7,
    STEP_FOUR    = 4'd8
  } step_e;

  // output bytes made by one step
  typedef enum logic [2:0] {
    MADE_NONE  = 3'd0,
    MADE_LITS  = 3'd1,
    MADE_ONE   = 3'd2,
    MADE_TWO   = 3'd3,
    MADE_SPAN  = 3'd4,
    MADE_RUN   = 3'd5,
    MADE_THREE = 3'd6,
    MADE_FOUR  = 3'd7
  } made_e;

  localparam int unsigned CALC_W = RUN_W + 2;
  localparam int unsigned CLIP_W = 9;
  localparam int unsigned LIMIT_W = CLIP_W + 2;
  localparam int unsigned NIBBLE_VALUES = 16;
  localparam int unsigned STEPS = 16;
  localparam int unsigned MADES = 8;
  localparam int unsigned HEAD_LITS = 31;
  localparam int unsigned HEAD_RUNS = HEAD_LITS - 15 + 1;
  localparam int unsigned HEAD_PICKS = 32;
  localparam int unsigned LONG_MATCH = 15 + MIN_MATCH;
  // Sequences c and d ride along only when the room at the step's start
  // covers the most that a to d can make and the last literals, so no check
  // of rules 10 and 11 can fail on them. Sequences a and b make up to 14
  // literals and a match of 18 each, c and d up to 3 literals and 18.
  localparam int unsigned RIDE_LITS = 3;
  localparam int unsigned RIDE_MADE = 2 * (14 + 14 + MIN_MATCH) + 2 * (RIDE_LITS + 14 + MIN_MATCH);
  localparam int unsigned RIDE_ROOM = RIDE_MADE + LAST_LITERALS;
  localparam int unsigned RIDE_FIRST = 6;
  localparam int unsigned RIDE_SPOTS = RIDE_FIRST + 2 * 15 + 1;
  localparam int unsigned WIN_W = 8 * WIN_BYTES;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  pstate_e                        state_r;
  pstate_e                        state_nxt;
  logic        [       WIN_W-1:0] win_r;
  logic        [       WIN_W-1:0] win_merged;
  logic        [       WIN_W-1:0] win_last;
  logic        [       WIN_W-1:0] win_one;
  logic        [       WIN_W-1:0] win_two;
  logic        [       WIN_W-1:0] win_one_ext;
  logic        [       WIN_W-1:0] win_three;
  logic        [       WIN_W-1:0] win_four;
  logic        [       WIN_W-1:0] win_span;
  logic        [       WIN_W-1:0] win_lits;
  logic        [             5:0] lits_shift;
  logic        [       WIN_W-1:0] win_nxt;
  logic        [     WIN_IDX_W:0] avail_r;
  logic        [     WIN_IDX_W:0] avail_nxt;
  logic        [  BEAT_OFS_W-1:0] skip_r;
  logic        [             5:0] beat_shift;
  logic        [       LEN_W-1:0] len_r;
  logic        [      SIZE_W-1:0] page_r;
  logic        [       LEN_W-1:0] ip_r;
  logic        [       LEN_W-1:0] ip_nxt;
  logic        [      SIZE_W-1:0] op_r;
  logic        [      SIZE_W-1:0] room_r;
  logic        [      SIZE_W-1:0] room_nxt;
  logic        [      CALC_W-1:0] room;
  logic        [             5:0] sum_a;
  logic        [      SIZE_W-1:0] op_nxt;
  made_e                          made;
  logic        [      SIZE_W-1:0] made_bytes       [        MADES];
  (* keep *)
  logic        [      SIZE_W-1:0] op_made          [        MADES];
  logic        [      SIZE_W-1:0] reach_lit_b;
  logic        [      SIZE_W-1:0] dict_r;
  (* keep *)
  logic        [      SIZE_W-1:0] room_made        [        MADES];
  logic        [             3:0] match_nibble_r;
  logic        [             3:0] match_nibble_nxt;
  logic        [       RUN_W-1:0] run_r;
  logic        [       RUN_W-1:0] run_nxt;
  logic        [       RUN_W-1:0] run_step         [        STEPS];
  logic        [             4:0] chunk_step       [        STEPS];
  logic        [    OFFSET_W-1:0] offset_r;
  logic        [    OFFSET_W-1:0] offset_nxt;

  logic        [             7:0] peek             [   PEEK_BYTES];
  logic        [       LEN_W-1:0] rem_r;
  logic        [       LEN_W-1:0] rem_nxt;
  logic        [      CLIP_W-1:0] rem_clip;
  logic        [      CLIP_W-1:0] room_clip;
  logic                           rem_above_r;
  logic                           rem_above_nxt;
  logic                           rem_above_step   [        STEPS];
  logic                           room_above_r;
  logic                           room_above_nxt;
  logic                           room_above_made  [        MADES];
  logic        [             5:0] consume;
  logic        [             5:0] step_bytes       [        STEPS];
  logic        [       LEN_W-1:0] ip_step          [        STEPS];
  logic        [       LEN_W-1:0] rem_step         [        STEPS];
  logic        [     WIN_IDX_W:0] avail_step       [        STEPS];
  logic        [     WIN_IDX_W:0] avail_base;
  logic        [     WIN_IDX_W:0] avail_two_at     [NIBBLE_VALUES];
  logic                           beat_take;
  logic                           err;
  cause_e                         cause;
  logic                           starved;
  step_e                          step;
  logic        [     WIN_IDX_W:0] beat_bytes;

  // sequence a at the token
  logic        [             3:0] lit_a;
  logic        [             3:0] mat_a;
  logic        [            15:0] off_a;
  logic                           off_zero_at      [NIBBLE_VALUES];
  logic                           off_begin_at     [NIBBLE_VALUES];
  logic        [             5:0] need_a;
  logic        [             7:0] ext_a;
  logic                           ext_ok_at        [NIBBLE_VALUES];
  logic                           ext_over_at      [NIBBLE_VALUES];
  logic        [      SIZE_W-1:0] match_a;

  // sequence b behind it
  logic        [             7:0] tok_b;
  logic        [             3:0] lit_b;
  logic        [             3:0] mat_b;
  logic        [            15:0] off_b;
  logic                           take_b;
  logic        [             5:0] bytes_two;
  logic        [             6:0] out_two;
  logic signed [     LIMIT_W-1:0] lits_avail;
  logic signed [     LIMIT_W-1:0] lits_rem;
  logic signed [     LIMIT_W-1:0] lits_room;
  logic signed [     LIMIT_W-1:0] lens_room;
  logic signed [     LIMIT_W-1:0] lits_room_at     [NIBBLE_VALUES];
  logic signed [     LIMIT_W-1:0] lens_room_at     [NIBBLE_VALUES];
  logic                           take_b_at        [NIBBLE_VALUES];
  logic        [             5:0] bytes_two_at     [NIBBLE_VALUES];
  logic        [             5:0] lens_two_at      [NIBBLE_VALUES];
  dseg_t                          seg_a;
  dseg_t                          seg_b;
  dseg_t                          seg_c;
  dseg_t                          seg_d;
  logic        [PUSH_COUNT_W-1:0] push_count;
  logic                           bchk_r;
  logic                           bchk_nxt;
  logic        [    OFFSET_W-1:0] bchk_off_r;
  logic        [      SIZE_W-1:0] bchk_reach_r;
  logic                           dict_on;
  logic        [    OFFSET_W-1:0] mark_off;
  logic        [    OFFSET_W-1:0] mark_off_r;
  logic        [             4:0] mark_lits;
  logic        [             4:0] mark_lits_r;
  logic        [      SIZE_W-1:0] mark_op_r;
  logic        [             1:0] mark_slot;
  logic                           late_err;

  // sequences c and d behind b
  logic                           ride_ok;
  logic                           rider_ok_at      [   RIDE_SPOTS];
  logic        [             1:0] rider_lits_at    [   RIDE_SPOTS];
  logic        [             5:0] rider_end_at     [   RIDE_SPOTS];
  logic        [             4:0] rider_out_at     [   RIDE_SPOTS];
  logic        [            15:0] rider_off_at     [   RIDE_SPOTS];
  logic        [            23:0] rider_data_at    [   RIDE_SPOTS];
  logic                           pair_ok_at       [   RIDE_SPOTS];
  logic        [             5:0] pair_end_at      [   RIDE_SPOTS];
  logic        [             5:0] pair_out_at      [   RIDE_SPOTS];
  logic        [             3:0] pair_more_at     [   RIDE_SPOTS];
  logic        [             1:0] pair_lits_at     [   RIDE_SPOTS];
  logic        [             4:0] pair_len_at      [   RIDE_SPOTS];
  logic        [            15:0] pair_off_at      [   RIDE_SPOTS];
  logic        [            23:0] pair_data_at     [   RIDE_SPOTS];
  logic                           take_c_at        [NIBBLE_VALUES];
  logic                           take_d_at        [NIBBLE_VALUES];
  logic        [             5:0] bytes_three_at   [NIBBLE_VALUES];
  logic        [             5:0] bytes_four_at    [NIBBLE_VALUES];
  logic        [             2:0] more_three_at    [NIBBLE_VALUES];
  logic        [             3:0] more_four_at     [NIBBLE_VALUES];
  logic        [             6:0] lens_three_at    [NIBBLE_VALUES];
  logic        [             6:0] lens_four_at     [NIBBLE_VALUES];
  logic        [     WIN_IDX_W:0] avail_three_at   [NIBBLE_VALUES];
  logic        [     WIN_IDX_W:0] avail_four_at    [NIBBLE_VALUES];
  logic                           take_c;
  logic                           take_d;
  logic        [             5:0] spot_c;
  logic        [             2:0] more_three;
  logic        [             3:0] more_four;
  logic        [             6:0] out_three;
  logic        [             6:0] out_four;

  // extension bytes and literal runs
  logic        [       RUN_W-1:0] run_sum;
  logic        [      CALC_W-1:0] ext_run;
  logic        [             4:0] chunk_r;
  logic        [             4:0] chunk_nxt;
  logic                           token_starved;
  logic                           token_last;
  logic        [            15:0] off_here;

  // spans: literal chunk after the token, offset after the last chunk
  logic                           match_long;
  logic                           head_more;
  logic                           head_short;
  logic        [             5:0] head_lits;
  logic        [             4:0] head_avail;
  logic        [             4:0] head_chunk;
  logic        [       RUN_W-1:0] head_run;
  logic        [             4:0] head_pick;
  logic                           head_long;
  logic        [            15:0] head_off_at      [   HEAD_PICKS];
  logic        [             7:0] head_ext_at      [   HEAD_PICKS];
  logic                           head_fits_at     [   HEAD_PICKS];
  logic                           head_begin_at    [   HEAD_PICKS];
  logic                           head_over_at     [   HEAD_PICKS];
  logic        [      SIZE_W-1:0] head_len_at      [   HEAD_PICKS];
  logic                           head_whole;
  logic        [            15:0] head_off;
  logic        [             7:0] head_ext;
  logic        [      SIZE_W-1:0] head_len;
  logic        [             5:0] head_need;
  logic        [            15:0] span_match_off;
  logic        [             5:0] tail_need;
  logic                           tail;
  logic        [            23:0] tail_bytes;
  logic                           offset_ext;
  logic        [            15:0] span_off;
  logic        [             7:0] span_ext;
  logic        [      CALC_W-1:0] span_room;
  logic        [      CALC_W-1:0] span_op;
  logic        [      SIZE_W-1:0] span_lits;
  logic        [      SIZE_W-1:0] span_match;
  logic        [      SIZE_W-1:0] span_len;
  logic        [             5:0] span;
  logic        [       RUN_W-1:0] span_run;

  // The window is kept with the token in byte 0, so decoding starts from a
  // register. It moves by the bytes a step takes at the end of the cycle.
  always_comb begin
    for (int i = 0; i < PEEK_BYTES; i++) begin
      peek[i] = win_r[8*i+:8];
    end
  end

  // The token checks compare sums below 512 bytes, so they see the room and
  // the remaining input clipped to nine bits instead of full-width compares.
  // Whether each lies above the clip is kept in a register, because the
  // wide compare and its fanout took a fifth of the cycle at the head of the
  // step decision.
  assign rem_clip = rem_above_r ? '1 : CLIP_W'(rem_r);
  assign room_clip = room_above_r ? '1 : CLIP_W'(room_r);

  // token step, sequence a
  assign lit_a = peek[0][7:4];
  assign mat_a = peek[0][3:0];
  assign off_a = {peek[2+lit_a], peek[1+lit_a]};
  // Checks against the page compare small sums with the room left, which is
  // kept in a register, so no adder over op sits in the token step.
  assign room = CALC_W'(room_r);
  assign sum_a = 6'(lit_a) + 6'(mat_a) + 6'(MIN_MATCH);
  assign need_a = (lit_a == 4'd15) ? 6'd2 : 6'd3 + 6'(lit_a);

  // token step, sequence b
  assign tok_b = peek[3+lit_a];
  assign lit_b = tok_b[7:4];
  assign mat_b = tok_b[3:0];
  assign off_b = {peek[5+lit_a+lit_b], peek[4+lit_a+lit_b]};
  assign reach_lit_b = op_r + SIZE_W'(sum_a) + SIZE_W'(lit_b) + dict_r;

  // limits on the bytes of sequence b, shared by the judgements below
  assign lits_avail = LIMIT_W'(avail_r) - LIMIT_W'(6);
  assign lits_rem = LIMIT_W'(rem_clip) - LIMIT_W'(6);

  // the room limits are formed for every match nibble and picked by mat_a
  always_comb begin
    for (int m = 0; m < NIBBLE_VALUES; m++) begin
      lits_room_at[m] = LIMIT_W'(room_clip) - LIMIT_W'(m + MIN_MATCH + MFLIMIT);
      lens_room_at[m] = LIMIT_W'(room_clip) - LIMIT_W'(m + 2 * MIN_MATCH + LAST_LITERALS);
    end
  end

  assign lits_room = lits_room_at[mat_a];
  assign lens_room = lens_room_at[mat_a];

  // Sequence b is judged for every literal count of sequence a at once, from
  // the window byte where its token would sit, and lit_a picks the result.
  always_comb begin
    logic [7:0] token;
    logic [5:0] lits;
    logic [5:0] lens;
    for (int j = 0; j < NIBBLE_VALUES; j++) begin
      token = peek[3+j];
      lits = 6'(j) + 6'(token[7:4]);
      lens = lits + 6'(token[3:0]);
      bytes_two_at[j] = lits + 6'd6;
      lens_two_at[j] = lens;
      take_b_at[j] = (token[7:4] != 4'd15) && (token[3:0] != 4'd15) &&
          ($signed(LIMIT_W'(lits)) <= lits_avail) && ($signed(LIMIT_W'(lits)) <= lits_rem) &&
          ($signed(LIMIT_W'(lits)) <= lits_room) && ($signed(LIMIT_W'(lens)) <= lens_room);
    end
  end

  assign take_b = (lit_a != 4'd15) && take_b_at[lit_a];
  assign bytes_two = bytes_two_at[lit_a];
  assign out_two = 7'(lens_two_at[lit_a]) + 7'(mat_a) + 7'(2 * MIN_MATCH);

  // Sequences c and d are taken only where no check can fail on them, from
  // registers and the window alone. The input left exceeds the window, so
  // neither is the last sequence, the room covers every match to the end of
  // d, and an offset within op_r reaches neither before the page nor into
  // the dictionary at any later position. Otherwise the next step decodes
  // them with the full checks.
  assign ride_ok = (rem_r > LEN_W'(WIN_BYTES)) && (room_r >= SIZE_W'(RIDE_ROOM));

  // A rider is judged at every window byte where its token can sit, once,
  // with the literal nibble of that byte picking the offset and the fill it
  // needs. Positions whose sequence runs past the peek never ride.
  always_comb begin
    logic [ 1:0] lits;
    logic [15:0] offset;
    logic [23:0] data;
    logic        held;
    for (int x = 0; x < RIDE_SPOTS; x++) begin
      rider_ok_at[x]   = 1'b0;
      rider_lits_at[x] = '0;
      rider_end_at[x]  = '0;
      rider_out_at[x]  = '0;
      rider_off_at[x]  = '0;
      rider_data_at[x] = '0;
    end
    for (int x = RIDE_FIRST; x + 2 < PEEK_BYTES; x++) begin
      lits   = peek[x][5:4];
      offset = '0;
      data   = '0;
      held   = 1'b0;
      for (int l = 0; l <= RIDE_LITS; l++) begin
        if (lits == 2'(l) && x + 2 + l < PEEK_BYTES) begin
          offset = {peek[x+2+l], peek[x+1+l]};
          held   = (avail_r >= 7'(x + 3 + l));
        end
      end
      for (int i = 0; i < RIDE_LITS; i++) begin
        if (x + 1 + i < PEEK_BYTES) begin
          data[8*i+:8] = peek[x+1+i];
        end
      end
      rider_ok_at[x] = held && (peek[x][7:6] == '0) && (peek[x][3:0] != 4'd15) && (offset != '0)
          && (SIZE_W'(offset) <= op_r);
      rider_lits_at[x] = lits;
      rider_end_at[x] = 6'(x + 3) + 6'(lits);
      rider_out_at[x] = 5'(lits) + 5'(peek[x][3:0]) + 5'(MIN_MATCH);
      rider_off_at[x] = offset;
      rider_data_at[x] = data;
    end
  end

  // d for every place of c, picked by the literal nibble of c
  always_comb begin
    for (int x = 0; x < RIDE_SPOTS; x++) begin
      pair_ok_at[x]   = 1'b0;
      pair_end_at[x]  = '0;
      pair_out_at[x]  = '0;
      pair_more_at[x] = '0;
      pair_lits_at[x] = '0;
      pair_len_at[x]  = '0;
      pair_off_at[x]  = '0;
      pair_data_at[x] = '0;
      for (int l = 0; l <= RIDE_LITS; l++) begin
        if (rider_lits_at[x] == 2'(l) && x + 3 + l < RIDE_SPOTS) begin
          pair_ok_at[x]   = rider_ok_at[x] && rider_ok_at[x+3+l];
          pair_end_at[x]  = rider_end_at[x+3+l];
          pair_out_at[x]  = 6'(rider_out_at[x]) + 6'(rider_out_at[x+3+l]);
          pair_more_at[x] = 4'(6 + l) + 4'(rider_lits_at[x+3+l]);
          pair_lits_at[x] = rider_lits_at[x+3+l];
          pair_len_at[x]  = rider_out_at[x+3+l];
          pair_off_at[x]  = rider_off_at[x+3+l];
          pair_data_at[x] = rider_data_at[x+3+l];
        end
      end
    end
  end

  // Sequence c sits at 6 + lit_a + lit_b, so the judgements are picked by
  // the literal nibble of b for every literal count of a, then by lit_a.
  always_comb begin
    logic [5:0] spot;
    for (int j = 0; j < NIBBLE_VALUES; j++) begin
      spot = 6'(RIDE_FIRST + j) + 6'(peek[3+j][7:4]);
      take_c_at[j] = take_b_at[j] && rider_ok_at[spot];
      take_d_at[j] = take_b_at[j] && pair_ok_at[spot];
      bytes_three_at[j] = rider_end_at[spot];
      bytes_four_at[j] = pair_end_at[spot];
      more_three_at[j] = 3'd3 + 3'(rider_lits_at[spot]);
      more_four_at[j] = pair_more_at[spot];
      lens_three_at[j] = 7'(lens_two_at[j]) + 7'(rider_out_at[spot]);
      lens_four_at[j] = 7'(lens_two_at[j]) + 7'(pair_out_at[spot]);
    end
  end

  assign take_c = (lit_a != 4'd15) && take_c_at[lit_a] && ride_ok;
  assign take_d = (lit_a != 4'd15) && take_d_at[lit_a] && ride_ok;
  assign more_three = more_three_at[lit_a];
  assign more_four = more_four_at[lit_a];
  assign out_three = lens_three_at[lit_a] + 7'(mat_a) + 7'(2 * MIN_MATCH);
  assign out_four = lens_four_at[lit_a] + 7'(mat_a) + 7'(2 * MIN_MATCH);

  // the place of c, for the riders' segments only
  assign spot_c = 6'(RIDE_FIRST) + 6'(lit_a) + 6'(lit_b);

  // An offset reaches before the page and the job's dictionary when it
  // exceeds the output position plus the dictionary's bytes. The dictionary
  // is taken off the offset instead, so the two sides of the compare are
  // formed in parallel and no sum follows the step decision.
  function automatic logic beyond(input logic [15:0] offset, input logic [SIZE_W-1:0] dict,
                                  input logic [CALC_W-1:0] bound);
    logic [CALC_W-1:0] rest;
    rest = CALC_W'(offset) - CALC_W'(dict);
    return !rest[CALC_W-1] && (rest > bound);
  endfunction

  // The offset of sequence a is checked for every literal count as well, so
  // the compare with the output position does not wait for the byte select.
  always_comb begin
    logic [15:0] offset;
    for (int j = 0; j < NIBBLE_VALUES; j++) begin
      offset = {peek[2+j], peek[1+j]};
      off_zero_at[j] = (offset == '0);
      off_begin_at[j] = beyond(offset, dict_r, CALC_W'(op_r) + CALC_W'(j));
    end
  end

  // A match nibble of 15 behind fewer than 15 literals takes its extension
  // byte in the token step when that byte is the last one and has arrived.
  always_comb begin
    for (int j = 0; j < NIBBLE_VALUES; j++) begin
      ext_ok_at[j] = (peek[3+j] != 8'hff) && (avail_r >= 7'(4 + j)) && (rem_clip >= CLIP_W'(4 + j));
      ext_over_at[j] = CLIP_W'(j + LONG_MATCH + LAST_LITERALS) + CLIP_W'(peek[3+j]) > room_clip;
    end
  end

  assign ext_a = peek[3+lit_a];
  assign match_a = (mat_a == 4'd15) ? SIZE_W'(LONG_MATCH) + SIZE_W'(ext_a)
                                    : SIZE_W'(CALC_W'(mat_a) + CALC_W'(MIN_MATCH));

  // one segment for each whole sequence
  assign seg_a = seq_seg(peek, 1, 5'(lit_a), off_a, match_a);
  assign seg_b = seq_seg(peek, 4 + int'(lit_a), 5'(lit_b), off_b,
                         SIZE_W'(CALC_W'(mat_b) + CALC_W'(MIN_MATCH)));

  always_comb begin
    seg_c = '0;
    seg_c.is_match = 1'b1;
    seg_c.lits = 5'(rider_lits_at[spot_c]);
    seg_c.len = SIZE_W'(rider_out_at[spot_c]);
    seg_c.offset = rider_off_at[spot_c];
    seg_c.data[23:0] = rider_data_at[spot_c];
    seg_d = '0;
    seg_d.is_match = 1'b1;
    seg_d.lits = 5'(pair_lits_at[spot_c]);
    seg_d.len = SIZE_W'(pair_len_at[spot_c]);
    seg_d.offset = pair_off_at[spot_c];
    seg_d.data[23:0] = pair_data_at[spot_c];
  end

  // The offset of a second sequence is checked in the next cycle, before
  // anything behind it. A failure there drops the pushes still held in the
  // queue and ends the job with that sequence's cause.
  assign late_err = bchk_r && ((bchk_off_r == '0) || (SIZE_W'(bchk_off_r) > bchk_reach_r));
  assign o_retract = late_err && !i_halt;

  // A match of a dictionary job whose first source byte lies before the page
  // is marked for the copy engine, which then reads it from copy A. The
  // compares are made a cycle after the push, from registers, and mark the
  // pushes still held at the queue input, to keep them off the window path.
  // The first match of a step is in slot 0, or in slot 1 behind a literal
  // segment of 16 bytes, and the queue drops a mark on a literal segment.
  // Sequence b is in slot 1. Sequences c and d reach no further back than
  // op_r, so they are never marked.
  assign dict_on = (dict_r != '0);

  always_comb begin
    case (state_r)
      PS_TOKEN: begin
        mark_off  = (lit_a == 4'd15) ? head_off : off_a;
        mark_lits = (lit_a == 4'd15) ? head_chunk : 5'(lit_a);
      end
      PS_LITERALS: begin
        mark_off  = span_off;
        mark_lits = chunk_r;
      end
      PS_OFFSET: begin
        mark_off  = off_here;
        mark_lits = '0;
      end
      default: begin
        mark_off  = offset_r;
        mark_lits = '0;
      end
    endcase
  end

  assign mark_slot = (mark_lits_r > 5'(LIT_BYTES)) ? 2'd1 : 2'd0;

  always_comb begin
    logic first;
    logic second;
    first  = (CALC_W'(mark_off_r) > CALC_W'(mark_op_r) + CALC_W'(mark_lits_r));
    second = bchk_r && (CALC_W'(bchk_off_r) + CALC_W'(dict_r) > CALC_W'(bchk_reach_r));
    for (int s = 0; s < SLOTS; s++) begin
      o_late_mark[s] = dict_on && ((first && (mark_slot == 2'(s)))
                                   || (second && (s == 1)));
    end
  end

  // extension bytes and literal chunks
  assign run_sum = (CALC_W'(run_r) + CALC_W'(peek[0]) > CALC_W'(RUN_MAX))
                 ? RUN_MAX : run_r + RUN_W'(peek[0]);
  assign ext_run = CALC_W'(run_sum);
  assign off_here = {peek[1], peek[0]};

  assign match_long = (match_nibble_r == 4'd15);

  // The token step of a literal nibble of 15 takes up to HEAD_LITS literals,
  // as many as the run and the fill allow. Runs of 15 to 31 end within them,
  // and are judged for every extension byte below 17 at once, from the
  // window bytes where the offset would sit, and the extension byte picks
  // the result.
  assign head_more = (peek[1] == 8'hff);
  assign head_short = (peek[1] < 8'(HEAD_RUNS));
  assign head_lits = 6'd15 + 6'(peek[1]);
  assign head_avail = (avail_r <= 7'd2) ? '0
                    : ((avail_r >= 7'(2 + HEAD_LITS)) ? 5'(HEAD_LITS) : 5'(avail_r - 7'd2));
  assign head_chunk = (head_short && (head_lits < 6'(head_avail))) ? 5'(head_lits) : head_avail;
  assign head_run = RUN_W'(15) + RUN_W'(peek[1]) - RUN_W'(head_chunk);
  assign head_long = (mat_a == 4'd15);
  assign head_pick = peek[1][4:0];

  always_comb begin
    for (int e = 0; e < HEAD_PICKS; e++) begin
      head_off_at[e]   = '0;
      head_ext_at[e]   = '0;
      head_len_at[e]   = '0;
      head_fits_at[e]  = 1'b0;
      head_begin_at[e] = 1'b0;
      head_over_at[e]  = 1'b0;
    end
    for (int e = 0; e < HEAD_RUNS; e++) begin
      head_off_at[e] = {peek[18+e], peek[17+e]};
      head_ext_at[e] = peek[19+e];
      head_len_at[e] = head_long ? SIZE_W'(LONG_MATCH) + SIZE_W'(peek[19+e])
                                 : SIZE_W'(mat_a) + SIZE_W'(MIN_MATCH);
      head_fits_at[e] = (avail_r >= 7'(19 + e) + 7'(head_long))
                     && (rem_clip >= CLIP_W'(19 + e) + CLIP_W'(head_long));
      head_begin_at[e] = beyond(head_off_at[e], dict_r, CALC_W'(op_r) + CALC_W'(15 + e));
      head_over_at[e] = CLIP_W'(15 + e + LAST_LITERALS) + CLIP_W'(head_len_at[e]) > room_clip;
    end
  end

  // The match is taken only when the offset and a first match extension
  // byte have arrived and lie within the stated length. Otherwise the
  // literals go alone and the later states make the same checks.
  assign head_whole = head_short && head_fits_at[head_pick];
  assign head_off = head_off_at[head_pick];
  assign head_ext = head_ext_at[head_pick];
  assign head_len = head_len_at[head_pick];
  assign head_need = head_lits + 6'd4 + 6'(head_long);

  // last literal chunk with the offset and a first match extension byte
  assign tail_need = 6'(chunk_r) + 6'd2 + 6'(match_long);
  assign tail = (run_r == RUN_W'(chunk_r)) && (7'(tail_need) <= avail_r)
             && (LEN_W'(tail_need) <= rem_r);
  assign tail_bytes = 24'(win_r >> (8 * chunk_r));
  assign offset_ext = match_long && (rem_r >= LEN_W'(3)) && (avail_r >= 7'd3);

  // match of a span step, behind the chunk in the literal state
  always_comb begin
    if (state_r == PS_LITERALS) begin
      span_off  = tail_bytes[15:0];
      span_ext  = tail_bytes[23:16];
      span_room = room - CALC_W'(chunk_r);
      span_op   = CALC_W'(op_r) + CALC_W'(chunk_r);
    end else begin
      span_off  = off_here;
      span_ext  = peek[2];
      span_room = room;
      span_op   = CALC_W'(op_r);
    end
  end

  assign span_match_off = (state_r == PS_TOKEN) ? head_off : span_off;
  assign span_len = match_long ? SIZE_W'(LONG_MATCH) + SIZE_W'(span_ext)
                               : SIZE_W'(match_nibble_r) + SIZE_W'(MIN_MATCH);

  // Input taken and output made by a span step. Its byte count comes from
  // registers and one compare, so the window shift starts early.
  always_comb begin
    span = '0;
    span_lits = '0;
    span_match = '0;
    case (state_r)
      PS_TOKEN: begin
        span = head_more ? 6'd2 : (head_whole ? head_need : 6'd2 + 6'(head_chunk));
        span_lits = head_more ? '0 : SIZE_W'(head_chunk);
        if (head_whole && !(head_long && head_ext == 8'hff)) begin
          span_match = head_len;
        end
      end

      PS_LITERALS: begin
        span = tail ? tail_need : 6'(chunk_r);
        span_lits = SIZE_W'(chunk_r);
        if (tail && !(match_long && span_ext == 8'hff)) begin
          span_match = span_len;
        end
      end

      PS_OFFSET: begin
        span = offset_ext ? 6'd3 : 6'd2;
        if (!match_long || (offset_ext && span_ext != 8'hff)) begin
          span_match = span_len;
        end
      end

      default: begin
      end
    endcase
  end

  function automatic dseg_t seq_seg(input logic [7:0] bytes[PEEK_BYTES], input int unsigned first,
                                    input logic [4:0] lits, input logic [15:0] offset,
                                    input logic [SIZE_W-1:0] length);
    dseg_t seg;
    seg = '0;
    seg.is_match = (length != '0);
    seg.lits = lits;
    seg.len = SIZE_W'(lits) + length;
    seg.offset = offset;
    for (int i = 0; i < LIT_BYTES; i++) begin
      if (first + i < PEEK_BYTES) begin
        seg.data[8*i+:8] = bytes[first+i];
      end
    end
    return seg;
  endfunction

  // one step of the decoding rules
  always_comb begin
    state_nxt = state_r;
    ip_nxt = ip_r;
    rem_nxt = rem_r;
    offset_nxt = offset_r;
    match_nibble_nxt = match_nibble_r;
    bchk_nxt = 1'b0;
    err = 1'b0;
    cause = CAUSE_NONE;
    starved = 1'b0;

    if (late_err) begin

      err   = 1'b1;

      cause = (bchk_off_r == '0) ? CAUSE_ZERO_OFFSET : CAUSE_OFFSET_BEGIN;

    end else if (!i_seg_room || i_halt) begin
      // hold
    end else begin
      case (state_r)
        PS_TOKEN: begin
          if (rem_clip == '0) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (token_starved) begin
            starved = 1'b1;
          end else if (lit_a == 4'd15) begin
            match_nibble_nxt = mat_a;
            if (rem_clip == CLIP_W'(1)) begin
              err   = 1'b1;
              cause = CAUSE_TRUNCATED;
            end else if (peek[1] == 8'hff) begin
              state_nxt = PS_LIT_EXT;
            end else if (CLIP_W'(15) + CLIP_W'(peek[1]) > room_clip) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end else if (CLIP_W'(2 + 15) + CLIP_W'(peek[1]) > rem_clip) begin
              err   = 1'b1;
              cause = CAUSE_IN_OVERRUN;
            end else if (!head_whole) begin
              state_nxt = (head_run == '0) ? PS_OFFSET : PS_LITERALS;
            end else if (head_off == '0) begin
              err   = 1'b1;
              cause = CAUSE_ZERO_OFFSET;
            end else if (head_long && head_ext == 8'hff) begin
              offset_nxt = head_off;
              state_nxt  = PS_MATCH_EXT;
            end else if (head_begin_at[head_pick]) begin
              err   = 1'b1;
              cause = CAUSE_OFFSET_BEGIN;
            end else if (CLIP_W'(15 + MFLIMIT) + CLIP_W'(peek[1]) > room_clip) begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end else if (head_over_at[head_pick]) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end
          end else if (CLIP_W'(lit_a) > room_clip) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else if (CLIP_W'(1) + CLIP_W'(lit_a) > rem_clip) begin
            err   = 1'b1;
            cause = CAUSE_IN_OVERRUN;
          end else if (CLIP_W'(1) + CLIP_W'(lit_a) == rem_clip) begin
            // last sequence, literals only
            if (CLIP_W'(lit_a) == room_clip) begin
              state_nxt = PS_DONE;
            end else begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end
          end else if (CLIP_W'(2) + CLIP_W'(lit_a) == rem_clip) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (off_zero_at[lit_a]) begin
            err   = 1'b1;
            cause = CAUSE_ZERO_OFFSET;
          end else if (mat_a == 4'd15) begin
            if (CLIP_W'(3) + CLIP_W'(lit_a) == rem_clip) begin
              err   = 1'b1;
              cause = CAUSE_TRUNCATED;
            end else if (!ext_ok_at[lit_a]) begin
              offset_nxt = off_a;
              state_nxt  = PS_MATCH_EXT;
            end else if (off_begin_at[lit_a]) begin
              err   = 1'b1;
              cause = CAUSE_OFFSET_BEGIN;
            end else if (CLIP_W'(lit_a) + CLIP_W'(MFLIMIT) > room_clip) begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end else if (ext_over_at[lit_a]) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end
          end else if (off_begin_at[lit_a]) begin
            err   = 1'b1;
            cause = CAUSE_OFFSET_BEGIN;
          end else if (CLIP_W'(lit_a) + CLIP_W'(MFLIMIT) > room_clip) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (CLIP_W'(sum_a) + CLIP_W'(LAST_LITERALS) > room_clip) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else begin
            bchk_nxt = take_b;
          end
        end

        PS_LIT_EXT: begin
          if (rem_r == '0) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r == '0) begin
            starved = 1'b1;
          end else if (peek[0] != 8'hff) begin
            if (ext_run > room) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end else if (CALC_W'(1) + ext_run > CALC_W'(rem_r)) begin
              err   = 1'b1;
              cause = CAUSE_IN_OVERRUN;
            end else begin
              state_nxt = PS_LITERALS;
            end
          end
        end

        PS_LITERALS: begin
          if (avail_r == '0) begin
            starved = 1'b1;
          end else if (tail) begin
            if (span_off == '0) begin
              err   = 1'b1;
              cause = CAUSE_ZERO_OFFSET;
            end else if (match_long && span_ext == 8'hff) begin
              offset_nxt = span_off;
              state_nxt  = PS_MATCH_EXT;
            end else if (beyond(span_off, dict_r, span_op)) begin
              err   = 1'b1;
              cause = CAUSE_OFFSET_BEGIN;
            end else if (CALC_W'(MFLIMIT) > span_room) begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end else if (CALC_W'(span_len) + CALC_W'(LAST_LITERALS) > span_room) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end else begin
              state_nxt = PS_TOKEN;
            end
          end else if (run_r == RUN_W'(chunk_r)) begin
            state_nxt = PS_OFFSET;
          end
        end

        PS_OFFSET: begin
          if (rem_r == '0) begin
            if (room_r == '0) begin
              state_nxt = PS_DONE;
            end else begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end
          end else if (rem_r < LEN_W'(2)) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r < 7'd2) begin
            starved = 1'b1;
          end else if (off_here == '0) begin
            err   = 1'b1;
            cause = CAUSE_ZERO_OFFSET;
          end else if (match_long && !(offset_ext && span_ext != 8'hff)) begin
            offset_nxt = off_here;
            state_nxt  = PS_MATCH_EXT;
          end else if (beyond(off_here, dict_r, CALC_W'(op_r))) begin
            err   = 1'b1;
            cause = CAUSE_OFFSET_BEGIN;
          end else if (CALC_W'(MFLIMIT) > room) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (CALC_W'(span_len) + CALC_W'(LAST_LITERALS) > room) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else begin
            state_nxt = PS_TOKEN;
          end
        end

        PS_MATCH_EXT: begin
          if (rem_r == '0) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r == '0) begin
            starved = 1'b1;
          end else if (peek[0] != 8'hff) begin
            if (beyond(offset_r, dict_r, CALC_W'(op_r))) begin
              err   = 1'b1;
              cause = CAUSE_OFFSET_BEGIN;
            end else if (CALC_W'(MFLIMIT) > room) begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end else if (ext_run + CALC_W'(LAST_LITERALS) > room) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end else begin
              state_nxt = PS_TOKEN;
            end
          end
        end

        default: begin
        end
      endcase
    end

    // nothing is consumed or pushed by a failing step
    rem_above_nxt = rem_above_r;
    if (err) begin
      state_nxt = PS_ERROR;
    end else begin
      ip_nxt = ip_step[step];
      rem_nxt = rem_step[step];
      rem_above_nxt = rem_above_step[step];
    end
  end

  // The step and the output it makes follow from the state and a few early
  // terms, without the checks, so the window shift does not wait for them. A
  // failing step still moves the window and the run, which are not read
  // again once the job has failed, and err alone holds the counters.
  assign token_starved = (avail_r == '0)
      || (7'(avail_r) < 7'((CLIP_W'(need_a) < rem_clip) ? CLIP_W'(need_a) : rem_clip));
  assign token_last = (CLIP_W'(1) + CLIP_W'(lit_a) == rem_clip);

  always_comb begin
    step = STEP_NONE;
    made = MADE_NONE;
    if (i_seg_room && !i_halt) begin
      case (state_r)
        PS_TOKEN: begin
          if (!token_starved) begin
            if (lit_a == 4'd15) begin
              step = STEP_SPAN;
              made = MADE_SPAN;
            end else if (token_last) begin
              step = STEP_LAST;
              made = MADE_LITS;
            end else if (mat_a == 4'd15 && ext_ok_at[lit_a]) begin
              step = STEP_ONE_EXT;
              made = MADE_ONE;
            end else if (mat_a == 4'd15) begin
              step = STEP_ONE;
              made = MADE_LITS;
            end else if (take_d) begin
              step = STEP_FOUR;
              made = MADE_FOUR;
            end else if (take_c) begin
              step = STEP_THREE;
              made = MADE_THREE;
            end else if (take_b) begin
              step = STEP_TWO;
              made = MADE_TWO;
            end else begin
              step = STEP_ONE;
              made = MADE_ONE;
            end
          end
        end

        PS_LIT_EXT: begin
          if (avail_r != '0) begin
            step = STEP_BYTE;
          end
        end

        PS_LITERALS: begin
          if (avail_r != '0) begin
            step = STEP_SPAN;
            made = MADE_SPAN;
          end
        end

        PS_OFFSET: begin
          if (rem_r != '0 && avail_r >= 7'd2) begin
            step = STEP_SPAN;
            made = MADE_SPAN;
          end
        end

        PS_MATCH_EXT: begin
          if (avail_r != '0) begin
            step = STEP_BYTE;
            made = (peek[0] == 8'hff) ? MADE_NONE : MADE_RUN;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Segments follow from the output the step makes. Each whole sequence is
  // one segment in the slot of its place in the step, so only the count
  // waits for the judgements of b, c and d.
  always_comb begin
    push_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      o_push_seg[s] = '0;
    end
    case (made)
      MADE_LITS: begin
        push_count = (lit_a != '0) ? 3'd1 : 3'd0;
        o_push_seg[0] = seq_seg(peek, 1, 5'(lit_a), '0, '0);
      end

      MADE_ONE, MADE_TWO, MADE_THREE, MADE_FOUR: begin
        case (made)
          MADE_TWO: push_count = 3'd2;
          MADE_THREE: push_count = 3'd3;
          MADE_FOUR: push_count = 3'd4;
          default: push_count = 3'd1;
        endcase
        o_push_seg[0] = seg_a;
        o_push_seg[1] = seg_b;
        o_push_seg[2] = seg_c;
        o_push_seg[3] = seg_d;
      end

      // a span's first 16 literals go alone when more follow in the step
      MADE_SPAN: begin
        push_count = 3'((span_lits != '0) || (span_match != '0)) + 3'(span_lits > SIZE_W'(LIT_BYTES));
        if (span_lits > SIZE_W'(LIT_BYTES)) begin
          o_push_seg[0] = seq_seg(peek, 2, 5'(LIT_BYTES), '0, '0);
          o_push_seg[1] = seq_seg(peek, 2 + LIT_BYTES, 5'(span_lits - SIZE_W'(LIT_BYTES)),
                                  span_match_off, span_match);
        end else begin
          o_push_seg[0] = seq_seg(peek, (state_r == PS_TOKEN) ? 2 : 0, 5'(span_lits), span_match_off,
                                  span_match);
        end
      end

      MADE_RUN: begin
        push_count = 3'd1;
        o_push_seg[0] = seq_seg(peek, 0, '0, offset_r, SIZE_W'(ext_run));
      end

      default: begin
      end
    endcase
  end

  assign o_push_count = err ? '0 : push_count;

  // Output position and room after each kind of step, formed beside the
  // decoding like the input position, which only picks one. The sums carry
  // the keep attribute, because synthesis otherwise shares one adder behind
  // the pick, which put the step decision in front of a 17-bit carry.
  assign made_bytes[MADE_NONE] = '0;
  assign made_bytes[MADE_LITS] = SIZE_W'(lit_a);
  assign made_bytes[MADE_ONE] = SIZE_W'(lit_a) + match_a;
  assign made_bytes[MADE_TWO] = SIZE_W'(out_two);
  assign made_bytes[MADE_SPAN] = span_lits + span_match;
  assign made_bytes[MADE_RUN] = SIZE_W'(run_sum);
  assign made_bytes[MADE_THREE] = SIZE_W'(out_three);
  assign made_bytes[MADE_FOUR] = SIZE_W'(out_four);

  always_comb begin
    for (int k = 0; k < MADES; k++) begin
      op_made[k] = op_r + made_bytes[k];
      room_made[k] = room_r - made_bytes[k];
      room_above_made[k] = (room_made[k] > SIZE_W'(2 ** CLIP_W - 1));
    end
  end

  assign op_nxt = err ? op_r : op_made[made];
  assign room_nxt = err ? room_r : room_made[made];
  assign room_above_nxt = err ? room_above_r : room_above_made[made];

  // window refill, one beat once no more than a beat is held
  assign beat_take = i_beat_valid && (avail_r <= 7'(BEAT_BYTES)) && (state_r != PS_IDLE)
                  && (state_r != PS_ERROR) && !i_halt;
  assign o_beat_ready = beat_take;
  // Every step takes one of a few byte counts. The sums for each are formed
  // beside the decoding, which only picks one, so no adder follows the
  // decision that a second sequence is taken.
  assign beat_bytes = beat_take ? 7'(BEAT_BYTES) - 7'(skip_r) : '0;
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      step_bytes[k] = '0;
    end
    step_bytes[STEP_BYTE] = 6'd1;
    step_bytes[STEP_SPAN] = span;
    step_bytes[STEP_LAST] = 6'd1 + 6'(lit_a);
    step_bytes[STEP_ONE] = 6'd3 + 6'(lit_a);
    step_bytes[STEP_TWO] = bytes_two;
    step_bytes[STEP_ONE_EXT] = 6'd4 + 6'(lit_a);
    step_bytes[STEP_THREE] = bytes_three_at[lit_a];
    step_bytes[STEP_FOUR] = bytes_four_at[lit_a];
  end

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      ip_step[k] = ip_r + LEN_W'(step_bytes[k]);
      rem_step[k] = rem_r - LEN_W'(step_bytes[k]);
      rem_above_step[k] = (rem_step[k] > LEN_W'(2 ** CLIP_W - 1));
      avail_step[k] = avail_base - 7'(step_bytes[k]);
    end
    avail_step[STEP_TWO] = avail_two_at[lit_a];
    avail_step[STEP_THREE] = avail_three_at[lit_a];
    avail_step[STEP_FOUR] = avail_four_at[lit_a];
  end

  // The fill after two to four sequences is formed for every literal count
  // of the first, as the decision is, to keep a subtractor from following it.
  assign avail_base = avail_r + beat_bytes;
  always_comb begin
    for (int j = 0; j < NIBBLE_VALUES; j++) begin
      avail_two_at[j] = avail_base - 7'(bytes_two_at[j]);
      avail_three_at[j] = avail_base - 7'(bytes_three_at[j]);
      avail_four_at[j] = avail_base - 7'(bytes_four_at[j]);
    end
  end

  assign consume   = err ? '0 : step_bytes[step];
  assign avail_nxt = err ? avail_base : avail_step[step];

  // A span step that ends on an extension byte of 255 leaves the run of a
  // match extension with that byte added.
  always_comb begin
    if (state_r == PS_TOKEN) begin
      span_run = head_more ? RUN_W'(15 + 255) : ((head_whole && head_long) ? RUN_W'(LONG_MATCH + 255)
                                                                           : head_run);
    end else if ((state_r == PS_LITERALS) ? (tail && match_long) : offset_ext) begin
      span_run = RUN_W'(LONG_MATCH + 255);
    end else if (state_r == PS_LITERALS) begin
      span_run = run_r - RUN_W'(chunk_r);
    end else begin
      span_run = match_long ? RUN_W'(LONG_MATCH) : run_r;
    end
  end

  // run length after each kind of step
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      run_step[k] = run_r;
    end
    run_step[STEP_BYTE] = run_sum;
    run_step[STEP_SPAN] = span_run;
    run_step[STEP_ONE]  = (mat_a == 4'd15) ? RUN_W'(LONG_MATCH) : run_r;
  end

  // The literal chunk of the next cycle is formed for each kind of step from
  // the run and fill after it, so the chunk shift starts from a register.
  // After a failing step the fill is held and the chunk is left stale, as the
  // job has ended.
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      chunk_step[k] = 5'(LIT_BYTES);
      if (run_step[k] < RUN_W'(LIT_BYTES)) begin
        chunk_step[k] = 5'(run_step[k]);
      end
      if (avail_step[k] < 7'(chunk_step[k])) begin
        chunk_step[k] = 5'(avail_step[k]);
      end
    end
  end

  assign run_nxt = run_step[step];
  assign chunk_nxt = chunk_step[step];

  // A new beat lands behind the bytes still held, and the first one drops
  // the bytes before the source. Both moves are one shift of the beat from
  // the upper half of the window, because two shifts in a row did not fit
  // in front of the step shift. The skipped bytes fall below the held ones.
  assign beat_shift = 6'(BEAT_BYTES) + 6'(skip_r) - 6'(avail_r);

  always_comb begin
    logic [WIN_W-1:0] keep;
    logic [WIN_W-1:0] beat;
    keep = ~({WIN_W{1'b1}} << (8 * avail_r));
    beat = {i_beat_data, {DATA_W{1'b0}}} >> (8 * beat_shift);
    win_merged = beat_take ? ((win_r & keep) | (beat & ~keep)) : win_r;
  end

  // windows after each step that can take a variable count
  assign win_last = win_merged >> (8 * (5'd1 + 5'(lit_a)));
  assign win_one = win_last >> 16;
  assign win_one_ext = win_last >> 24;
  assign win_three = win_two >> (8 * more_three);
  assign win_four = win_two >> (8 * more_four);
  assign win_two = win_merged >> (8 * bytes_two);

  // The literal chunk is shifted by an amount from registers alone. The
  // extension byte and the tail only pick a short shift behind it, because
  // their compares do not fit in front of the chunk shift.
  assign lits_shift = (state_r == PS_TOKEN) ? 6'd2 + 6'(head_chunk) : 6'(chunk_r);
  assign win_lits = win_merged >> (8 * lits_shift);

  always_comb begin
    case (state_r)
      PS_TOKEN:
      win_span = head_more ? (win_merged >> 16)
               : (!head_whole ? win_lits : (head_long ? (win_lits >> 24) : (win_lits >> 16)));
      PS_LITERALS: win_span = !tail ? win_lits : (match_long ? (win_lits >> 24) : (win_lits >> 16));
      default: win_span = offset_ext ? (win_merged >> 24) : (win_merged >> 16);
    endcase
  end

  always_comb begin
    case (step)
      STEP_BYTE:    win_nxt = win_merged >> 8;
      STEP_SPAN:    win_nxt = win_span;
      STEP_LAST:    win_nxt = win_last;
      STEP_ONE:     win_nxt = win_one;
      STEP_ONE_EXT: win_nxt = win_one_ext;
      STEP_TWO:     win_nxt = win_two;
      STEP_THREE:   win_nxt = win_three;
      STEP_FOUR:    win_nxt = win_four;
      default:      win_nxt = win_merged;
    endcase
  end

  // window data, not reset
  always_ff @(posedge i_clk) begin
    win_r <= win_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PS_IDLE;
      avail_r <= '0;
      skip_r <= '0;
      len_r <= '0;
      page_r <= '0;
      ip_r <= '0;
      rem_r <= '0;
      rem_above_r <= 1'b0;
      op_r <= '0;
      dict_r <= '0;
      room_r <= '0;
      room_above_r <= 1'b0;
      run_r <= '0;
      chunk_r <= '0;
      offset_r <= '0;
      match_nibble_r <= '0;
      bchk_r <= 1'b0;
      bchk_off_r <= '0;
      bchk_reach_r <= '0;
      mark_off_r <= '0;
      mark_lits_r <= '0;
      mark_op_r <= '0;
    end else if (i_start) begin
      state_r <= PS_TOKEN;
      avail_r <= '0;
      skip_r <= i_head;
      len_r <= i_src_len;
      page_r <= i_page_size;
      ip_r <= '0;
      rem_r <= i_src_len;
      rem_above_r <= (i_src_len > LEN_W'(2 ** CLIP_W - 1));
      op_r <= '0;
      dict_r <= i_dict_bytes;
      room_r <= i_page_size;
      room_above_r <= (i_page_size > SIZE_W'(2 ** CLIP_W - 1));
      run_r <= '0;
      chunk_r <= '0;
      offset_r <= '0;
      match_nibble_r <= '0;
      bchk_r <= 1'b0;
      mark_off_r <= '0;
    end else if (i_halt) begin
      if (state_r != PS_IDLE) begin
        state_r <= PS_ERROR;
      end
    end else begin
      state_r <= state_nxt;
      avail_r <= avail_nxt;
      ip_r <= ip_nxt;
      rem_r <= rem_nxt;
      rem_above_r <= rem_above_nxt;
      op_r <= op_nxt;
      room_r <= room_nxt;
      room_above_r <= room_above_nxt;
      run_r <= run_nxt;
      chunk_r <= chunk_nxt;
      offset_r <= offset_nxt;
      match_nibble_r <= match_nibble_nxt;
      bchk_r <= bchk_nxt;
      bchk_off_r <= off_b;
      bchk_reach_r <= reach_lit_b;
      mark_off_r <= mark_off;
      mark_lits_r <= mark_lits;
      mark_op_r <= op_r;
      if (beat_take) begin
        skip_r <= '0;
      end
    end
  end

  assign o_done = (state_r == PS_DONE);
  assign o_err_valid = err && !i_halt;
  assign o_err_cause = cause;
  assign o_starved = starved;
  assign o_ip = ip_r;

`ifndef SYNTHESIS
  function automatic logic segments_consistent(input logic [PUSH_COUNT_W-1:0] count,
                                               input dseg_t segs[SLOTS]);
    logic good;
    good = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (s < int'(count)) begin
        good &= (32'(segs[s].lits) <= LIT_BYTES);
        if (segs[s].is_match) begin
          good &= (32'(segs[s].len) >= 32'(segs[s].lits) + MIN_MATCH);
        end else begin
          good &= (segs[s].lits != '0) && (32'(segs[s].len) == 32'(segs[s].lits));
        end
        // a literal-only segment ends the step's pushes
        if (!segs[s].is_match && s + 1 < int'(count)) begin
          good &= (32'(segs[s].lits) == LIT_BYTES);
        end
      end
    end
    return good;
  endfunction

  a_ip_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != PS_IDLE |-> ip_r <= len_r);

  a_room_tracks_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != PS_IDLE |-> 32'(room_r) + 32'(op_r) == 32'(page_r));

  a_clips_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != PS_IDLE |-> rem_above_r == (32'(rem_r) >= 2 ** CLIP_W)
        && room_above_r == (32'(room_r) >= 2 ** CLIP_W));

  a_dict_within_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(dict_r) <= DICT_MAX);

  a_op_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != PS_IDLE |-> op_r <= page_r);

  a_consume_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 7'(consume) <= avail_r);

  a_consume_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LEN_W'(consume) <= rem_r);

  a_rem_tracks_ip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != PS_IDLE |-> 32'(rem_r) + 32'(ip_r) == 32'(len_r));

  a_skip_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r != '0 |-> avail_r == '0);

  a_avail_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(avail_r) <= WIN_BYTES);

  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_count != '0 |-> i_seg_room);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {PS_TOKEN, PS_LIT_EXT, PS_LITERALS, PS_MATCH_EXT}) && i_seg_room && !i_halt
    && !starved && !err |-> consume != '0);

  a_chunk_is_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != PS_ERROR |-> 32'(chunk_r) == ((32'(run_r) < 32'(avail_r))
        ? ((32'(run_r) < LIT_BYTES) ? 32'(run_r) : LIT_BYTES)
        : ((32'(avail_r) < LIT_BYTES) ? 32'(avail_r) : LIT_BYTES)));

  a_step_without_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err |-> o_push_count == '0 && ip_nxt == ip_r && avail_nxt == avail_base);

  a_mark_needs_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dict_r == '0 |-> o_late_mark == '0);

  a_head_within_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_TOKEN && step == STEP_SPAN && !err |-> lit_a == 4'd15
        && 32'(span) <= 32'(avail_r) && (head_more ? span_lits == '0 : 32'(span_lits) <= 32'(head_chunk))
        && 32'(span_lits) <= HEAD_LITS);

  a_tail_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_LITERALS && step == STEP_SPAN && span_match != '0 |-> tail && run_r == RUN_W'(chunk_r));

  a_offset_ext_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_ext |-> match_long);

  a_one_ext_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step == STEP_ONE_EXT |-> state_r == PS_TOKEN && lit_a != 4'd15 && mat_a == 4'd15 && ext_a != 8'hff
        && 7'(4 + lit_a) <= avail_r);

  a_head_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_TOKEN && step == STEP_SPAN && head_whole |-> lit_a == 4'd15
        && 32'(peek[1]) < HEAD_RUNS && 32'(span) == 32'(peek[1]) + 19 + 32'(mat_a == 4'd15)
        && 7'(span) <= avail_r && LEN_W'(span) <= rem_r);

  a_push_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_push_count) <= SLOTS);

  a_ride_c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step == STEP_THREE || step == STEP_FOUR |-> state_r == PS_TOKEN && take_b && lit_a != 4'd15
        && mat_a != 4'd15 && spot_c == 6'(RIDE_FIRST) + 6'(lit_a) + 6'(lit_b) && peek[spot_c][7:4] <= 4'(RIDE_LITS)
        && peek[spot_c][3:0] != 4'd15 && 32'(spot_c) + 3 + 32'(peek[spot_c][7:4]) <= 32'(avail_r)
        && 32'(spot_c) + 3 + 32'(peek[spot_c][7:4]) <= PEEK_BYTES
        && 32'(rem_r) > WIN_BYTES && 32'(room_r) >= RIDE_ROOM && seg_c.offset != '0
        && SIZE_W'(seg_c.offset) <= op_r
        && 32'(step_bytes[STEP_THREE]) == 32'(spot_c) + 3 + 32'(peek[spot_c][7:4]));

  a_ride_d :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step == STEP_FOUR |-> peek[spot_c+6'd3+6'(peek[spot_c][5:4])][7:4] <= 4'(RIDE_LITS)
        && peek[spot_c+6'd3+6'(peek[spot_c][5:4])][3:0] != 4'd15
        && 32'(step_bytes[STEP_FOUR]) == 32'(spot_c) + 6 + 32'(seg_c.lits) + 32'(seg_d.lits)
        && 32'(step_bytes[STEP_FOUR]) <= 32'(avail_r) && 32'(step_bytes[STEP_FOUR]) <= PEEK_BYTES
        && seg_d.offset != '0 && SIZE_W'(seg_d.offset) <= op_r);

  // riders carry at most three literals and make what their tokens say
  a_ride_lits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made == MADE_THREE || made == MADE_FOUR |-> 32'(o_push_seg[2].lits) <= RIDE_LITS
        && (made == MADE_THREE || 32'(o_push_seg[3].lits) <= RIDE_LITS)
        && 32'(made_bytes[made]) == 32'(o_push_seg[0].len) + 32'(o_push_seg[1].len)
           + 32'(o_push_seg[2].len) + ((made == MADE_FOUR) ? 32'(o_push_seg[3].len) : 0));

  a_ride_short_of_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made == MADE_THREE || made == MADE_FOUR |-> 32'(made_bytes[made]) + LAST_LITERALS <= 32'(room_r)
        && 32'(step_bytes[step]) < 32'(rem_r));

  // the last riding match starts at or before N - 12
  a_ride_match_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    made == MADE_THREE || made == MADE_FOUR |-> 32'(made_bytes[made]) + MFLIMIT <= 32'(room_r)
        + ((made == MADE_FOUR) ? 32'(seg_d.len) - 32'(seg_d.lits) : 32'(seg_c.len) - 32'(seg_c.lits)));

  // riding matches sit in slots 2 and 3 and are never marked
  a_ride_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (made == MADE_THREE || made == MADE_FOUR) && o_push_count != '0 && !i_halt
    |=> o_late_mark[3:2] == '0);

  // every segment holds 1 to 16 literals or a match, and its length counts both
  a_segment_lengths :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    segments_consistent(o_push_count, o_push_seg));

  // the first match of a step is in slot 0, or in slot 1 behind 16 literals
  a_mark_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_late_mark[1] && !bchk_r |-> mark_lits_r > 5'(LIT_BYTES));

  a_made_within_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !err && i_seg_room && !i_halt |-> 32'(made_bytes[made]) <= 32'(room_r));

  a_done_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_DONE |-> ip_r == len_r && op_r == page_r);
`endif

endmodule
