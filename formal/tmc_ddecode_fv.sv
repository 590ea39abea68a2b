module tmc_ddecode_fv
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
#(
    parameter int unsigned PAGE_BYTES = 256,
    parameter int unsigned DICT_BYTES = 64
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_dict,
    input logic [BEAT_OFS_W-1:0] i_head,
    input logic [     LEN_W-1:0] i_src_len,
    input logic                  i_beat_valid,
    input logic [    DATA_W-1:0] i_beat_data,
    // a read error, a history error or a stop
    input logic                  i_stop,
    input logic                  i_drain_end,
    input logic                  i_line_send,
    input logic [    PAIR_W-1:0] i_rd_data   [FAR_READS],
    input logic [PAIR_WORDS-1:0] i_rd_single [FAR_READS],
    input logic [PAIR_WORDS-1:0] i_rd_double [FAR_READS]
);

  localparam int unsigned PAGE_LINES = PAGE_BYTES / LINE_BYTES;
  localparam int unsigned LEN_LIMIT = PAGE_BYTES + PAGE_BYTES / 255 + 16;
  localparam int unsigned STALL_LIMIT = 8;
  localparam int unsigned BOUND = STALL_LIMIT * (LEN_LIMIT + PAGE_BYTES + 1);
  localparam int unsigned COUNT_W = $clog2(BOUND + 2);

  typedef enum logic [1:0] {
    JS_IDLE  = 2'd0,
    JS_START = 2'd1,
    JS_RUN   = 2'd2,
    JS_DRAIN = 2'd3
  } job_state_e;

  // job control as in the lane
  job_state_e                      state_r;
  logic       [         LEN_W-1:0] len_r;
  logic       [    BEAT_OFS_W-1:0] head_r;
  logic       [        SIZE_W-1:0] page_size;
  logic                            start;
  logic                            drain;
  logic                            decoded;

  // parser, queue and copy engine
  logic                            beat_ready;
  logic                            seg_room;
  logic       [  PUSH_COUNT_W-1:0] push_count;
  dseg_t                           push_seg        [     SLOTS];
  logic       [         SLOTS-1:0] late_mark;
  logic                            parse_done;
  logic                            parse_err_valid;
  cause_e                          parse_err_cause;
  logic                            parse_starved;
  logic       [         LEN_W-1:0] parse_ip;
  logic                            parse_retract;
  logic                            seg_empty;
  logic       [  SEGQ_COUNT_W-1:0] seg_count;
  dseg_t                           seg_head        [     SLOTS];
  logic       [  PUSH_COUNT_W-1:0] pop_count;
  logic       [WLINES_COUNT_W-1:0] line_free;
  logic                            replica;
  logic                            rd_en           [ FAR_READS];
  logic       [   BANK_ADDR_W-1:0] rd_even_addr    [ FAR_READS];
  logic       [   BANK_ADDR_W-1:0] rd_odd_addr     [ FAR_READS];
  logic                            line_valid;
  logic       [    LINE_IDX_W-1:0] line_idx;
  logic       [        LINE_W-1:0] line_data;
  logic       [        PAIR_W-1:0] line_pair;
  logic                            ecc_corr;
  logic                            ecc_err;
  logic                            ecc_dict;
  logic                            load_wr;
  logic                            dict_r;
  logic       [        SIZE_W-1:0] dict_bytes;
  logic                            copy_blocked;
  logic                            copy_idle;
  logic       [        SIZE_W-1:0] copy_op;

  assign page_size = SIZE_W'(PAGE_BYTES);
  assign dict_bytes = dict_r ? SIZE_W'(DICT_BYTES) : '0;
  assign start = (state_r == JS_START);
  assign drain = (state_r == JS_DRAIN);
  assign decoded = parse_done && seg_empty && copy_idle && (copy_op == page_size);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= JS_IDLE;
      len_r   <= '0;
      head_r  <= '0;
      dict_r  <= 1'b0;
    end else begin
      case (state_r)
        JS_IDLE: begin
          if (i_start) begin
            len_r   <= i_src_len;
            head_r  <= i_head;
            dict_r  <= i_dict;
            state_r <= JS_START;
          end
        end
        JS_START: begin
          state_r <= JS_RUN;
        end
        JS_RUN: begin
          if (parse_err_valid || i_stop) begin
            state_r <= JS_DRAIN;
          end else if (decoded) begin
            state_r <= JS_IDLE;
          end
        end
        default: begin
          if (i_drain_end) begin
            state_r <= JS_IDLE;
          end
        end
      endcase
    end
  end

  tmc_dparse u_dparse (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_halt      (drain),
      .i_head      (head_r),
      .i_src_len   (len_r),
      .i_page_size (page_size),
      .i_dict_bytes(dict_bytes),
      .i_beat_valid(i_beat_valid),
      .i_beat_data (i_beat_data),
      .o_beat_ready(beat_ready),
      .i_seg_room  (seg_room),
      .o_push_count(push_count),
      .o_push_seg  (push_seg),
      .o_late_mark (late_mark),
      .o_done      (parse_done),
      .o_err_valid (parse_err_valid),
      .o_err_cause (parse_err_cause),
      .o_starved   (parse_starved),
      .o_ip        (parse_ip),
      .o_retract   (parse_retract)
  );

  tmc_dsegq u_dsegq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (start || drain),
      .i_push_count(push_count),
      .i_push_seg  (push_seg),
      .i_late_mark (late_mark),
      .i_retract   (parse_retract),
      .o_room      (seg_room),
      .o_empty     (seg_empty),
      .o_count     (seg_count),
      .o_head      (seg_head),
      .i_pop_count (pop_count)
  );

  tmc_dcopy u_dcopy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_flush       (drain),
      .i_page_size   (page_size),
      .i_dict        (dict_r),
      .i_dict_bytes  (dict_bytes),
      .i_seg_count   (seg_count),
      .i_seg         (seg_head),
      .o_pop_count   (pop_count),
      .i_line_free   (line_free),
      .o_replica     (replica),
      .o_rd_en       (rd_en),
      .o_rd_even_addr(rd_even_addr),
      .o_rd_odd_addr (rd_odd_addr),
      .i_rd_data     (i_rd_data),
      .i_rd_single   (i_rd_single),
      .i_rd_double   (i_rd_double),
      .o_line_valid  (line_valid),
      .o_line_idx    (line_idx),
      .o_line_data   (line_data),
      .o_line_pair   (line_pair),
      .o_ecc_corr    (ecc_corr),
      .o_ecc_err     (ecc_err),
      .o_ecc_dict    (ecc_dict),
      .i_load_valid  (1'b0),
      .i_load_high   (1'b0),
      .i_load_line   ('0),
      .i_load_data   ('0),
      .o_load_wr     (load_wr),
      .o_blocked     (copy_blocked),
      .o_idle        (copy_idle),
      .o_op          (copy_op)
  );

  // Source beats left to deliver, and lines held by the write side. The
  // write side gives a line back whenever i_line_send allows.
  logic [RD_BEATS_W-1:0] beats_left_r;
  logic [RD_BEATS_W-1:0] source_beats;
  logic [           3:0] lines_held_r;
  logic                  line_sent;

  assign source_beats = RD_BEATS_W'((32'(i_head) + 32'(i_src_len) + BEAT_BYTES - 1) >> BEAT_OFS_W);
  assign line_sent = i_line_send && (lines_held_r != '0);
  assign line_free = WLINES_COUNT_W'(WLINES) - WLINES_COUNT_W'(lines_held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
      lines_held_r <= '0;
    end else begin
      if (state_r == JS_IDLE && i_start) begin
        beats_left_r <= source_beats;
      end else if (i_beat_valid && beat_ready) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
      lines_held_r <= lines_held_r + 4'(line_valid) - 4'(line_sent);
    end
  end

  // Cycles of a running job that do not wait on memory, in all and in a row
  // without a byte consumed or written.
  logic                memory_wait;
  logic                counted;
  logic                moved;
  logic [ COUNT_W-1:0] cycles_r;
  logic [         3:0] stall_r;
  logic [   LEN_W-1:0] ip_last_r;
  logic [  SIZE_W-1:0] op_last_r;
  logic [LINE_IDX_W:0] lines_r;

  assign memory_wait = (parse_starved && !i_beat_valid && beats_left_r != '0)
                    || (copy_blocked && lines_held_r != '0);
  assign counted = (state_r == JS_RUN) && !memory_wait;
  assign moved = (parse_ip != ip_last_r) || (copy_op != op_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      cycles_r  <= '0;
      stall_r   <= '0;
      ip_last_r <= '0;
      op_last_r <= '0;
      lines_r   <= '0;
    end else begin
      ip_last_r <= parse_ip;
      op_last_r <= copy_op;
      if (counted) begin
        cycles_r <= cycles_r + 1'b1;
      end
      if (moved || state_r != JS_RUN) begin
        stall_r <= '0;
      end else if (counted) begin
        stall_r <= stall_r + 1'b1;
      end
      if (line_valid) begin
        lines_r <= lines_r + 1'b1;
      end
    end
  end

  // literals ahead of a match, or a literal segment of at most 16 bytes
  function automatic logic seg_sound(input dseg_t seg);
    return 32'(seg.lits) <= LIT_BYTES && 32'(seg.lits) <= 32'(seg.len)
        && (seg.is_match ? 32'(seg.lits) < 32'(seg.len) : 32'(seg.len) <= LIT_BYTES);
  endfunction

  // Bytes pushed by the parser since the start, and after this cycle. The
  // parser's side of the seam to the queue is push_ok.
  localparam int unsigned END_W = SIZE_W + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic [END_W-1:0] push_end   [SLOTS];
  logic [END_W-1:0] pushed_r;
  logic [END_W-1:0] push_total;
  logic             push_ok;

  always_comb begin
    logic [END_W-1:0] sum;
    logic [     31:0] wide;
    sum = pushed_r;
    wide = 32'(pushed_r);
    push_total = pushed_r;
    push_ok = (32'(push_count) <= SLOTS) && (push_count == '0 || (seg_room && !parse_done))
           && (!parse_retract || parse_err_valid);
    for (int t = 0; t < SLOTS; t++) begin
      sum = sum + END_W'(push_seg[t].len);
      push_end[t] = sum;
      if (PUSH_COUNT_W'(t) < push_count) begin
        push_total = sum;
        wide = wide + 32'(push_seg[t].len);
        push_ok &= push_seg[t].len != '0 && seg_sound(push_seg[t]);
      end
    end
    push_ok &= wide <= PAGE_BYTES;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      pushed_r <= '0;
    end else if (state_r == JS_RUN) begin
      pushed_r <= push_total;
    end
  end

  // Every match of an issue, and every one in the stage behind it, starts
  // no further back than the dictionary's first byte.
  logic lay_ok;
  logic s1_ok;
  logic s1_in_dict;

  always_comb begin
    lay_ok = 1'b1;
    s1_ok = 1'b1;
    s1_in_dict = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (u_dcopy.lay[s].valid && u_dcopy.lay[s].is_match) begin
        lay_ok &= u_dcopy.lay[s].offset != '0
            && END_W'(u_dcopy.lay[s].offset)
               <= END_W'(u_dcopy.op_r) + END_W'(u_dcopy.lay[s].mstart) + END_W'(dict_bytes);
      end
      if (u_dcopy.s1_slot_r[s].valid && u_dcopy.s1_slot_r[s].is_match) begin
        s1_ok &= END_W'(u_dcopy.s1_slot_r[s].offset)
                 <= END_W'(u_dcopy.s1_op_r) + END_W'(u_dcopy.s1_slot_r[s].mstart) + END_W'(dict_bytes);
        s1_in_dict |= END_W'(u_dcopy.s1_slot_r[s].offset)
                      > END_W'(u_dcopy.s1_op_r) + END_W'(u_dcopy.s1_slot_r[s].mstart);
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (state_r == JS_IDLE && i_start) begin
      assume (32'(i_src_len) <= LEN_LIMIT);
    end
    if (i_beat_valid) begin
      assume (beats_left_r != '0 && state_r == JS_RUN);
    end
  end

  // induction lemmas
  localparam int unsigned PTR_W = $clog2(SEGQ_DEPTH);
  logic [2**PUSH_COUNT_W-1:0] room_expected;

  logic [PTR_W-1:0] head_ptr;
  logic [SEGQ_DEPTH-1:0] slot_used;

  assign head_ptr = u_dsegq.rd_ptr_r;

  always_comb begin
    for (int i = 0; i < SEGQ_DEPTH; i++) begin
      slot_used[i] = SEGQ_COUNT_W'(PTR_W'(PTR_W'(i) - head_ptr)) < u_dsegq.count_r;
    end
  end

  // End position in the page of every segment held in the queue, kept
  // beside the queue's own storage. Each segment ends where the next one
  // starts, so the lemmas compare neighbours instead of summing the queue.
  logic [END_W-1:0] pend_end_r [     SLOTS];
  logic [END_W-1:0] slot_end_r [SEGQ_DEPTH];
  logic [END_W-1:0] tail_end;
  logic [END_W-1:0] last_end;
  logic [END_W-1:0] head_end;
  logic             ends_chain;

  always_ff @(posedge i_clk) begin
    pend_end_r <= push_end;
    for (int t = 0; t < SLOTS; t++) begin
      if (PUSH_COUNT_W'(t) < u_dsegq.pend_count_r) begin
        slot_end_r[PTR_W'(u_dsegq.wr_ptr_r+PTR_W'(t))] <= pend_end_r[t];
      end
    end
  end

  always_comb begin
    head_end = END_W'(u_dcopy.op_r)
             + END_W'(u_dcopy.head_partial_r ? u_dcopy.head_rem_r : u_dsegq.slots_r[head_ptr].len);
    tail_end = (u_dsegq.count_r != '0) ? slot_end_r[PTR_W'(u_dsegq.wr_ptr_r-PTR_W'(1))]
                                       : END_W'(u_dcopy.op_r);
    last_end = tail_end;
    ends_chain = (u_dsegq.count_r == '0) || (slot_end_r[head_ptr] == head_end);
    for (int i = 0; i < SEGQ_DEPTH; i++) begin
      if (slot_used[i]) begin
        ends_chain &= END_W'(u_dsegq.slots_r[i].len) <= slot_end_r[i] && slot_end_r[i] <= pushed_r;
      end
      if (slot_used[i] && PTR_W'(i) != head_ptr) begin
        ends_chain &= slot_end_r[i] - END_W'(u_dsegq.slots_r[i].len) == slot_end_r[PTR_W'(i-1)];
      end
    end
    for (int t = 0; t < SLOTS; t++) begin
      if (PUSH_COUNT_W'(t) < u_dsegq.pend_count_r) begin
        ends_chain &= END_W'(u_dsegq.pend_seg_r[t].len) <= pend_end_r[t]
                      && pend_end_r[t] <= pushed_r;
        ends_chain &= pend_end_r[t] - END_W'(u_dsegq.pend_seg_r[t].len)
                      == ((t == 0) ? tail_end : pend_end_r[(t+SLOTS-1)%SLOTS]);
        last_end = pend_end_r[t];
      end
    end
  end

  l_parse_length :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r == JS_IDLE || state_r == JS_START
    || (u_dparse.len_r == len_r && 32'(u_dparse.rem_r) + 32'(u_dparse.ip_r) == 32'(len_r)
        && u_dparse.rem_above_r == (32'(u_dparse.rem_r) >= 512)));

  l_parse_page :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r == JS_IDLE || state_r == JS_START
    || (u_dparse.page_r == page_size && 32'(u_dparse.room_r) + 32'(u_dparse.op_r) == PAGE_BYTES
        && u_dparse.room_above_r == (32'(u_dparse.room_r) >= 512)));

  // parser state codes, which its own enum keeps local
  localparam logic [2:0] PARSE_IDLE = 3'd0;
  localparam logic [2:0] PARSE_LIT_EXT = 3'd2;
  localparam logic [2:0] PARSE_LITERALS = 3'd3;
  localparam logic [2:0] PARSE_MATCH_EXT = 3'd5;
  localparam logic [2:0] PARSE_DONE = 3'd6;
  localparam logic [2:0] PARSE_ERROR = 3'd7;

  // The parser holds the job's dictionary size, and the offset held across a
  // match extension was found nonzero at its token.
  l_parse_dict :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r == JS_IDLE || state_r == JS_START
    || (u_dparse.dict_r == dict_bytes
        && (u_dparse.state_r != PARSE_MATCH_EXT || u_dparse.offset_r != '0)));

  l_parse_window :
  assert property (@(posedge i_clk)
    !i_rst_n || (32'(u_dparse.avail_r) <= WIN_BYTES && (u_dparse.skip_r == '0 || u_dparse.avail_r == '0)));

  l_parse_step :
  assert property (@(posedge i_clk)
    !i_rst_n || (7'(u_dparse.consume) <= u_dparse.avail_r && LEN_W'(u_dparse.consume) <= u_dparse.rem_r));

  l_queue_ends :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN
    || (ends_chain && last_end == pushed_r && 32'(pushed_r) <= PAGE_BYTES));

  // the parser's side of the seam, proved with the parser and assumed by
  // the proofs of the queue and the copy engine
  g_push :
  assert property (@(posedge i_clk) !i_rst_n || (state_r == JS_RUN ? push_ok : push_count == '0));

  l_push_total :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || pushed_r == END_W'(u_dparse.op_r));

  // Matches held in the queue never start more than the dictionary before
  // the page. The second sequence of a pair is checked a cycle after its
  // push, so a held match may break the rule only when the parser takes the
  // pushes back.
  logic              commit_ok;
  logic              commit_but_second;
  logic              pend_ok           [SLOTS];
  logic              slots_ok;

  always_comb begin
    commit_ok = 1'b1;
    commit_but_second = 1'b1;
    for (int t = 0; t < SLOTS; t++) begin
      pend_ok[t] = !u_dsegq.pend_seg_r[t].is_match
          || (u_dsegq.pend_seg_r[t].offset != '0
              && END_W'(u_dsegq.pend_seg_r[t].offset) + END_W'(u_dsegq.pend_seg_r[t].len)
                 <= pend_end_r[t] + END_W'(u_dsegq.pend_seg_r[t].lits) + END_W'(dict_bytes));
      if (PUSH_COUNT_W'(t) < u_dsegq.pend_count_r) begin
        commit_ok &= pend_ok[t];
      end
      if (PUSH_COUNT_W'(t) < u_dsegq.pend_count_r && t != 1) begin
        commit_but_second &= pend_ok[t];
      end
    end
    slots_ok = 1'b1;
    for (int i = 0; i < SEGQ_DEPTH; i++) begin
      if (slot_used[i] && u_dsegq.slots_r[i].is_match) begin
        slots_ok &= u_dsegq.slots_r[i].offset != '0
            && END_W'(u_dsegq.slots_r[i].offset) + END_W'(u_dsegq.slots_r[i].len)
               <= slot_end_r[i] + END_W'(u_dsegq.slots_r[i].lits) + END_W'(dict_bytes);
      end
    end
  end

  // The second sequence, always in slot 1, with its offset and the position
  // its match starts at. Sequences that ride behind it are judged so that
  // they never break the rule.
  l_pend_pair :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || commit_ok
    || (u_dparse.bchk_r && commit_but_second && u_dsegq.pend_count_r > PUSH_COUNT_W'(1)
        && u_dsegq.pend_seg_r[1].is_match
        && u_dsegq.pend_seg_r[1].offset == u_dparse.bchk_off_r
        && END_W'(u_dparse.bchk_reach_r)
           == pend_end_r[1] - END_W'(u_dsegq.pend_seg_r[1].len) + END_W'(u_dsegq.pend_seg_r[1].lits)
              + END_W'(dict_bytes)));

  g_commit :
  assert property (@(posedge i_clk) !i_rst_n || state_r != JS_RUN || commit_ok || parse_retract);

  l_held_offsets :
  assert property (@(posedge i_clk) !i_rst_n || state_r != JS_RUN || slots_ok);

  // the queue's own pointers and the four head registers
  logic head_match;

  always_comb begin
    head_match = 1'b1;
    for (int h = 0; h < SLOTS; h++) begin
      if (SEGQ_COUNT_W'(h) < u_dsegq.count_r) begin
        head_match &= u_dsegq.head_r[h].len == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].len
            && u_dsegq.head_r[h].offset == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].offset
            && u_dsegq.head_r[h].lits == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].lits
            && u_dsegq.head_r[h].is_match == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].is_match
            && u_dsegq.head_r[h].before_page == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].before_page
            && u_dsegq.head_r[h].far_match == u_dsegq.slots_r[PTR_W'(head_ptr+PTR_W'(h))].far_match;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < 2 ** PUSH_COUNT_W; q++) begin
      room_expected[q] = (32'(u_dsegq.count_r) + 32'(q) + SLOTS <= SEGQ_DEPTH);
    end
  end

  l_queue_pointers :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dsegq.wr_ptr_r == PTR_W'(u_dsegq.rd_ptr_r + PTR_W'(u_dsegq.count_r))
                 && 32'(u_dsegq.count_r) <= SEGQ_DEPTH
                 && u_dsegq.room_at_r == room_expected
                 && u_dsegq.fill_r == u_dsegq.fill_code(
      u_dsegq.count_r
  ) && 32'(u_dsegq.count_r) + 32'(u_dsegq.pend_count_r) <= SEGQ_DEPTH &&
      32'(u_dsegq.pend_count_r) <= SLOTS));

  l_queue_heads :
  assert property (@(posedge i_clk) !i_rst_n || head_match);

  // bytes of a partly issued head, of which done_r counts up to 16
  logic [SIZE_W-1:0] head_taken;

  assign head_taken = u_dsegq.head_r[0].len - u_dcopy.head_rem_r;

  l_queue_head :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN
    || (u_dcopy.head_partial_r
        ? (u_dsegq.count_r != '0 && u_dcopy.head_rem_r != '0
           && u_dcopy.head_rem_r < u_dsegq.head_r[0].len
           && 32'(u_dcopy.done_r) == ((32'(head_taken) > LIT_BYTES) ? LIT_BYTES : 32'(head_taken)))
        : u_dcopy.done_r == '0));

  l_copy_page :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || (u_dcopy.active_r && u_dcopy.page_r == page_size));

  l_idle :
  assert property (@(posedge i_clk)
    !i_rst_n || (state_r != JS_IDLE && state_r != JS_START) || !u_dcopy.active_r
    || (u_dcopy.op_r == page_size && u_dsegq.count_r == '0 && u_dsegq.pend_count_r == '0));

  l_copy_idle :
  assert property (@(posedge i_clk)
    !i_rst_n || (state_r != JS_IDLE && state_r != JS_START)
    || (copy_idle && u_dcopy.lines_inflight_r == '0));

  l_copy_lines :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN
    || 32'(lines_r) + 32'(u_dcopy.lines_inflight_r) == 32'(u_dcopy.op_r[SIZE_W-1:6]));

  // the copy stages hold the latest issues in order, each ending where the
  // next one starts
  logic [SIZE_W:0] s1_end;
  logic [SIZE_W:0] s2_end;
  logic [SIZE_W:0] s3_end;
  logic [SIZE_W:0] s1_next;
  logic [SIZE_W:0] s2_next;
  logic [SIZE_W:0] s3_next;
  logic [     2:0] lines_staged;

  assign s1_end = (SIZE_W + 1)'(u_dcopy.s1_op_r) + (SIZE_W + 1)'(u_dcopy.s1_count_r);
  assign s2_end = (SIZE_W + 1)'(u_dcopy.s2_op_r) + (SIZE_W + 1)'(u_dcopy.s2_count_r);
  assign s3_end = (SIZE_W + 1)'(u_dcopy.s3_op_r) + (SIZE_W + 1)'(u_dcopy.s3_count_r);
  assign s1_next = (SIZE_W + 1)'(u_dcopy.op_r);
  assign s2_next = u_dcopy.s1_valid_r ? (SIZE_W + 1)'(u_dcopy.s1_op_r) : s1_next;
  assign s3_next = u_dcopy.s2_valid_r ? (SIZE_W + 1)'(u_dcopy.s2_op_r) : s2_next;
  assign lines_staged = 3'(u_dcopy.s1_valid_r && (s1_end[SIZE_W:6] != (SIZE_W - 5)'(u_dcopy.s1_op_r[SIZE_W-1:6])))
                      + 3'(u_dcopy.s2_valid_r && (s2_end[SIZE_W:6] != (SIZE_W - 5)'(u_dcopy.s2_op_r[POS_W-1:6])))
                      + 3'(u_dcopy.s3_line) + 3'(u_dcopy.s4_valid_r);

  l_copy_stages :
  assert property (@(posedge i_clk)
    !i_rst_n || ((!u_dcopy.s1_valid_r || (s1_end == s1_next && u_dcopy.s1_count_r != '0
                                          && 32'(u_dcopy.s1_count_r) <= COPY_BYTES))
                 && (!u_dcopy.s2_valid_r || (s2_end == s2_next && u_dcopy.s2_count_r != '0
                                             && 32'(u_dcopy.s2_count_r) <= COPY_BYTES))
                 && (!u_dcopy.s3_valid_r || (s3_end == s3_next && u_dcopy.s3_count_r != '0
                                             && 32'(u_dcopy.s3_count_r) <= COPY_BYTES))
                 && u_dcopy.lines_inflight_r == lines_staged));

  // lengths of the queued segments
  logic lens_nonzero;

  always_comb begin
    lens_nonzero = 1'b1;
    for (int i = 0; i < SEGQ_DEPTH; i++) begin
      if (slot_used[i]) begin
        lens_nonzero &= u_dsegq.slots_r[i].len != '0 && seg_sound(u_dsegq.slots_r[i]);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (PUSH_COUNT_W'(s) < u_dsegq.pend_count_r) begin
        lens_nonzero &= u_dsegq.pend_seg_r[s].len != '0 && seg_sound(u_dsegq.pend_seg_r[s]);
      end
    end
  end

  l_parse_runs :
  assert property (@(posedge i_clk)
    !i_rst_n || (state_r == JS_RUN
                 ? ((u_dparse.state_r != PARSE_LITERALS
                     || (u_dparse.run_r != '0 && 32'(u_dparse.run_r) <= 32'(u_dparse.rem_r)
                         && 32'(u_dparse.run_r) <= 32'(u_dparse.room_r)))
                    && (u_dparse.state_r != PARSE_DONE || (u_dparse.rem_r == '0 && u_dparse.room_r == '0))
                    && (u_dparse.state_r != PARSE_LIT_EXT || 32'(u_dparse.run_r) >= 15 + 255)
                    && (u_dparse.state_r != PARSE_MATCH_EXT || 32'(u_dparse.run_r) >= 15 + MIN_MATCH)
                    && u_dparse.state_r != PARSE_IDLE && u_dparse.state_r != PARSE_ERROR)
                 : (state_r == JS_DRAIN || u_dparse.state_r == PARSE_IDLE
                    || u_dparse.state_r == PARSE_DONE || u_dparse.state_r == PARSE_ERROR)));

  l_parse_chunk :
  assert property (@(posedge i_clk)
    !i_rst_n || u_dparse.state_r == PARSE_ERROR
    || 32'(u_dparse.chunk_r) == ((32'(u_dparse.run_r) < 32'(u_dparse.avail_r))
        ? ((32'(u_dparse.run_r) < LIT_BYTES) ? 32'(u_dparse.run_r) : LIT_BYTES)
        : ((32'(u_dparse.avail_r) < LIT_BYTES) ? 32'(u_dparse.avail_r) : LIT_BYTES)));

  l_queue_lens :
  assert property (@(posedge i_clk) !i_rst_n || lens_nonzero);

  l_issue_in_page :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_dcopy.issue || 32'(u_dcopy.op_r) + 32'(u_dcopy.lay_count) <= PAGE_BYTES);

  // Ends of the segments in the four head registers. An issue can pop all
  // four, so the chain is stated on the registers the layout reads and not
  // only on the head slot.

  logic [END_W-1:0] head_ends   [SLOTS];
  logic             heads_chain;
  logic             layout_ends;

  always_comb begin
    head_ends[0] = END_W'(u_dcopy.op_r)
                 + END_W'(u_dcopy.head_partial_r ? u_dcopy.head_rem_r : u_dsegq.head_r[0].len);
    for (int h = 1; h < SLOTS; h++) begin
      head_ends[h] = head_ends[h-1] + END_W'(u_dsegq.head_r[h].len);
    end
    heads_chain = 1'b1;
    for (int h = 0; h < SLOTS; h++) begin
      if (SEGQ_COUNT_W'(h) < u_dsegq.count_r) begin
        heads_chain &= slot_end_r[PTR_W'(head_ptr+PTR_W'(h))] == head_ends[h];
      end
    end
  end

  // layout result against the head ends
  always_comb begin
    if (u_dcopy.lay_partial) begin
      layout_ends = 32'(u_dcopy.lay_pops) < SLOTS
                 && END_W'(u_dcopy.op_r) + END_W'(u_dcopy.lay_count) + END_W'(u_dcopy.lay_rem)
                    == head_ends[SLOT_W'(u_dcopy.lay_pops)];
    end else begin
      layout_ends = u_dcopy.lay_pops != '0
                 && END_W'(u_dcopy.op_r) + END_W'(u_dcopy.lay_count)
                    == head_ends[SLOT_W'(u_dcopy.lay_pops-1'b1)];
    end
  end

  l_head_ends :
  assert property (@(posedge i_clk) !i_rst_n || state_r != JS_RUN || heads_chain);

  l_layout_ends :
  assert property (@(posedge i_clk) !i_rst_n || state_r != JS_RUN || !u_dcopy.issue || layout_ends);

  l_lay_offsets :
  assert property (@(posedge i_clk) !i_rst_n || state_r != JS_RUN || !u_dcopy.issue || lay_ok);

  a_read_in_dict :
  assert property (@(posedge i_clk) !i_rst_n || !u_dcopy.s1_valid_r || s1_ok);

  c_dict_read :
  cover property (@(posedge i_clk) i_rst_n && dict_r && u_dcopy.s1_valid_r && s1_in_dict);

  a_line_in_page :
  assert property (@(posedge i_clk) !i_rst_n || !line_valid || 32'(line_idx) < PAGE_LINES);

  a_line_order :
  assert property (@(posedge i_clk) !i_rst_n || !line_valid || 32'(line_idx) == 32'(lines_r));

  a_op_in_page :
  assert property (@(posedge i_clk) !i_rst_n || copy_op <= page_size);

  a_ip_in_length :
  assert property (@(posedge i_clk) !i_rst_n || state_r == JS_IDLE || state_r == JS_START || parse_ip <= len_r);

  a_done_whole :
  assert property (@(posedge i_clk) !i_rst_n || !decoded || state_r != JS_RUN || parse_ip == len_r);

  c_line :
  cover property (@(posedge i_clk) i_rst_n && state_r == JS_RUN && line_valid);
`else
  a_line_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_valid |-> 32'(line_idx) < PAGE_LINES);

  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_valid |-> 32'(line_idx) == 32'(lines_r));

  a_op_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_op <= page_size);

  a_ip_in_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != JS_IDLE && state_r != JS_START |-> parse_ip <= len_r);

  a_done_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == JS_RUN && decoded |-> parse_ip == len_r);

  g_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == JS_RUN && push_ok) || (state_r != JS_RUN && push_count == '0));

  a_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r < STALL_LIMIT);

  a_cycle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cycles_r) <= BOUND);

  a_read_in_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dcopy.s1_valid_r |-> s1_ok);
`endif

`ifdef FORMAL
  // stall and cycle bounds
  localparam logic [2:0] PARSE_AT_TOKEN = 3'd1;
  localparam logic [2:0] PARSE_AT_OFFSET = 3'd4;

  logic [RD_BEATS_W-1:0] job_beats;
  logic [RD_BEATS_W-1:0] beats_taken;
  logic                  no_move;
  logic                  parse_body;
  logic                  parse_final;

  assign job_beats = RD_BEATS_W'((32'(head_r) + 32'(len_r) + BEAT_BYTES - 1) >> BEAT_OFS_W);
  assign beats_taken = job_beats - beats_left_r;
  assign no_move = !moved;
  assign parse_final = (u_dparse.state_r == PARSE_DONE)
                    || (u_dparse.state_r == PARSE_AT_OFFSET && u_dparse.rem_r == '0);
  assign parse_body = !parse_final && u_dparse.state_r != PARSE_IDLE
                   && u_dparse.state_r != PARSE_ERROR;

  l_stall_len :
  assert property (@(posedge i_clk) !i_rst_n || 32'(len_r) <= LEN_LIMIT);

  // every source byte has come in once the last beat is taken
  l_stall_source :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r == JS_IDLE || state_r == JS_DRAIN
    || (state_r == JS_START ? beats_left_r == job_beats : (beats_left_r <= job_beats
        && 32'(beats_taken) * BEAT_BYTES + 32'(u_dparse.skip_r)
           == 32'(u_dparse.avail_r) + 32'(u_dparse.ip_r) + 32'(head_r)
        && u_dparse.skip_r == ((beats_taken == '0) ? head_r : '0))));

  // no output before the first byte is consumed
  l_stall_start :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || u_dparse.ip_r != '0
    || (u_dparse.state_r == PARSE_AT_TOKEN && u_dparse.op_r == '0 && !u_dparse.bchk_r
        && (!no_move || 32'(stall_r) <= 32'(beats_taken))));

  // a push or an issue shows as a move in the next cycle
  l_stall_pend :
  assert property (@(posedge i_clk) !i_rst_n || u_dsegq.pend_count_r == '0 || parse_ip != ip_last_r);

  l_stall_issue :
  assert property (@(posedge i_clk) !i_rst_n || !u_dcopy.s1_valid_r || copy_op != op_last_r);

  l_stall_pipe :
  assert property (@(posedge i_clk)
    !i_rst_n || ((!u_dcopy.s2_valid_r || stall_r == '0)
                 && (!u_dcopy.s3_valid_r || stall_r <= 4'd1)
                 && (!u_dcopy.s4_valid_r || stall_r <= 4'd2)));

  // the copy engine moves whenever segments are queued and lines are free
  l_stall_queue :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || !no_move || u_dsegq.count_r == '0 || stall_r == '0);

  // a starved parser takes one beat and then consumes
  l_stall_body :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || !no_move || !parse_body || u_dparse.ip_r == '0
    || u_dsegq.count_r != '0 || stall_r <= (parse_starved ? 4'd0 : 4'd1));

  // the last lines drain and the job ends
  l_stall_end :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN || !no_move || !parse_final || u_dsegq.count_r != '0
    || !copy_idle || stall_r <= ((u_dparse.state_r == PARSE_DONE) ? 4'd4 : 4'd3));

  a_stall :
  assert property (@(posedge i_clk) !i_rst_n || stall_r < STALL_LIMIT);

  // Each counted cycle either moves the input or output position, or adds
  // to the stall count, so the count of a job stays within its bytes.
  l_cycle_run :
  assert property (@(posedge i_clk)
    !i_rst_n || state_r != JS_RUN
    || (ip_last_r <= parse_ip && op_last_r <= copy_op
        && 32'(cycles_r) <= STALL_LIMIT * (32'(ip_last_r) + 32'(op_last_r)) + 32'(stall_r)));

  a_cycle_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(cycles_r) <= BOUND);
`endif

endmodule
