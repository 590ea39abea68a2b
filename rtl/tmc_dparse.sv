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

    input  logic              i_beat_valid,
    input  logic [DATA_W-1:0] i_beat_data,
    output logic              o_beat_ready,

    input  logic                     i_seg_room,
    output logic  [PUSH_COUNT_W-1:0] o_push_count,
    output dseg_t                    o_push_seg  [SLOTS],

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
  typedef enum logic [2:0] {
    STEP_NONE  = 3'd0,
    STEP_BYTE  = 3'd1,
    STEP_PAIR  = 3'd2,
    STEP_LAST  = 3'd3,
    STEP_ONE   = 3'd4,
    STEP_TWO   = 3'd5,
    STEP_CHUNK = 3'd6
  } step_e;

  localparam int unsigned CALC_W = RUN_W + 2;
  localparam int unsigned STEPS = 8;
  localparam int unsigned WIN_W = 8 * WIN_BYTES;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  pstate_e                    state_r;
  pstate_e                    state_nxt;
  logic    [       WIN_W-1:0] win_r;
  logic    [       WIN_W-1:0] win_merged;
  logic    [       WIN_W-1:0] win_last;
  logic    [       WIN_W-1:0] win_one;
  logic    [       WIN_W-1:0] win_two;
  logic    [       WIN_W-1:0] win_chunk;
  logic    [       WIN_W-1:0] win_nxt;
  logic    [     WIN_IDX_W:0] avail_r;
  logic    [     WIN_IDX_W:0] avail_nxt;
  logic                       first_beat_r;
  logic    [  BEAT_OFS_W-1:0] head_r;
  logic    [       LEN_W-1:0] len_r;
  logic    [      SIZE_W-1:0] page_r;
  logic    [       LEN_W-1:0] ip_r;
  logic    [       LEN_W-1:0] ip_nxt;
  logic    [      SIZE_W-1:0] op_r;
  logic    [      SIZE_W-1:0] room_r;
  logic    [      SIZE_W-1:0] room_nxt;
  logic    [      CALC_W-1:0] room;
  logic    [             5:0] sum_a;
  logic    [             5:0] sum_b;
  logic    [      SIZE_W-1:0] op_nxt;
  logic    [             3:0] match_nibble_r;
  logic    [             3:0] match_nibble_nxt;
  logic    [       RUN_W-1:0] run_r;
  logic    [       RUN_W-1:0] run_nxt;
  logic    [    OFFSET_W-1:0] offset_r;
  logic    [    OFFSET_W-1:0] offset_nxt;

  logic    [             7:0] peek             [PEEK_BYTES];
  logic    [       LEN_W-1:0] rem;
  logic    [             5:0] consume;
  logic    [             5:0] step_bytes       [     STEPS];
  logic    [       LEN_W-1:0] ip_step          [     STEPS];
  logic    [     WIN_IDX_W:0] avail_step       [     STEPS];
  logic                       beat_take;
  logic                       err;
  cause_e                     cause;
  logic                       starved;
  step_e                      step;
  logic    [     WIN_IDX_W:0] beat_bytes;

  // sequence a at the token
  logic    [             3:0] lit_a;
  logic    [             3:0] mat_a;
  logic    [            15:0] off_a;
  logic    [      CALC_W-1:0] op_lit_a;
  logic    [             5:0] need_a;

  // sequence b behind it
  logic    [             7:0] tok_b;
  logic    [             3:0] lit_b;
  logic    [             3:0] mat_b;
  logic    [            15:0] off_b;
  logic    [      CALC_W-1:0] op_b;
  logic    [      CALC_W-1:0] op_lit_b;
  logic    [       LEN_W-1:0] rem_b;
  logic                       take_b;
  dseg_t                      seg_a_match;
  dseg_t                      seg_b_match;
  dseg_t                      seg_b_first;
  dseg_t                      seg_b_second;
  logic    [PUSH_COUNT_W-1:0] count_one;
  logic    [PUSH_COUNT_W-1:0] count_two;
  logic                       bchk_r;
  logic                       bchk_nxt;
  logic    [    OFFSET_W-1:0] bchk_off_r;
  logic    [      SIZE_W-1:0] bchk_op_r;
  logic                       late_err;

  // extension bytes and literal runs
  logic    [       RUN_W-1:0] run_sum;
  logic    [      CALC_W-1:0] ext_run;
  logic    [             4:0] lit_chunk;
  logic    [            15:0] off_here;

  // The window is kept with the token in byte 0, so decoding starts from a
  // register. It moves by the bytes a step takes at the end of the cycle.
  always_comb begin
    for (int i = 0; i < PEEK_BYTES; i++) begin
      peek[i] = win_r[8*i+:8];
    end
  end

  assign rem = len_r - ip_r;

  // token step, sequence a
  assign lit_a = peek[0][7:4];
  assign mat_a = peek[0][3:0];
  assign off_a = {peek[2+lit_a], peek[1+lit_a]};
  // Checks against the page compare small sums with the room left, which is
  // kept in a register, so no adder over op sits in the token step.
  assign room = CALC_W'(room_r);
  assign sum_a = 6'(lit_a) + 6'(mat_a) + 6'(MIN_MATCH);
  assign sum_b = sum_a + 6'(lit_b);
  assign op_lit_a = CALC_W'(op_r) + CALC_W'(lit_a);
  assign need_a = (lit_a == 4'd15) ? 6'd2 : 6'd3 + 6'(lit_a);

  // token step, sequence b
  assign tok_b = peek[3+lit_a];
  assign lit_b = tok_b[7:4];
  assign mat_b = tok_b[3:0];
  assign off_b = {peek[5+lit_a+lit_b], peek[4+lit_a+lit_b]};
  assign op_b = op_lit_a + CALC_W'(mat_a) + CALC_W'(MIN_MATCH);
  assign op_lit_b = op_b + CALC_W'(lit_b);
  assign rem_b = rem - LEN_W'(3) - LEN_W'(lit_a);

  assign take_b = (lit_b != 4'd15) && (mat_b != 4'd15)
               && (7'(avail_r) >= 7'd6 + 7'(lit_a) + 7'(lit_b))
               && (rem_b >= LEN_W'(3) + LEN_W'(lit_b))
               && (CALC_W'(sum_b) + CALC_W'(MFLIMIT) <= room)
               && (CALC_W'(sum_b) + CALC_W'(mat_b) + CALC_W'(MIN_MATCH + LAST_LITERALS) <= room);



  // segments of a whole sequence a and of sequence b
  assign seg_a_match = match_seg(off_a, SIZE_W'(CALC_W'(mat_a) + CALC_W'(MIN_MATCH)));
  assign seg_b_match = match_seg(off_b, SIZE_W'(CALC_W'(mat_b) + CALC_W'(MIN_MATCH)));
  assign seg_b_first = (lit_b != '0) ? lit_seg(peek, 4 + int'(lit_a), 5'(lit_b)) : seg_b_match;
  assign seg_b_second = seg_b_match;
  assign count_one = (lit_a != '0) ? 3'd2 : 3'd1;
  assign count_two = count_one + ((lit_b != '0) ? 3'd2 : 3'd1);
  // The offset of a second sequence is checked in the next cycle, before
  // anything behind it. A failure there drops the pushes still held in the
  // queue and ends the job with that sequence's cause.
  assign late_err  = bchk_r && ((bchk_off_r == '0) || (SIZE_W'(bchk_off_r) > bchk_op_r)
                                || (bchk_off_r[OFFSET_W-1:SIZE_W] != '0));
  assign o_retract = late_err && !i_halt;

  // extension bytes and literal chunks
  assign run_sum = (CALC_W'(run_r) + CALC_W'(peek[0]) > CALC_W'(RUN_MAX))
                 ? RUN_MAX : run_r + RUN_W'(peek[0]);
  assign ext_run = CALC_W'(run_sum);
  assign off_here = {peek[1], peek[0]};
  always_comb begin
    lit_chunk = 5'(LIT_BYTES);
    if (CALC_W'(run_r) < CALC_W'(lit_chunk)) begin
      lit_chunk = 5'(run_r);
    end
    if (7'(avail_r) < 7'(lit_chunk)) begin
      lit_chunk = 5'(avail_r);
    end
  end

  function automatic dseg_t lit_seg(input logic [7:0] bytes[PEEK_BYTES], input int unsigned first,
                                    input logic [4:0] count);
    dseg_t seg;
    seg = '0;
    seg.len = SIZE_W'(count);
    for (int i = 0; i < LIT_BYTES; i++) begin
      if (first + i < PEEK_BYTES) begin
        seg.data[8*i+:8] = bytes[first+i];
      end
    end
    return seg;
  endfunction

  function automatic dseg_t match_seg(input logic [15:0] offset, input logic [SIZE_W-1:0] length);
    dseg_t seg;
    seg = '0;
    seg.is_match = 1'b1;
    seg.len = length;
    seg.offset = offset;
    return seg;
  endfunction

  // one step of the decoding rules
  always_comb begin
    state_nxt = state_r;
    ip_nxt = ip_r;
    op_nxt = op_r;
    room_nxt = room_r;
    run_nxt = run_r;
    offset_nxt = offset_r;
    match_nibble_nxt = match_nibble_r;
    step = STEP_NONE;
    bchk_nxt = 1'b0;
    err = 1'b0;
    cause = CAUSE_NONE;
    starved = 1'b0;
    o_push_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      o_push_seg[s] = '0;
    end

    if (late_err) begin

      err   = 1'b1;

      cause = (bchk_off_r == '0) ? CAUSE_ZERO_OFFSET : CAUSE_OFFSET_BEGIN;

    end else if (!i_seg_room || i_halt) begin
      // hold
    end else begin
      case (state_r)
        PS_TOKEN: begin
          if (rem == '0) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (avail_r == '0) begin
            starved = 1'b1;
          end else if (7'(avail_r) < 7'((LEN_W'(need_a) < rem) ? LEN_W'(need_a) : rem)) begin
            starved = 1'b1;
          end else if (lit_a == 4'd15) begin
            match_nibble_nxt = mat_a;
            if (rem == LEN_W'(1)) begin
              err   = 1'b1;
              cause = CAUSE_TRUNCATED;
            end else if (peek[1] == 8'hff) begin
              step = STEP_PAIR;
              run_nxt = RUN_W'(15 + 255);
              state_nxt = PS_LIT_EXT;
            end else if (CALC_W'(15) + CALC_W'(peek[1]) > room) begin
              err   = 1'b1;
              cause = CAUSE_OUT_OVERRUN;
            end else if (CALC_W'(ip_r) + CALC_W'(2 + 15) + CALC_W'(peek[1]) > CALC_W'(len_r)) begin
              err   = 1'b1;
              cause = CAUSE_IN_OVERRUN;
            end else begin
              step = STEP_PAIR;
              run_nxt = RUN_W'(15) + RUN_W'(peek[1]);
              state_nxt = PS_LITERALS;
            end
          end else if (CALC_W'(lit_a) > room) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else if (LEN_W'(1) + LEN_W'(lit_a) > rem) begin
            err   = 1'b1;
            cause = CAUSE_IN_OVERRUN;
          end else if (LEN_W'(1) + LEN_W'(lit_a) == rem) begin
            // last sequence, literals only
            step = STEP_LAST;
            op_nxt = SIZE_W'(op_lit_a);
            room_nxt = room_r - SIZE_W'(lit_a);
            if (lit_a != '0) begin
              o_push_count  = 3'd1;
              o_push_seg[0] = lit_seg(peek, 1, 5'(lit_a));
            end
            if (CALC_W'(lit_a) == room) begin
              state_nxt = PS_DONE;
            end else begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end
          end else if (LEN_W'(2) + LEN_W'(lit_a) == rem) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (off_a == '0) begin
            err   = 1'b1;
            cause = CAUSE_ZERO_OFFSET;
          end else if (mat_a == 4'd15) begin
            if (LEN_W'(3) + LEN_W'(lit_a) == rem) begin
              err   = 1'b1;
              cause = CAUSE_TRUNCATED;
            end else begin
              step = STEP_ONE;
              op_nxt = SIZE_W'(op_lit_a);
              room_nxt = room_r - SIZE_W'(lit_a);
              offset_nxt = off_a;
              run_nxt = RUN_W'(15 + MIN_MATCH);
              state_nxt = PS_MATCH_EXT;
              if (lit_a != '0) begin
                o_push_count  = 3'd1;
                o_push_seg[0] = lit_seg(peek, 1, 5'(lit_a));
              end
            end
          end else if (CALC_W'(off_a) > op_lit_a) begin
            err   = 1'b1;
            cause = CAUSE_OFFSET_BEGIN;
          end else if (CALC_W'(lit_a) + CALC_W'(MFLIMIT) > room) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (CALC_W'(sum_a) + CALC_W'(LAST_LITERALS) > room) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else begin
            // Sequence b rides along when it needs no extension byte and
            // passes its checks. Its segments sit behind a's either way, so
            // only the count waits for that decision.
            o_push_seg[0] = (lit_a != '0) ? lit_seg(peek, 1, 5'(lit_a)) : seg_a_match;
            o_push_seg[1] = (lit_a != '0) ? seg_a_match : seg_b_first;
            o_push_seg[2] = (lit_a != '0) ? seg_b_first : seg_b_second;
            o_push_seg[3] = seg_b_second;
            o_push_count  = take_b ? count_two : count_one;
            if (take_b) begin
              step     = STEP_TWO;
              bchk_nxt = 1'b1;
              op_nxt   = SIZE_W'(op_lit_b + CALC_W'(mat_b) + CALC_W'(MIN_MATCH));
              room_nxt = room_r - SIZE_W'(sum_b) - SIZE_W'(mat_b) - SIZE_W'(MIN_MATCH);
            end else begin
              step = STEP_ONE;
              op_nxt = SIZE_W'(op_b);
              room_nxt = room_r - SIZE_W'(sum_a);
            end
          end
        end

        PS_LIT_EXT: begin
          if (rem == '0) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r == '0) begin
            starved = 1'b1;
          end else begin
            step = STEP_BYTE;
            run_nxt = run_sum;
            if (peek[0] != 8'hff) begin
              if (ext_run > room) begin
                err   = 1'b1;
                cause = CAUSE_OUT_OVERRUN;
              end else if (CALC_W'(ip_r) + CALC_W'(1) + ext_run > CALC_W'(len_r)) begin
                err   = 1'b1;
                cause = CAUSE_IN_OVERRUN;
              end else begin
                state_nxt = PS_LITERALS;
              end
            end
          end
        end

        PS_LITERALS: begin
          if (avail_r == '0) begin
            starved = 1'b1;
          end else begin
            step = STEP_CHUNK;
            op_nxt = op_r + SIZE_W'(lit_chunk);
            room_nxt = room_r - SIZE_W'(lit_chunk);
            run_nxt = run_r - RUN_W'(lit_chunk);
            o_push_count = 3'd1;
            o_push_seg[0] = lit_seg(peek, 0, lit_chunk);
            if (run_r == RUN_W'(lit_chunk)) begin
              state_nxt = PS_OFFSET;
            end
          end
        end

        PS_OFFSET: begin
          if (rem == '0) begin
            if (room_r == '0) begin
              state_nxt = PS_DONE;
            end else begin
              err   = 1'b1;
              cause = CAUSE_END_OF_BLOCK;
            end
          end else if (rem < LEN_W'(2)) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r < 7'd2) begin
            starved = 1'b1;
          end else if (off_here == '0) begin
            err   = 1'b1;
            cause = CAUSE_ZERO_OFFSET;
          end else if (match_nibble_r == 4'd15) begin
            step = STEP_PAIR;
            offset_nxt = off_here;
            run_nxt = RUN_W'(15 + MIN_MATCH);
            state_nxt = PS_MATCH_EXT;
          end else if (CALC_W'(off_here) > CALC_W'(op_r)) begin
            err   = 1'b1;
            cause = CAUSE_OFFSET_BEGIN;
          end else if (CALC_W'(MFLIMIT) > room) begin
            err   = 1'b1;
            cause = CAUSE_END_OF_BLOCK;
          end else if (CALC_W'(match_nibble_r) + CALC_W'(MIN_MATCH + LAST_LITERALS) > room) begin
            err   = 1'b1;
            cause = CAUSE_OUT_OVERRUN;
          end else begin
            step = STEP_PAIR;
            op_nxt = op_r + SIZE_W'(match_nibble_r) + SIZE_W'(MIN_MATCH);
            room_nxt = room_r - SIZE_W'(match_nibble_r) - SIZE_W'(MIN_MATCH);
            o_push_count = 3'd1;
            o_push_seg[0] =
                match_seg(off_here, SIZE_W'(CALC_W'(match_nibble_r) + CALC_W'(MIN_MATCH)));
            state_nxt = PS_TOKEN;
          end
        end

        PS_MATCH_EXT: begin
          if (rem == '0) begin
            err   = 1'b1;
            cause = CAUSE_TRUNCATED;
          end else if (avail_r == '0) begin
            starved = 1'b1;
          end else begin
            step = STEP_BYTE;
            run_nxt = run_sum;
            if (peek[0] != 8'hff) begin
              if (CALC_W'(offset_r) > CALC_W'(op_r)) begin
                err   = 1'b1;
                cause = CAUSE_OFFSET_BEGIN;
              end else if (CALC_W'(MFLIMIT) > room) begin
                err   = 1'b1;
                cause = CAUSE_END_OF_BLOCK;
              end else if (ext_run + CALC_W'(LAST_LITERALS) > room) begin
                err   = 1'b1;
                cause = CAUSE_OUT_OVERRUN;
              end else begin
                op_nxt = op_r + SIZE_W'(run_sum);
                room_nxt = room_r - SIZE_W'(run_sum);
                o_push_count = 3'd1;
                o_push_seg[0] = match_seg(offset_r, SIZE_W'(ext_run));
                state_nxt = PS_TOKEN;
              end
            end
          end
        end

        default: begin
        end
      endcase
    end

    // nothing is consumed or pushed by a failing step
    if (err) begin
      state_nxt = PS_ERROR;
      step = STEP_NONE;
      o_push_count = '0;
      ip_nxt = ip_r;
      op_nxt = op_r;
      room_nxt = room_r;
    end else begin
      ip_nxt = ip_step[step];
    end
  end

  // window refill, one beat once no more than a beat is held
  assign beat_take = i_beat_valid && (avail_r <= 7'(BEAT_BYTES)) && (state_r != PS_IDLE)
                  && (state_r != PS_ERROR) && !i_halt;
  assign o_beat_ready = beat_take;
  // Every step takes one of a few byte counts. The sums for each are formed
  // beside the decoding, which only picks one, so no adder follows the
  // decision that a second sequence is taken.
  assign beat_bytes = beat_take ? (first_beat_r ? 7'(BEAT_BYTES) - 7'(head_r) : 7'(BEAT_BYTES)) : '0;
  assign step_bytes[STEP_NONE] = '0;
  assign step_bytes[STEP_BYTE] = 6'd1;
  assign step_bytes[STEP_PAIR] = 6'd2;
  assign step_bytes[STEP_LAST] = 6'd1 + 6'(lit_a);
  assign step_bytes[STEP_ONE] = 6'd3 + 6'(lit_a);
  assign step_bytes[STEP_TWO] = 6'd6 + 6'(lit_a) + 6'(lit_b);
  assign step_bytes[STEP_CHUNK] = 6'(lit_chunk);
  assign step_bytes[STEPS-1] = '0;

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      ip_step[k] = ip_r + LEN_W'(step_bytes[k]);
      avail_step[k] = avail_r - 7'(step_bytes[k]) + beat_bytes;
    end
  end

  assign consume   = step_bytes[step];
  assign avail_nxt = avail_step[step];

  // a new beat lands behind the bytes still held, and the first one drops
  // the bytes before the source
  always_comb begin
    logic [WIN_W-1:0] keep;
    logic [WIN_W-1:0] beat;
    keep = ~({WIN_W{1'b1}} << (8 * avail_r));
    beat = WIN_W'(i_beat_data >> (8 * (first_beat_r ? head_r : '0))) << (8 * avail_r);
    win_merged = beat_take ? ((win_r & keep) | beat) : win_r;
  end

  // windows after each step that can take a variable count
  assign win_last  = win_merged >> (8 * (5'd1 + 5'(lit_a)));
  assign win_one   = win_last >> 16;
  assign win_two   = win_one >> (8 * (5'd3 + 5'(lit_b)));
  assign win_chunk = win_merged >> (8 * lit_chunk);

  always_comb begin
    case (step)
      STEP_BYTE:  win_nxt = win_merged >> 8;
      STEP_PAIR:  win_nxt = win_merged >> 16;
      STEP_LAST:  win_nxt = win_last;
      STEP_ONE:   win_nxt = win_one;
      STEP_TWO:   win_nxt = win_two;
      STEP_CHUNK: win_nxt = win_chunk;
      default:    win_nxt = win_merged;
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
      first_beat_r <= 1'b0;
      head_r <= '0;
      len_r <= '0;
      page_r <= '0;
      ip_r <= '0;
      op_r <= '0;
      room_r <= '0;
      run_r <= '0;
      offset_r <= '0;
      match_nibble_r <= '0;
      bchk_r <= 1'b0;
      bchk_off_r <= '0;
      bchk_op_r <= '0;
    end else if (i_start) begin
      state_r <= PS_TOKEN;
      avail_r <= '0;
      first_beat_r <= 1'b1;
      head_r <= i_head;
      len_r <= i_src_len;
      page_r <= i_page_size;
      ip_r <= '0;
      op_r <= '0;
      room_r <= i_page_size;
      run_r <= '0;
      offset_r <= '0;
      match_nibble_r <= '0;
      bchk_r <= 1'b0;
    end else if (i_halt) begin
      if (state_r != PS_IDLE) begin
        state_r <= PS_ERROR;
      end
    end else begin
      state_r <= state_nxt;
      avail_r <= avail_nxt;
      ip_r <= ip_nxt;
      op_r <= op_nxt;
      room_r <= room_nxt;
      run_r <= run_nxt;
      offset_r <= offset_nxt;
      match_nibble_r <= match_nibble_nxt;
      bchk_r <= bchk_nxt;
      bchk_off_r <= off_b;
      bchk_op_r <= SIZE_W'(op_lit_b);
      if (beat_take) begin
        first_beat_r <= 1'b0;
      end
    end
  end

  assign o_done = (state_r == PS_DONE);
  assign o_err_valid = err && !i_halt;
  assign o_err_cause = cause;
  assign o_starved = starved;
  assign o_ip = ip_r;

`ifndef SYNTHESIS
  a_ip_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != PS_IDLE |-> ip_r <= len_r);

  a_room_tracks_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != PS_IDLE |-> 32'(room_r) + 32'(op_r) == 32'(page_r));

  a_op_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != PS_IDLE |-> op_r <= page_r);

  a_consume_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 7'(consume) <= avail_r);

  a_consume_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LEN_W'(consume) <= rem);

  a_avail_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(avail_r) <= WIN_BYTES);

  a_push_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_count != '0 |-> i_seg_room);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {PS_TOKEN, PS_LIT_EXT, PS_LITERALS, PS_MATCH_EXT}) && i_seg_room && !i_halt
    && !starved && !err |-> consume != '0);

  a_done_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PS_DONE |-> ip_r == len_r && op_r == page_r);
`endif

endmodule
