module tmc_cenc
  import tmc_pkg::*;
  import tmc_cmf_pkg::*;
#(
    parameter int unsigned LIT_DEPTH = 16,
    parameter int unsigned SEQ_DEPTH = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input logic [BUF_BEAT_W-1:0] i_base_beat,

    // sequences from the match finder
    input  logic     i_seq_valid,
    output logic     o_seq_ready,
    input  cmf_seq_t i_seq,

    // literal reads from the page buffer
    output logic                  o_lit_valid,
    input  logic                  i_lit_ready,
    output logic [BUF_BEAT_W-1:0] o_lit_beat,
    input  logic                  i_lit_rsp_valid,
    input  logic [    DATA_W-1:0] i_lit_rsp_data,
    input  logic                  i_lit_rsp_ecc_err,

    // compressed bytes, low byte first
    output logic                o_chunk_valid,
    input  logic                i_chunk_ready,
    output logic [  DATA_W-1:0] o_chunk_data,
    output logic [BEAT_OFS_W:0] o_chunk_count,
    output logic                o_chunk_end,

    output logic o_ecc_err,
    output logic o_idle
);

  localparam int unsigned HDR_W = EXT_RUNS_W;
  localparam int unsigned TAKE_W = BEAT_OFS_W + 1;
  localparam int unsigned LIT_PTR_W = $clog2(LIT_DEPTH);
  localparam int unsigned LIT_CNT_W = $clog2(LIT_DEPTH + 1);
  localparam int unsigned BEATS_W = BUF_BEAT_W + 1;
  localparam logic [TAKE_W-1:0] BEAT_TAKE = TAKE_W'(BEAT_BYTES);
  localparam logic [SIZE_W-1:0] NIBBLE_MAX = SIZE_W'(15);

  // decoded sequence as the emitter uses it
  typedef struct packed {
    logic [SIZE_W-1:0] lit_len;
    logic [POS_W-1:0]  lit_pos;
    logic [POS_W-1:0]  offset;
    logic              last;
    logic [7:0]        token;
    logic [HDR_W-1:0]  hdr_len;
    logic [HDR_W-1:0]  tail_len;
    logic [7:0]        lit_rem;
    logic [7:0]        match_rem;
    logic              lit_ext;
    logic              match_ext;
  } dseq_t;

  localparam int unsigned DSEQ_W = $bits(dseq_t);

  // decode, first stage
  logic                   dec1_valid_r;
  logic  [    SIZE_W-1:0] dec1_lit_len_r;
  logic  [           7:0] dec1_match_low_r;
  logic  [     POS_W-1:0] dec1_offset_r;
  logic                   dec1_last_r;
  logic  [     POS_W-1:0] dec1_lit_pos_r;
  logic  [           7:0] dec1_token_r;
  logic                   dec1_lit_ext_r;
  logic                   dec1_match_ext_r;
  logic  [EXT_RUNS_W-1:0] dec1_lit_runs_r;
  logic  [EXT_RUNS_W-1:0] dec1_match_runs_r;
  logic  [    SIZE_W-1:0] anchor_r;

  // decode, second stage
  logic                   dec2_valid_r;
  dseq_t                  dec2_seq_r;
  logic  [BUF_BEAT_W-1:0] dec2_first_beat_r;
  logic  [   BEATS_W-1:0] dec2_beats_r;

  // literal requester
  logic  [BUF_BEAT_W-1:0] req_next_beat_r;
  logic  [   BEATS_W-1:0] req_beats_left_r;
  logic                   lit_req_valid_r;
  logic  [BUF_BEAT_W-1:0] lit_req_beat_r;
  logic                   lit_req_stale_r;
  logic  [ LIT_CNT_W-1:0] lit_out_r;
  logic  [ LIT_CNT_W-1:0] lit_drop_r;

  // literal data
  logic  [    DATA_W-1:0] lit_data_r         [LIT_DEPTH];
  logic  [BUF_BEAT_W-1:0] lit_tag_r          [LIT_DEPTH];
  logic  [ LIT_PTR_W-1:0] lit_next_head;
  logic  [ LIT_PTR_W-1:0] lit_win_lo;
  logic  [ LIT_PTR_W-1:0] lit_win_hi;
  logic  [BUF_BEAT_W-1:0] head_tag_r         [        3];
  logic                   lit_stale;
  logic                   lit_stale_next;
  logic  [           1:0] lit_stale_count;
  logic                   lit_drop_all_r;
  logic  [ LIT_PTR_W-1:0] lit_head_r;
  logic  [ LIT_PTR_W-1:0] lit_tail_r;
  logic  [ LIT_CNT_W-1:0] lit_count_r;

  // emitter state
  logic                   emit_active_r;
  logic  [           7:0] emit_token_r;
  logic  [           7:0] emit_lit_rem_r;
  logic  [           7:0] emit_match_rem_r;
  logic                   emit_lit_ext_r;
  logic                   emit_match_ext_r;
  logic  [     POS_W-1:0] emit_offset_r;
  logic                   emit_last_r;
  logic  [     HDR_W-1:0] emit_hdr_left_r;
  logic  [     HDR_W-1:0] emit_hdr_pos_r;
  logic  [    SIZE_W-1:0] emit_lit_left_r;
  logic  [     POS_W-1:0] emit_lit_pos_r;
  logic  [     HDR_W-1:0] emit_tail_left_r;
  logic  [     HDR_W-1:0] emit_tail_pos_r;

  // assembly stage
  logic                   asm_valid_r;
  logic  [    TAKE_W-1:0] asm_take_hdr_r;
  logic  [     HDR_W-1:0] asm_hdr_pos_r;
  logic  [     HDR_W-1:0] asm_hdr_left_r;
  logic  [     HDR_W-1:0] asm_tail_pos_r;
  logic  [     HDR_W-1:0] asm_tail_left_r;
  logic  [           7:0] asm_token_r;
  logic  [           7:0] asm_lit_rem_r;
  logic  [           7:0] asm_match_rem_r;
  logic                   asm_lit_ext_r;
  logic                   asm_match_ext_r;
  logic  [     POS_W-1:0] asm_offset_r;
  logic  [  2*DATA_W-1:0] asm_window_r;
  logic  [           5:0] asm_window_shift_r;
  logic  [      TAKE_W:0] asm_lit_edge_r;
  logic  [      TAKE_W:0] asm_tail_edge_r;
  logic                   asm_end_r;

  // output register
  logic                   out_valid_r;
  logic  [    DATA_W-1:0] out_data_r;
  logic  [    TAKE_W-1:0] out_count_r;
  logic                   out_end_r;

  logic                   out_advance;
  logic                   asm_advance;
  logic                   dec1_advance;
  logic                   dec2_advance;
  logic                   req_load;

  // pipeline flow
  assign out_advance = !out_valid_r || i_chunk_ready;
  assign asm_advance = !asm_valid_r || out_advance;

  // decode, first stage
  logic [SIZE_W-1:0] seq_lit_over;
  logic [SIZE_W-1:0] seq_match_over;

  assign dec1_advance = !dec1_valid_r || dec2_advance;
  assign o_seq_ready = dec1_advance && !i_flush;

  // a 64 KB page needs up to 256 bytes of 255 in one extension
  assign seq_lit_over = i_seq.lit_len - NIBBLE_MAX;
  assign seq_match_over = i_seq.match_len - SIZE_W'(MIN_MATCH) - NIBBLE_MAX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec1_valid_r <= 1'b0;
      anchor_r <= '0;
      dec1_lit_len_r <= '0;
      dec1_match_low_r <= '0;
      dec1_offset_r <= '0;
      dec1_last_r <= 1'b0;
      dec1_lit_pos_r <= '0;
      dec1_token_r <= '0;
      dec1_lit_ext_r <= 1'b0;
      dec1_match_ext_r <= 1'b0;
      dec1_lit_runs_r <= '0;
      dec1_match_runs_r <= '0;
    end else if (i_flush) begin
      dec1_valid_r <= 1'b0;
      anchor_r <= '0;
    end else if (dec1_advance) begin
      dec1_valid_r <= i_seq_valid;
      if (i_seq_valid) begin
        anchor_r <= i_seq.last ? '0 : anchor_r + i_seq.lit_len + i_seq.match_len;
        dec1_lit_len_r <= i_seq.lit_len;
        dec1_match_low_r <= i_seq.match_len[7:0];
        dec1_offset_r <= i_seq.offset;
        dec1_last_r <= i_seq.last;
        dec1_lit_pos_r <= {i_base_beat, BEAT_OFS_W'(0)} + POS_W'(anchor_r);
        dec1_lit_ext_r <= (i_seq.lit_len >= NIBBLE_MAX);
        dec1_match_ext_r <= !i_seq.last && (i_seq.match_len >= NIBBLE_MAX + SIZE_W'(MIN_MATCH));
        dec1_token_r[7:4] <= (i_seq.lit_len >= NIBBLE_MAX) ? 4'hF : i_seq.lit_len[3:0];
        if (i_seq.last) begin
          dec1_token_r[3:0] <= 4'h0;
        end else if (i_seq.match_len >= NIBBLE_MAX + SIZE_W'(MIN_MATCH)) begin
          dec1_token_r[3:0] <= 4'hF;
        end else begin
          dec1_token_r[3:0] <= 4'(i_seq.match_len - SIZE_W'(MIN_MATCH));
        end
        dec1_lit_runs_r   <= ext_runs(seq_lit_over);
        dec1_match_runs_r <= ext_runs(seq_match_over);
      end
    end
  end

  // decode, second stage
  logic  [EXT_RUNS_W-1:0] lit_runs;
  logic  [EXT_RUNS_W-1:0] match_runs;
  logic  [           7:0] lit_over;
  logic  [           7:0] match_over;
  logic  [   BEATS_W-1:0] lit_end_beat;
  dseq_t                  dec_seq;

  assign lit_runs = dec1_lit_runs_r;
  assign match_runs = dec1_match_runs_r;
  assign lit_over = dec1_lit_len_r[7:0] - 8'(NIBBLE_MAX);
  assign match_over = dec1_match_low_r - 8'(MIN_MATCH) - 8'(NIBBLE_MAX);
  assign lit_end_beat = BEATS_W'((SIZE_W'(dec1_lit_pos_r) + dec1_lit_len_r - 1'b1) >> BEAT_OFS_W);

  always_comb begin
    dec_seq.lit_len = dec1_lit_len_r;
    dec_seq.lit_pos = dec1_lit_pos_r;
    dec_seq.offset = dec1_offset_r;
    dec_seq.last = dec1_last_r;
    dec_seq.token = dec1_token_r;
    dec_seq.lit_ext = dec1_lit_ext_r;
    dec_seq.match_ext = dec1_match_ext_r;
    dec_seq.lit_rem = lit_over + lit_runs[7:0];
    dec_seq.match_rem = match_over + match_runs[7:0];
    dec_seq.hdr_len = dec1_lit_ext_r ? HDR_W'(lit_runs) + HDR_W'(2) : HDR_W'(1);
    if (dec1_last_r) begin
      dec_seq.tail_len = '0;
    end else if (dec1_match_ext_r) begin
      dec_seq.tail_len = HDR_W'(match_runs) + HDR_W'(3);
    end else begin
      dec_seq.tail_len = HDR_W'(2);
    end
  end

  assign dec2_advance = !dec2_valid_r || req_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec2_valid_r <= 1'b0;
      dec2_seq_r <= '0;
      dec2_first_beat_r <= '0;
      dec2_beats_r <= '0;
    end else if (i_flush) begin
      dec2_valid_r <= 1'b0;
    end else if (dec2_advance) begin
      dec2_valid_r <= dec1_valid_r;
      if (dec1_valid_r) begin
        dec2_seq_r <= dec_seq;
        dec2_first_beat_r <= dec1_lit_pos_r[POS_W-1:BEAT_OFS_W];
        if (dec1_lit_len_r == '0) begin
          dec2_beats_r <= '0;
        end else begin
          dec2_beats_r <= lit_end_beat - BEATS_W'(dec1_lit_pos_r[POS_W-1:BEAT_OFS_W]) + 1'b1;
        end
      end
    end
  end

  // literal requester
  // A sequence goes to the emitter as soon as its first beat is asked for.
  logic lit_req_fire;
  logic lit_room;
  logic lit_issue;
  logic req_free;
  logic emit_push;
  logic emit_in_ready;
  logic emit_out_valid;
  logic emit_pop;
  dseq_t emit_head;
  logic [$clog2(SEQ_DEPTH+1)-1:0] emit_count;

  assign lit_req_fire = lit_req_valid_r && i_lit_ready;
  assign lit_room = (32'(lit_req_valid_r) + 32'(lit_out_r) + 32'(lit_count_r)) < LIT_DEPTH;
  assign lit_issue = (req_beats_left_r != '0) && lit_room && (!lit_req_valid_r || lit_req_fire) &&
                     !i_flush;
  assign req_free = (req_beats_left_r == '0) || (req_beats_left_r == BEATS_W'(1) && lit_issue);
  assign req_load = req_free && dec2_valid_r && emit_in_ready && !i_flush;
  assign emit_push = req_load;

  // a beat already asked for by the previous sequence of the page is not read again
  logic                  last_beat_valid_r;
  logic [BUF_BEAT_W-1:0] last_beat_r;
  logic                  req_last_r;
  logic                  req_reuse;

  assign req_reuse = !req_last_r && dec2_beats_r != '0 &&
                     (lit_issue ? dec2_first_beat_r == req_next_beat_r :
                                  last_beat_valid_r && dec2_first_beat_r == last_beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_beat_valid_r <= 1'b0;
      last_beat_r <= '0;
      req_last_r <= 1'b0;
    end else if (i_flush) begin
      last_beat_valid_r <= 1'b0;
      req_last_r <= 1'b0;
    end else begin
      if (lit_issue) begin
        last_beat_valid_r <= 1'b1;
        last_beat_r <= req_next_beat_r;
      end else if (req_load && req_last_r) begin
        last_beat_valid_r <= 1'b0;
      end
      if (req_load) begin
        req_last_r <= dec2_seq_r.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_next_beat_r  <= '0;
      req_beats_left_r <= '0;
    end else if (i_flush) begin
      req_beats_left_r <= '0;
    end else if (req_load) begin
      req_next_beat_r  <= dec2_first_beat_r + BUF_BEAT_W'(req_reuse);
      req_beats_left_r <= dec2_beats_r - BEATS_W'(req_reuse);
    end else if (lit_issue) begin
      req_next_beat_r  <= req_next_beat_r + 1'b1;
      req_beats_left_r <= req_beats_left_r - 1'b1;
    end
  end

  // A request already offered stays up through a flush, because the finder
  // may hold it in its arbiter. Its answer is then dropped.
  logic lit_rsp_keep;
  logic lit_rsp_drop;

  assign lit_rsp_drop = i_lit_rsp_valid && (lit_drop_r != '0);
  assign lit_rsp_keep = i_lit_rsp_valid && (lit_drop_r == '0) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lit_req_valid_r <= 1'b0;
      lit_req_beat_r <= '0;
      lit_req_stale_r <= 1'b0;
      lit_out_r <= '0;
      lit_drop_r <= '0;
    end else begin
      if (lit_issue) begin
        lit_req_valid_r <= 1'b1;
        lit_req_beat_r  <= req_next_beat_r;
        lit_req_stale_r <= 1'b0;
      end else if (lit_req_fire) begin
        lit_req_valid_r <= 1'b0;
      end else if (i_flush) begin
        lit_req_stale_r <= lit_req_valid_r;
      end
      lit_out_r <= lit_out_r + LIT_CNT_W'(lit_req_fire) - LIT_CNT_W'(i_lit_rsp_valid);
      if (i_flush) begin
        lit_drop_r <= lit_out_r + LIT_CNT_W'(lit_req_fire) - LIT_CNT_W'(i_lit_rsp_valid);
      end else begin
        lit_drop_r <= lit_drop_r + LIT_CNT_W'(lit_req_fire && lit_req_stale_r) -
                      LIT_CNT_W'(lit_rsp_drop);
      end
    end
  end

  logic                  tag_in_ready;
  logic                  tag_out_valid;
  logic [BUF_BEAT_W-1:0] tag_head;
  logic [ LIT_CNT_W-1:0] tag_count;

  tmc_fifo #(
      .WIDTH(BUF_BEAT_W),
      .DEPTH(LIT_DEPTH)
  ) u_tag_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (lit_req_fire && !lit_req_stale_r && !i_flush),
      .o_in_ready (tag_in_ready),
      .i_in_data  (lit_req_beat_r),
      .o_out_valid(tag_out_valid),
      .i_out_ready(lit_rsp_keep),
      .o_out_data (tag_head),
      .o_count    (tag_count)
  );

  assign o_lit_valid = lit_req_valid_r;
  assign o_lit_beat  = lit_req_beat_r;
  assign o_ecc_err   = i_lit_rsp_valid && i_lit_rsp_ecc_err && (lit_drop_r == '0) && !i_flush;

  tmc_fifo #(
      .WIDTH(DSEQ_W),
      .DEPTH(SEQ_DEPTH)
  ) u_emit_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (emit_push),
      .o_in_ready (emit_in_ready),
      .i_in_data  (dec2_seq_r),
      .o_out_valid(emit_out_valid),
      .i_out_ready(emit_pop),
      .o_out_data (emit_head),
      .o_count    (emit_count)
  );

  // emitter: header, literals and tail of one sequence, up to a beat a cycle
  logic [TAKE_W-1:0] take_hdr;
  logic [TAKE_W-1:0] take_lit;
  logic [TAKE_W-1:0] take_tail;
  logic [TAKE_W-1:0] space_left;
  logic [  TAKE_W:0] lit_avail;
  logic [ HDR_W-1:0] hdr_left_nxt;
  logic [SIZE_W-1:0] lit_left_nxt;
  logic [ POS_W-1:0] lit_pos_nxt;
  logic [ HDR_W-1:0] tail_left_nxt;
  logic              seq_finish;
  logic              emit_step;
  logic [       1:0] lit_pops;

  // The window's size is worked out for zero, one and two stale entries and
  // picked late, and the end of the sequence is found by compares that do not
  // wait for the takes.
  logic [  TAKE_W:0] avail_opt     [4];
  logic [       3:0] lit_fits_opt;
  logic              lit_fits;
  logic              hdr_fits;
  logic              tail_fits;
  logic [  SIZE_W:0] lit_tail_sum;

  logic [TAKE_W-1:0] part_opt      [4];
  logic [SIZE_W-1:0] part_left_opt [4];
  logic [ POS_W-1:0] part_pos_opt  [4];

  // each option also gives the part of a run that does not fit, and what is
  // left of it
  always_comb begin
    for (int stale = 0; stale < 4; stale++) begin
      if (lit_count_r >= LIT_CNT_W'(stale + 2)) begin
        avail_opt[stale] = (TAKE_W + 1)'(2 * BEAT_BYTES) -
                           (TAKE_W + 1)'(emit_lit_pos_r[BEAT_OFS_W-1:0]);
      end else if (lit_count_r == LIT_CNT_W'(stale + 1)) begin
        avail_opt[stale] = (TAKE_W + 1)'(BEAT_BYTES) -
                           (TAKE_W + 1)'(emit_lit_pos_r[BEAT_OFS_W-1:0]);
      end else begin
        avail_opt[stale] = '0;
      end
      lit_fits_opt[stale] = (emit_lit_left_r <= SIZE_W'(avail_opt[stale]));
      part_opt[stale] = (avail_opt[stale] < (TAKE_W + 1)'(space_left)) ?
                        TAKE_W'(avail_opt[stale]) : space_left;
      part_left_opt[stale] = emit_lit_left_r - SIZE_W'(part_opt[stale]);
      part_pos_opt[stale] = emit_lit_pos_r + POS_W'(part_opt[stale]);
    end
  end

  assign take_hdr = (emit_hdr_left_r > HDR_W'(BEAT_BYTES)) ? BEAT_TAKE : TAKE_W'(emit_hdr_left_r);
  assign space_left = BEAT_TAKE - take_hdr;
  assign lit_avail = avail_opt[lit_stale_count];
  assign hdr_fits = (emit_hdr_left_r <= HDR_W'(BEAT_BYTES));
  assign lit_fits = lit_fits_opt[lit_stale_count] && (emit_lit_left_r <= SIZE_W'(space_left));
  assign lit_tail_sum = (SIZE_W + 1)'(emit_lit_left_r) + (SIZE_W + 1)'(emit_tail_left_r);
  assign tail_fits = (lit_tail_sum <= (SIZE_W + 1)'(space_left));

  // takes and next counts picked from values worked out beside each other
  always_comb begin
    if (lit_fits) begin
      take_lit = TAKE_W'(emit_lit_left_r);
      lit_left_nxt = '0;
      lit_pos_nxt = emit_lit_pos_r + POS_W'(TAKE_W'(emit_lit_left_r));
      if (tail_fits) begin
        take_tail = TAKE_W'(emit_tail_left_r);
        tail_left_nxt = '0;
      end else begin
        take_tail = space_left - TAKE_W'(emit_lit_left_r);
        tail_left_nxt = HDR_W'(lit_tail_sum - (SIZE_W + 1)'(space_left));
      end
    end else begin
      take_lit = part_opt[lit_stale_count];
      lit_left_nxt = part_left_opt[lit_stale_count];
      lit_pos_nxt = part_pos_opt[lit_stale_count];
      take_tail = '0;
      tail_left_nxt = emit_tail_left_r;
    end
  end

  assign emit_step = emit_active_r && asm_advance;
  assign hdr_left_nxt = emit_hdr_left_r - HDR_W'(take_hdr);
  assign seq_finish = emit_step && hdr_fits && lit_fits && tail_fits;
  assign emit_pop = emit_out_valid && asm_advance && (!emit_active_r || seq_finish) && !i_flush &&
                    !lit_drop_all_r;

  // Beats behind the position the emitter goes on from are dropped. The last
  // beat of a run stays for the next sequence, which may start in it.

  // Pops are worked out from registers alone, to keep them off the emitter's
  // loop. Head beats behind the current position are stale. One step can
  // leave two of them (a crossed beat and the end of a run), which are popped
  // in the next cycle while the window starts past them.
  function automatic logic [LIT_PTR_W-1:0] lit_ptr_add(input logic [LIT_PTR_W-1:0] ptr,
                                                       input logic [2:0] step);
    logic [LIT_PTR_W:0] sum;
    sum = (LIT_PTR_W + 1)'(ptr) + (LIT_PTR_W + 1)'(step);
    return (sum >= (LIT_PTR_W + 1)'(LIT_DEPTH)) ? LIT_PTR_W'(sum - (LIT_PTR_W + 1)'(LIT_DEPTH)) :
                                                  LIT_PTR_W'(sum);
  endfunction

  assign lit_stale = (lit_count_r != '0) && (head_tag_r[0] < emit_lit_pos_r[POS_W-1:BEAT_OFS_W]);
  assign lit_stale_next = lit_stale && (lit_count_r >= LIT_CNT_W'(2)) &&
                          (head_tag_r[1] < emit_lit_pos_r[POS_W-1:BEAT_OFS_W]);
  assign lit_stale_count = 2'(lit_stale) + 2'(lit_stale_next);
  assign lit_win_lo = lit_ptr_add(lit_head_r, 3'(lit_stale_count));
  assign lit_win_hi = lit_ptr_add(lit_head_r, 3'(lit_stale_count) + 3'd1);

  // copies of the three oldest tags, so the stale test needs no read of the queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 3; k++) begin
        head_tag_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (32'(k) + 32'(lit_pops) < 32'(lit_count_r)) begin
          head_tag_r[k] <= lit_tag_r[lit_ptr_add(lit_head_r, 3'(k)+3'(lit_pops))];
        end else if (lit_rsp_keep && 32'(k) + 32'(lit_pops) == 32'(lit_count_r)) begin
          head_tag_r[k] <= tag_head;
        end
      end
    end
  end

  always_comb begin
    if (lit_drop_all_r) begin
      lit_pops = (lit_count_r >= LIT_CNT_W'(2)) ? 2'd2 : 2'(lit_count_r);
    end else begin
      lit_pops = lit_stale_count;
    end
  end

  // the last beat of a page is dropped once its last sequence is out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lit_drop_all_r <= 1'b0;
    end else if (i_flush) begin
      lit_drop_all_r <= 1'b0;
    end else if (seq_finish && emit_last_r) begin
      lit_drop_all_r <= 1'b1;
    end else if (lit_count_r <= LIT_CNT_W'(2)) begin
      lit_drop_all_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_active_r <= 1'b0;
      emit_token_r <= '0;
      emit_lit_rem_r <= '0;
      emit_match_rem_r <= '0;
      emit_lit_ext_r <= 1'b0;
      emit_match_ext_r <= 1'b0;
      emit_offset_r <= '0;
      emit_last_r <= 1'b0;
      emit_hdr_left_r <= '0;
      emit_hdr_pos_r <= '0;
      emit_lit_left_r <= '0;
      emit_lit_pos_r <= '0;
      emit_tail_left_r <= '0;
      emit_tail_pos_r <= '0;
    end else if (i_flush) begin
      emit_active_r <= 1'b0;
    end else if (emit_pop) begin
      emit_active_r <= 1'b1;
      emit_token_r <= emit_head.token;
      emit_lit_rem_r <= emit_head.lit_rem;
      emit_match_rem_r <= emit_head.match_rem;
      emit_lit_ext_r <= emit_head.lit_ext;
      emit_match_ext_r <= emit_head.match_ext;
      emit_offset_r <= emit_head.offset;
      emit_last_r <= emit_head.last;
      emit_hdr_left_r <= emit_head.hdr_len;
      emit_hdr_pos_r <= '0;
      emit_lit_left_r <= emit_head.lit_len;
      emit_lit_pos_r <= emit_head.lit_pos;
      emit_tail_left_r <= emit_head.tail_len;
      emit_tail_pos_r <= '0;
    end else if (seq_finish) begin
      emit_active_r <= 1'b0;
    end else if (emit_step) begin
      emit_hdr_left_r  <= hdr_left_nxt;
      emit_hdr_pos_r   <= emit_hdr_pos_r + HDR_W'(take_hdr);
      emit_lit_left_r  <= lit_left_nxt;
      emit_lit_pos_r   <= lit_pos_nxt;
      emit_tail_left_r <= tail_left_nxt;
      emit_tail_pos_r  <= emit_tail_pos_r + HDR_W'(take_tail);
    end
  end

  // literal data queue with a two-beat window at its head
  assign lit_next_head = (lit_head_r == LIT_PTR_W'(LIT_DEPTH - 1)) ? '0 : lit_head_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lit_head_r  <= '0;
      lit_tail_r  <= '0;
      lit_count_r <= '0;
    end else if (i_flush) begin
      lit_head_r  <= '0;
      lit_tail_r  <= '0;
      lit_count_r <= '0;
    end else begin
      if (lit_rsp_keep) begin
        lit_tail_r <= (lit_tail_r == LIT_PTR_W'(LIT_DEPTH - 1)) ? '0 : lit_tail_r + 1'b1;
      end
      if (lit_pops == 2'd1) begin
        lit_head_r <= lit_next_head;
      end else if (lit_pops == 2'd2) begin
        lit_head_r <= (lit_next_head == LIT_PTR_W'(LIT_DEPTH - 1)) ? '0 : lit_next_head + 1'b1;
      end
      lit_count_r <= lit_count_r + LIT_CNT_W'(lit_rsp_keep) - LIT_CNT_W'(lit_pops);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lit_rsp_keep) begin
      lit_data_r[lit_tail_r] <= i_lit_rsp_data;
      lit_tag_r[lit_tail_r]  <= tag_head;
    end
  end

  // assembly stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asm_valid_r <= 1'b0;
      asm_take_hdr_r <= '0;
      asm_hdr_pos_r <= '0;
      asm_hdr_left_r <= '0;
      asm_tail_pos_r <= '0;
      asm_tail_left_r <= '0;
      asm_token_r <= '0;
      asm_lit_rem_r <= '0;
      asm_match_rem_r <= '0;
      asm_lit_ext_r <= 1'b0;
      asm_match_ext_r <= 1'b0;
      asm_offset_r <= '0;
      asm_window_r <= '0;
      asm_window_shift_r <= '0;
      asm_lit_edge_r <= '0;
      asm_tail_edge_r <= '0;
      asm_end_r <= 1'b0;
    end else if (i_flush) begin
      asm_valid_r <= 1'b0;
    end else if (asm_advance) begin
      asm_valid_r <= emit_step && (take_hdr != '0 || take_lit != '0 || take_tail != '0);
      asm_take_hdr_r <= take_hdr;
      asm_hdr_pos_r <= emit_hdr_pos_r;
      asm_hdr_left_r <= emit_hdr_left_r;
      asm_tail_pos_r <= emit_tail_pos_r;
      asm_tail_left_r <= emit_tail_left_r;
      asm_token_r <= emit_token_r;
      asm_lit_rem_r <= emit_lit_rem_r;
      asm_match_rem_r <= emit_match_rem_r;
      asm_lit_ext_r <= emit_lit_ext_r;
      asm_match_ext_r <= emit_match_ext_r;
      asm_offset_r <= emit_offset_r;
      asm_window_r <= {lit_data_r[lit_win_hi], lit_data_r[lit_win_lo]};
      asm_window_shift_r <= 6'(emit_lit_pos_r[BEAT_OFS_W-1:0]) - 6'(take_hdr);
      asm_lit_edge_r <= (TAKE_W + 1)'(take_hdr) + (TAKE_W + 1)'(take_lit);
      asm_tail_edge_r <= (TAKE_W + 1)'(take_hdr) + (TAKE_W + 1)'(take_lit) +
                         (TAKE_W + 1)'(take_tail);
      asm_end_r <= seq_finish && emit_last_r;
    end
  end

  // byte assembly
  logic [2*DATA_W-1:0] window_rotated;
  logic [  DATA_W-1:0] chunk_data;
  logic [    TAKE_W:0] lit_edge;
  logic [    TAKE_W:0] tail_edge;

  assign window_rotated = (asm_window_r >> (8 * asm_window_shift_r)) |
                          (asm_window_r << (2 * DATA_W - 8 * asm_window_shift_r));
  assign lit_edge = asm_lit_edge_r;
  assign tail_edge = asm_tail_edge_r;

  always_comb begin
    logic [HDR_W-1:0] hdr_index;
    logic [HDR_W-1:0] tail_rel;
    logic [HDR_W-1:0] tail_index;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      hdr_index  = asm_hdr_pos_r + HDR_W'(lane);
      tail_rel   = HDR_W'(lane) - HDR_W'(lit_edge);
      tail_index = asm_tail_pos_r + tail_rel;
      if (TAKE_W'(lane) < asm_take_hdr_r) begin
        if (hdr_index == '0) begin
          chunk_data[8*lane+:8] = asm_token_r;
        end else if (asm_lit_ext_r && HDR_W'(lane) == asm_hdr_left_r - 1'b1) begin
          chunk_data[8*lane+:8] = asm_lit_rem_r;
        end else begin
          chunk_data[8*lane+:8] = 8'hFF;
        end
      end else if ((TAKE_W + 1)'(lane) < lit_edge) begin
        chunk_data[8*lane+:8] = window_rotated[8*lane+:8];
      end else if ((TAKE_W + 1)'(lane) < tail_edge) begin
        if (tail_index == '0) begin
          chunk_data[8*lane+:8] = asm_offset_r[7:0];
        end else if (tail_index == HDR_W'(1)) begin
          chunk_data[8*lane+:8] = 8'(asm_offset_r[POS_W-1:8]);
        end else if (asm_match_ext_r && tail_rel == asm_tail_left_r - 1'b1) begin
          chunk_data[8*lane+:8] = asm_match_rem_r;
        end else begin
          chunk_data[8*lane+:8] = 8'hFF;
        end
      end else begin
        chunk_data[8*lane+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r  <= '0;
      out_count_r <= '0;
      out_end_r   <= 1'b0;
    end else if (i_flush) begin
      out_valid_r <= 1'b0;
    end else if (out_advance) begin
      out_valid_r <= asm_valid_r;
      out_data_r  <= chunk_data;
      out_count_r <= TAKE_W'(tail_edge);
      out_end_r   <= asm_end_r;
    end
  end

  assign o_chunk_valid = out_valid_r;
  assign o_chunk_data = out_data_r;
  assign o_chunk_count = out_count_r;
  assign o_chunk_end = out_end_r;

  assign o_idle = !dec1_valid_r && !dec2_valid_r && req_beats_left_r == '0 && emit_count == '0 &&
                  !emit_active_r && !asm_valid_r && !out_valid_r && !lit_req_valid_r &&
                  lit_out_r == '0;

`ifndef SYNTHESIS
  // extension counts checked against shifts and adds: runs * 255 + rest
  logic [SIZE_W-1:0] dec1_match_len_r;

  always_ff @(posedge i_clk) begin
    if (dec1_advance && i_seq_valid) begin
      dec1_match_len_r <= i_seq.match_len;
    end
  end

  function automatic logic ext_exact(input logic [SIZE_W-1:0] over,
                                     input logic [EXT_RUNS_W-1:0] runs, input logic [7:0] rest);
    logic [SIZE_W+1:0] whole;
    whole = ((SIZE_W + 2)'(runs) << 8) - (SIZE_W + 2)'(runs) + (SIZE_W + 2)'(rest);
    return rest != 8'hFF && whole == (SIZE_W + 2)'(over);
  endfunction

  a_lit_runs_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec1_valid_r && dec1_lit_ext_r |->
    ext_exact(
      dec1_lit_len_r - NIBBLE_MAX, lit_runs, dec_seq.lit_rem
  ));

  a_match_runs_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec1_valid_r && dec1_match_ext_r |->
    ext_exact(
      dec1_match_len_r - SIZE_W'(MIN_MATCH) - NIBBLE_MAX, match_runs, dec_seq.match_rem
  ));

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid && !i_chunk_ready && !i_flush |=> o_chunk_valid && $stable(
      o_chunk_data
  ) && $stable(
      o_chunk_count
  ) && $stable(
      o_chunk_end
  ));

  a_lit_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lit_valid && !i_lit_ready |=> o_lit_valid && $stable(
      o_lit_beat
  ));

  a_chunk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid |-> o_chunk_count != '0 && o_chunk_count <= BEAT_TAKE);

  a_lit_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lit_rsp_valid |-> lit_out_r != '0);

  a_lit_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lit_count_r) <= LIT_DEPTH);

  a_lit_tags_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_count == lit_out_r - lit_drop_r);

  a_lit_tag_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lit_rsp_keep |-> tag_out_valid);

  a_lit_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lit_req_fire && !lit_req_stale_r && !i_flush |-> tag_in_ready);

  a_lit_window_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_step && take_lit != '0 |-> lit_tag_r[lit_win_lo] ==
    emit_lit_pos_r[POS_W-1:BEAT_OFS_W]);

  a_lit_window_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_step && 32'(emit_lit_pos_r[BEAT_OFS_W-1:0]) + 32'(take_lit) > BEAT_BYTES |->
    lit_tag_r[lit_win_hi] == emit_lit_pos_r[POS_W-1:BEAT_OFS_W] + 1'b1);

  a_lit_two_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lit_stale_next && lit_count_r >= LIT_CNT_W'(3) && !lit_drop_all_r |->
    lit_tag_r[lit_ptr_add(
      lit_head_r, 3'd2
  )] >= emit_lit_pos_r[POS_W-1:BEAT_OFS_W]);

  a_head_tags_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (lit_count_r == '0 || head_tag_r[0] == lit_tag_r[lit_head_r]) &&
    (lit_count_r < LIT_CNT_W'(2) || head_tag_r[1] == lit_tag_r[lit_next_head]));

  a_finish_matches_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_step |-> seq_finish == (hdr_left_nxt == '0 && lit_left_nxt == '0 && tail_left_nxt == '0));

  a_lit_pops_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lit_pops) <= 32'(lit_count_r));

  a_emit_stall_only_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_step && take_hdr == '0 && take_lit == '0 && take_tail == '0 |->
    emit_lit_left_r != '0 && lit_avail == '0);
`endif

endmodule
