module tmc_dcopy
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_start,
    input logic              i_flush,
    input logic [SIZE_W-1:0] i_page_size,
    input logic              i_dict,
    input logic [SIZE_W-1:0] i_dict_bytes,

    input  logic  [SEGQ_COUNT_W-1:0] i_seg_count,
    input  dseg_t                    i_seg      [SLOTS],
    output logic  [PUSH_COUNT_W-1:0] o_pop_count,

    input logic [WLINES_COUNT_W-1:0] i_line_free,

    output logic                   o_replica,
    output logic                   o_rd_en       [FAR_READS],
    output logic [BANK_ADDR_W-1:0] o_rd_even_addr[FAR_READS],
    output logic [BANK_ADDR_W-1:0] o_rd_odd_addr [FAR_READS],
    input  logic [     PAIR_W-1:0] i_rd_data     [FAR_READS],
    input  logic [ PAIR_WORDS-1:0] i_rd_single   [FAR_READS],
    input  logic [ PAIR_WORDS-1:0] i_rd_double   [FAR_READS],

    output logic                  o_line_valid,
    output logic [LINE_IDX_W-1:0] o_line_idx,
    output logic [    LINE_W-1:0] o_line_data,
    output logic [    PAIR_W-1:0] o_line_pair,

    output logic o_ecc_corr,
    output logic o_ecc_err,
    output logic o_ecc_dict,

    input  logic                  i_load_valid,
    input  logic                  i_load_high,
    input  logic [LINE_IDX_W-1:0] i_load_line,
    input  logic [    DATA_W-1:0] i_load_data,
    output logic                  o_load_wr,
    output logic                  o_blocked,
    output logic                  o_idle,
    output logic [    SIZE_W-1:0] o_op
);

  typedef logic [4*COPY_BYTES*COPY_BYTES-1:0] mod_table_t;

  // remainder of a position within a repeating run, by offset and position
  function automatic mod_table_t mod_table();
    mod_table_t table_out;
    for (int offset = 0; offset < COPY_BYTES; offset++) begin
      for (int rel = 0; rel < COPY_BYTES; rel++) begin
        table_out[4*(COPY_BYTES*offset+rel)+:4] = (offset == 0) ? 4'(rel) : 4'(rel % offset);
      end
    end
    return table_out;
  endfunction

  localparam mod_table_t MOD_TABLE = mod_table();
  // Each round follows every pointer once on the result of the round before,
  // so two rounds resolve the three hops that four segments can chain.
  localparam int unsigned ROUNDS = 2;

  typedef struct packed {
    logic                    valid;
    logic                    is_match;
    logic                    far_match;
    logic                    far_read;
    logic [FAR_READ_W-1:0]   port;
    logic [COPY_COUNT_W-1:0] kstart;
    logic [COPY_COUNT_W-1:0] count;
    logic [COPY_COUNT_W-1:0] mstart;
    logic [OFFSET_W-1:0]     offset;
    logic [COPY_IDX_W-1:0]   lit_base;
    logic [8*LIT_BYTES-1:0]  data;
  } slot_t;

  typedef struct packed {
    logic  intra;
    dsrc_t src;
  } ref_t;

  // job
  logic                     active_r;
  logic  [      SIZE_W-1:0] page_r;
  logic                     big_r;
  logic                     small_r;
  logic  [      SIZE_W-1:0] op_r;
  logic  [COPY_COUNT_W-1:0] done_r;
  logic                     head_partial_r;
  logic  [      SIZE_W-1:0] head_rem_r;
  logic  [             2:0] lines_inflight_r;
  logic                     dict_r;
  logic  [      SIZE_W-1:0] dict_bytes_r;

  // window load from the dictionary's last two lines
  logic                     pre_read;
  logic                     pre_data_r;
  logic                     pre_fill_r;
  logic  [  PAIR_WORDS-1:0] pre_words;

  // layout
  slot_t                    lay              [       SLOTS];
  logic  [      SIZE_W-1:0] rem_full         [       SLOTS];
  logic                     rem_long         [       SLOTS];
  logic  [COPY_COUNT_W-1:0] rem_short        [       SLOTS];
  logic  [             5:0] placed           [       SLOTS];
  logic                     ends_in          [       SLOTS];
  logic  [COPY_COUNT_W-1:0] clipped          [       SLOTS];
  logic                     take             [       SLOTS];
  logic                     far_copy         [       SLOTS];
  logic  [  FAR_READ_W-1:0] port             [       SLOTS];
  logic  [  FAR_READ_W-1:0] open_ahead       [       SLOTS];
  logic  [COPY_COUNT_W-1:0] lits_left        [       SLOTS];
  logic                     far_here         [       SLOTS];
  logic                     lit_take         [       SLOTS];
  logic  [COPY_COUNT_W-1:0] lit_end          [       SLOTS];
  logic                     lit_line         [       SLOTS];
  logic  [      SIZE_W-1:0] lit_rem;
  logic  [      SIZE_W-1:0] pair_base        [       SLOTS];
  logic                     pair_high        [       SLOTS];
  logic                     pair_edge        [       SLOTS];
  logic                     high             [       SLOTS];
  logic                     far_second       [       SLOTS];
  logic                     in_dict          [       SLOTS];
  logic                     line_at          [       SLOTS];
  logic                     cut_at           [       SLOTS];
  logic  [      SIZE_W-1:0] rem_after        [       SLOTS];
  logic  [COPY_COUNT_W-1:0] done_after       [       SLOTS];
  logic  [      SIZE_W-1:0] cut_rem;
  logic  [COPY_COUNT_W-1:0] cut_done;
  logic                     copy_wait;
  logic  [COPY_COUNT_W-1:0] lay_count;
  logic  [PUSH_COUNT_W-1:0] lay_pops;
  logic  [COPY_COUNT_W-1:0] lay_done;
  logic                     lay_partial;
  logic  [      SIZE_W-1:0] lay_rem;
  logic                     lay_line;
  logic  [             6:0] to_line_end;
  logic                     line_near;
  logic  [             2:0] inflight_same;
  logic  [             2:0] inflight_more;
  logic  [             5:0] op_low_sum;
  logic  [      SIZE_W-7:0] op_line_next;
  logic  [      SIZE_W-1:0] lay_op;
  logic                     credit_ok;
  logic                     issue;

  // resolve
  logic                     s1_valid_r;
  logic  [      SIZE_W-1:0] s1_op_r;
  logic  [COPY_COUNT_W-1:0] s1_count_r;
  slot_t                    s1_slot_r        [       SLOTS];
  ref_t                     s1_ref           [  COPY_BYTES];
  logic  [             7:0] s1_lane          [  COPY_BYTES];
  logic  [  PAIR_WORDS-1:0] s1_used          [   FAR_READS];
  logic  [  PAIR_WORDS-1:0] s1_dict_words;

  // compose
  logic                     s2_valid_r;
  logic  [       POS_W-1:0] s2_op_r;
  logic  [COPY_COUNT_W-1:0] s2_count_r;
  ref_t                     s2_ref_r         [  COPY_BYTES];
  logic  [             7:0] s2_lane_r        [  COPY_BYTES];
  logic  [  PAIR_WORDS-1:0] s2_used_r        [   FAR_READS];
  logic  [  PAIR_WORDS-1:0] s2_dict_used_r;
  logic                     s2_check_r;
  ref_t                     s2_final         [  COPY_BYTES];
  logic                     s2_corr;
  logic                     s2_err;
  logic                     s2_err_dict;

  // gather
  logic                     s3_valid_r;
  logic  [       POS_W-1:0] s3_op_r;
  logic  [COPY_COUNT_W-1:0] s3_count_r;
  dsrc_t                    s3_src_r         [  COPY_BYTES];
  logic  [             7:0] s3_lane_r        [  COPY_BYTES];
  logic  [             7:0] s3_far_r         [   FAR_READS] [WINDOW_BYTES];
  logic  [             7:0] s3_out           [  COPY_BYTES];
  logic                     s3_line;
  logic                     s3_corr_r;
  logic                     s3_err_r;
  logic                     s3_err_dict_r;
  logic  [             7:0] win_r            [WINDOW_BYTES];

  // line write
  logic                     s4_valid_r;
  logic                     s4_load_r;
  logic  [  LINE_IDX_W-1:0] s4_line_r;
  logic                     load_line;

  // Literals of each slot still to be placed. A segment without a match is
  // all literals, whatever its lits field holds, and done_r stops at 16, so
  // it also tells that the head's literals are finished.
  always_comb begin
    logic [COPY_COUNT_W-1:0] lits;
    for (int s = 0; s < SLOTS; s++) begin
      lits = i_seg[s].is_match ? i_seg[s].lits : COPY_COUNT_W'(LIT_BYTES);
      if (s == 0 && head_partial_r) begin
        lits_left[s] = (lits > done_r) ? lits - done_r : '0;
      end else begin
        lits_left[s] = lits;
      end
    end
  end

  // Far reads of a 64 KB page whose line pair reaches 16 KB must use copy A.
  // The pair starts at op + placed + literals left - offset, so the test is
  // split into a compare of registers and a 4-bit carry with the placement,
  // which keeps the full-width sum off the layout chain.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pair_base[s] = op_r + SIZE_W'(LINE_BYTES) + SIZE_W'(lits_left[s]) - SIZE_W'(i_seg[s].offset);
      pair_high[s] = (pair_base[s] >= SIZE_W'(PAGE_16K));
      pair_edge[s] = (pair_base[s][SIZE_W-1:4] == (SIZE_W - 4)'((PAGE_16K - 16) >> 4));
    end
  end

  // Layout of up to four segments into 16 output bytes. Every slot is
  // placed from the clipped lengths of the slots ahead of it, so no slot
  // waits for the count or the pop decision of the one before.
  always_comb begin
    logic [SIZE_W-1:0] rem;
    logic [5:0] sum;
    logic [1:0] far_count;
    logic far_full;
    logic high_seen;
    logic taking;
    logic fits;
    logic waits;
    sum = '0;
    far_count = '0;
    high_seen = 1'b0;
    taking = 1'b1;
    copy_wait = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      rem = (s == 0 && head_partial_r) ? head_rem_r : i_seg[s].len;
      rem_full[s] = rem;
      rem_long[s] = (rem > SIZE_W'(COPY_BYTES));
      rem_short[s] = rem_long[s] ? COPY_COUNT_W'(COPY_BYTES) : COPY_COUNT_W'(rem);
      placed[s] = sum;
      // A far match whose literals fill the rest of the cycle reads nothing
      // yet, so it neither counts against the far reads nor waits for one.
      far_here[s] = i_seg[s].far_match && (sum + 6'(lits_left[s]) < 6'(COPY_BYTES));
      lit_end[s] = COPY_COUNT_W'(sum) + lits_left[s];
      lit_line[s] = line_near && (7'(lit_end[s]) >= to_line_end);
      sum = sum + 6'(rem_short[s]);
      ends_in[s] = (sum <= 6'(COPY_BYTES));
      line_at[s] = line_near && (7'(sum) >= to_line_end);
      // The parser marks a match that starts in the dictionary, which only
      // copy A holds. Its later chunks keep copy A when they reach the page.
      in_dict[s] = i_seg[s].far_match && i_seg[s].before_page;
      high[s] = big_r && far_here[s]
              && (pair_high[s] || (pair_edge[s]
                                    && (5'(pair_base[s][3:0]) + 5'(placed[s][3:0]) >= 5'd16)));
      high[s] = high[s] || (in_dict[s] && far_here[s]);
      far_second[s] = far_here[s] && far_count == 2'd1;
      // A 4 KB job has a read port for every slot. Other jobs have two.
      far_full = !small_r && far_count == 2'd2;
      fits = taking && (SEGQ_COUNT_W'(s) < i_seg_count) && (placed[s] < 6'(COPY_BYTES));
      waits = far_here[s] && !far_full && high_seen && high[s];
      take[s] = fits && !(far_here[s] && far_full) && !waits;
      // A far match that cannot be read this cycle still lets its literals
      // go, and the cycle ends at the match.
      lit_take[s] = fits && far_here[s] && (far_full || waits) && (lits_left[s] != '0);
      copy_wait = copy_wait || (fits && waits);
      if (far_here[s] && high[s]) begin
        high_seen = 1'b1;
      end
      if (far_here[s]) begin
        far_count = far_count + 1'b1;
      end
      taking = take[s];
      clipped[s] = ends_in[s] ? sum[COPY_COUNT_W-1:0] : COPY_COUNT_W'(COPY_BYTES);
    end
  end

  // The first far read takes copy A and the second copy B, unless only the
  // second reaches 16 KB or the dictionary, when the two swap.
  always_comb begin
    logic second_high;
    second_high = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (take[s] && far_second[s] && high[s]) begin
        second_high = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (far_second[s]) begin
        far_copy[s] = high[s] ? 1'(COPY_A) : 1'(COPY_B);
      end else begin
        far_copy[s] = second_high ? 1'(COPY_B) : 1'(COPY_A);
      end
    end
  end

  // Ports of a 4 KB job. A marked match reads port 0, which holds the
  // dictionary, and the others take the remaining ports in slot order. Each
  // slot counts the unmarked far matches ahead of it from the segment flags,
  // and whether a marked one is taken only adds one at the end.
  always_comb begin
    logic [FAR_READ_W-1:0] open_count;
    logic marked_taken;
    open_count = '0;
    marked_taken = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      open_ahead[s] = open_count;
      if (i_seg[s].far_match && !i_seg[s].before_page) begin
        open_count = open_count + 1'b1;
      end
      if (take[s] && in_dict[s]) begin
        marked_taken = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!small_r) begin
        port[s] = FAR_READ_W'(far_copy[s]);
      end else if (in_dict[s]) begin
        port[s] = FAR_READ_W'(READ_A);
      end else begin
        port[s] = open_ahead[s] + FAR_READ_W'(marked_taken);
      end
    end
  end

  // Only the slot that crosses the 16th byte can be cut, and the sums alone
  // find it. Each slot forms its own remainder, the cut slot picks one, and
  // the pop decision only gates the result. Formed per taken slot instead,
  // the subtracts were shared by synthesis behind the decision.
  always_comb begin
    logic [COPY_COUNT_W-1:0] room;
    logic [5:0] done_sum;
    cut_rem  = '0;
    cut_done = '0;
    for (int s = 0; s < SLOTS; s++) begin
      room = COPY_COUNT_W'(COPY_BYTES) - COPY_COUNT_W'(placed[s]);
      cut_at[s] = (SEGQ_COUNT_W'(s) < i_seg_count) && (placed[s] < 6'(COPY_BYTES))
                && !(ends_in[s] && !rem_long[s]);
      rem_after[s] = rem_full[s] - SIZE_W'(room);
      done_sum = 6'((s == 0) ? done_r : '0) + 6'(room);
      done_after[s] = (done_sum > 6'(LIT_BYTES)) ? COPY_COUNT_W'(LIT_BYTES) : COPY_COUNT_W'(done_sum);
      cut_rem = cut_rem | (rem_after[s] & {SIZE_W{cut_at[s]}});
      cut_done = cut_done | (done_after[s] & {COPY_COUNT_W{cut_at[s]}});
    end
  end

  always_comb begin
    logic [COPY_COUNT_W-1:0] room;
    lay_count = '0;
    lay_pops = '0;
    lay_partial = 1'b0;
    lit_rem = '0;
    for (int s = 0; s < SLOTS; s++) begin
      lay[s] = '0;
      room   = COPY_COUNT_W'(COPY_BYTES) - COPY_COUNT_W'(placed[s]);
      if (lit_take[s]) begin
        lay[s].valid = 1'b1;
        lay[s].is_match = 1'b1;
        lay[s].kstart = COPY_COUNT_W'(placed[s]);
        lay[s].count = lits_left[s];
        lay[s].mstart = lit_end[s];
        lay[s].offset = i_seg[s].offset;
        lay[s].lit_base = (s == 0) ? COPY_IDX_W'(done_r) : '0;
        lay[s].data = i_seg[s].data;
        lay_count = lit_end[s];
        lay_partial = 1'b1;
        lit_rem = rem_full[s] - SIZE_W'(lits_left[s]);
      end
      if (take[s]) begin
        lay[s].valid = 1'b1;
        lay[s].is_match = i_seg[s].is_match;
        lay[s].far_match = i_seg[s].far_match;
        lay[s].port = port[s];
        lay[s].kstart = COPY_COUNT_W'(placed[s]);
        lay[s].count = ends_in[s] ? rem_short[s] : room;
        lay[s].mstart = COPY_COUNT_W'(placed[s]) + lits_left[s];
        lay[s].far_read = i_seg[s].far_match && (lits_left[s] < lay[s].count);
        lay[s].offset = i_seg[s].offset;
        lay[s].lit_base = (s == 0) ? COPY_IDX_W'(done_r) : '0;
        lay[s].data = i_seg[s].data;
        lay_count = clipped[s];
        if (ends_in[s] && !rem_long[s]) begin
          lay_pops = lay_pops + 1'b1;
        end else begin
          lay_partial = 1'b1;
        end
      end
    end
  end

  // the literals of a waiting match are all placed, so its done count is
  // its literal count
  always_comb begin
    lay_rem  = lay_partial ? cut_rem : '0;
    lay_done = lay_partial ? cut_done : '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (lit_take[s]) begin
        lay_rem  = lit_rem;
        lay_done = i_seg[s].lits;
      end
    end
  end

  // A line leaves at the write stage three cycles after layout. Room for it
  // is reserved here so the pipeline behind layout never stalls. Layout waits
  // for one free line whether or not it completes one, and the sums with op
  // are formed from registers, to keep the segment count off both.
  assign to_line_end = 7'(LINE_BYTES) - 7'(op_r[5:0]);
  assign op_line_next = op_r[SIZE_W-1:6] + 1'b1;

  // The line end is found from the sum at each taken slot, because the
  // clipped count only grows from slot to slot and only a position within
  // 16 bytes of the end can reach it. This keeps the count's select off the
  // compare.
  assign line_near = (to_line_end <= 7'(COPY_BYTES));
  always_comb begin
    lay_line = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      lay_line = lay_line || (take[s] && line_at[s]) || (lit_take[s] && lit_line[s]);
    end
  end

  assign op_low_sum = op_r[5:0] + 6'(lay_count);
  assign lay_op = {lay_line ? op_line_next : op_r[SIZE_W-1:6], op_low_sum};
  assign credit_ok = (WLINES_COUNT_W'(lines_inflight_r) < i_line_free);
  assign issue = active_r && !i_start && !i_flush && (op_r != page_r) && (i_seg_count != '0)
               && credit_ok;
  assign o_pop_count = issue ? lay_pops : '0;
  assign o_blocked = active_r && (i_seg_count != '0) && !credit_ok;

  // both counts are summed from registers and the new line only selects
  assign inflight_same = lines_inflight_r - 3'(s4_valid_r);
  assign inflight_more = lines_inflight_r + 3'd1 - 3'(s4_valid_r);

  // Source of every output byte. Each slot forms its own candidate for every
  // byte, and the slot that covers the byte picks one at the end, to keep
  // the slot choice and the remainder lookup in parallel.
  always_comb begin
    logic [COPY_IDX_W-1:0] rel;
    logic [COPY_IDX_W-1:0] match_rel;
    logic [COPY_IDX_W-1:0] reach;
    logic signed [6:0] back;
    logic [WINDOW_IDX_W-1:0] behind;
    ref_t cand;
    logic [7:0] lane;
    logic covers;
    logic literal;
    for (int p = 0; p < FAR_READS; p++) begin
      s1_used[p] = '0;
    end
    for (int k = 0; k < COPY_BYTES; k++) begin
      s1_ref[k]  = '0;
      s1_lane[k] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        covers = s1_slot_r[s].valid && (5'(k) >= s1_slot_r[s].kstart)
               && (5'(k) < s1_slot_r[s].kstart + s1_slot_r[s].count);
        rel = 4'(5'(k) - s1_slot_r[s].kstart);
        match_rel = 4'(5'(k) - s1_slot_r[s].mstart);
        literal = (5'(k) < s1_slot_r[s].mstart);
        behind = WINDOW_IDX_W'(s1_op_r) + WINDOW_IDX_W'(k) - WINDOW_IDX_W'(s1_slot_r[s].offset);
        reach = MOD_TABLE[4*{s1_slot_r[s].offset[3:0], match_rel}+:4];
        back = 7'(s1_slot_r[s].mstart) - 7'(s1_slot_r[s].offset[3:0]) + 7'(reach);
        cand = '0;
        lane = '0;
        if (literal) begin
          cand.src.src = SRC_LANE;
          cand.src.idx = WINDOW_IDX_W'(k);
          lane = s1_slot_r[s].data[8*COPY_IDX_W'(s1_slot_r[s].lit_base+rel)+:8];
        end else if (s1_slot_r[s].far_match) begin
          cand.src.src = src_e'({1'b1, s1_slot_r[s].port});
          cand.src.idx = behind;
        end else if (s1_slot_r[s].offset >= OFFSET_W'(COPY_BYTES)) begin
          cand.src.src = SRC_WIN;
          cand.src.idx = behind;
        end else if (back < 0) begin
          // short offset, the run repeats its last offset bytes
          cand.src.src = SRC_WIN;
          cand.src.idx = WINDOW_IDX_W'(s1_op_r) + WINDOW_IDX_W'(back);
        end else if (back >= 7'(s1_slot_r[s].kstart)) begin
          // The source is a literal of this slot, taken straight from its
          // lane, so a chain stays within the two rounds of compose.
          cand.src.src = SRC_LANE;
          cand.src.idx = WINDOW_IDX_W'(back);
        end else begin
          cand.intra   = 1'b1;
          cand.src.idx = WINDOW_IDX_W'(back);
        end
        if (covers) begin
          s1_ref[k]  = s1_ref[k] | cand;
          s1_lane[k] = s1_lane[k] | lane;
          if (!literal && s1_slot_r[s].far_match) begin
            s1_used[s1_slot_r[s].port][behind[WINDOW_IDX_W-1:3]] = 1'b1;
          end
        end
      end
    end
  end

  // Far reads, two lines of each copy. The even bank is read at line
  // (base + 64) / 128 and the odd bank at base / 128, so each address is one
  // three-term sum per slot and the slot is picked after the sums.
  always_comb begin
    // the bits below the line only carry into the sums
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SIZE_W-1:0] odd_base;
    logic [SIZE_W-1:0] even_base;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int p = 0; p < FAR_READS; p++) begin
      o_rd_en[p] = 1'b0;
      o_rd_odd_addr[p] = '0;
      o_rd_even_addr[p] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      odd_base = s1_op_r + SIZE_W'(s1_slot_r[s].mstart) - SIZE_W'(s1_slot_r[s].offset);
      even_base = s1_op_r + (SIZE_W'(s1_slot_r[s].mstart) | SIZE_W'(LINE_BYTES))
                - SIZE_W'(s1_slot_r[s].offset);
      if (s1_slot_r[s].valid && s1_slot_r[s].far_read) begin
        o_rd_en[s1_slot_r[s].port] = s1_valid_r;
        o_rd_odd_addr[s1_slot_r[s].port] = odd_base[SIZE_W-2:7];
        o_rd_even_addr[s1_slot_r[s].port] = even_base[SIZE_W-2:7];
      end
    end
    if (pre_read) begin
      o_rd_en[READ_A] = 1'b1;
      o_rd_odd_addr[READ_A] = '1;
      o_rd_even_addr[READ_A] = '1;
    end
  end

  // In a dictionary job every line of copy A at or above 16 KB is a line of
  // the dictionary, because a 4 KB or 16 KB page ends below it.
  always_comb begin
    s1_dict_words = '0;
    if (dict_r) begin
      s1_dict_words[0+:LINE_WORDS] = {LINE_WORDS{o_rd_even_addr[READ_A][BANK_ADDR_W-1:BANK_B_ADDR_W] != '0}};
      s1_dict_words[LINE_WORDS+:LINE_WORDS] = {LINE_WORDS{o_rd_odd_addr[READ_A][BANK_ADDR_W-1:BANK_B_ADDR_W] != '0}};
    end
  end

  // The window is loaded at the start of a dictionary job with the
  // dictionary's last 128 bytes, which sit at the window index of their page
  // position. The read is made in the start cycle, so the load is done before
  // the gather stage of the first issue and costs the job no cycle.
  assign pre_read = i_start && i_dict;

  // references into bytes of the same cycle
  always_comb begin
    ref_t hop[COPY_BYTES];
    for (int k = 0; k < COPY_BYTES; k++) begin
      s2_final[k] = s2_ref_r[k];
    end
    for (int round = 0; round < ROUNDS; round++) begin
      for (int k = 0; k < COPY_BYTES; k++) begin
        hop[k] = s2_final[k];
      end
      for (int k = 0; k < COPY_BYTES; k++) begin
        if (hop[k].intra) begin
          s2_final[k] = hop[hop[k].src.idx[COPY_IDX_W-1:0]];
        end
      end
    end
  end

  // ecc on the words that are used
  // The window load checks its words like a far read, through the same
  // registered masks, so the check adds no term to the SECDED path.
  always_comb begin
    s2_corr = 1'b0;
    s2_err = 1'b0;
    s2_err_dict = 1'b0;
    for (int p = 0; p < FAR_READS; p++) begin
      if (s2_check_r && ((i_rd_single[p] & s2_used_r[p]) != '0)) begin
        s2_corr = 1'b1;
      end
      if (s2_check_r && ((i_rd_double[p] & s2_used_r[p]) != '0)) begin
        s2_err = 1'b1;
      end
    end
    if (s2_check_r && ((i_rd_double[READ_A] & s2_dict_used_r) != '0)) begin
      s2_err_dict = 1'b1;
    end
  end

  // a dictionary below 128 bytes fills the odd line only
  assign pre_words = (i_dict_bytes > SIZE_W'(LINE_BYTES)) ? '1
                                                          : {{LINE_WORDS{1'b1}}, {LINE_WORDS{1'b0}}};

  // The error flags leave from the gather stage. From the history read
  // through the SECDED check into the lane's error state was the latest path
  // of the lane, and the deeper banks of copy A lengthen its row select.
  assign o_ecc_corr = s3_corr_r;
  assign o_ecc_err = s3_err_r;
  assign o_ecc_dict = s3_err_dict_r;

  // gather
  always_comb begin
    for (int k = 0; k < COPY_BYTES; k++) begin
      case (s3_src_r[k].src)
        SRC_LANE: s3_out[k] = s3_lane_r[s3_src_r[k].idx[COPY_IDX_W-1:0]];
        SRC_WIN:  s3_out[k] = win_r[s3_src_r[k].idx];
        SRC_FAR0: s3_out[k] = s3_far_r[READ_A][s3_src_r[k].idx];
        SRC_FAR1: s3_out[k] = s3_far_r[READ_B][s3_src_r[k].idx];
        SRC_FAR2: s3_out[k] = s3_far_r[READ_A1][s3_src_r[k].idx];
        default:  s3_out[k] = s3_far_r[READ_A2][s3_src_r[k].idx];
      endcase
    end
  end

  assign s3_line = s3_valid_r && ((7'(s3_op_r[5:0]) + 7'(s3_count_r)) >= 7'(LINE_BYTES));

  // control and stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      page_r <= '0;
      big_r <= 1'b0;
      small_r <= 1'b0;
      op_r <= '0;
      done_r <= '0;
      head_partial_r <= 1'b0;
      head_rem_r <= '0;
      lines_inflight_r <= '0;
      dict_r <= 1'b0;
      dict_bytes_r <= '0;
      pre_data_r <= 1'b0;
      pre_fill_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_check_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_corr_r <= 1'b0;
      s3_err_r <= 1'b0;
      s3_err_dict_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s4_load_r <= 1'b0;
      s4_line_r <= '0;
    end else if (i_start || i_flush) begin
      active_r <= i_start;
      page_r <= i_page_size;
      big_r <= (i_page_size > SIZE_W'(PAGE_16K));
      small_r <= (i_page_size <= SIZE_W'(PAGE_4K));
      dict_r <= i_start && i_dict;
      dict_bytes_r <= i_dict_bytes;
      pre_data_r <= pre_read;
      pre_fill_r <= 1'b0;
      op_r <= '0;
      done_r <= '0;
      head_partial_r <= 1'b0;
      head_rem_r <= '0;
      lines_inflight_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s2_check_r <= pre_read;
      s3_valid_r <= 1'b0;
      s3_corr_r <= 1'b0;
      s3_err_r <= 1'b0;
      s3_err_dict_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s4_load_r <= 1'b0;
    end else begin
      if (issue) begin
        op_r <= lay_op;
        done_r <= lay_done;
        head_partial_r <= lay_partial;
        head_rem_r <= lay_rem;
      end
      lines_inflight_r <= (issue && lay_line) ? inflight_more : inflight_same;
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s2_check_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s3_corr_r <= s2_corr;
      s3_err_r <= s2_err;
      s3_err_dict_r <= s2_err_dict;
      pre_data_r <= 1'b0;
      pre_fill_r <= pre_data_r;
      s4_valid_r <= s3_line;
      s4_load_r <= load_line;
      if (s3_line) begin
        s4_line_r <= s3_op_r[POS_W-1:6];
      end else if (load_line) begin
        s4_line_r <= i_load_line;
      end
    end
  end

  // stage data, not reset
  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_op_r <= op_r;
      s1_count_r <= lay_count;
      s1_slot_r <= lay;
    end
    if (s1_valid_r) begin
      s2_op_r <= POS_W'(s1_op_r);
      s2_count_r <= s1_count_r;
      s2_ref_r <= s1_ref;
      s2_lane_r <= s1_lane;
      s2_used_r <= s1_used;
      s2_dict_used_r <= s1_used[READ_A] & s1_dict_words;
    end else if (pre_read) begin
      for (int p = 0; p < FAR_READS; p++) begin
        s2_used_r[p] <= (p == READ_A) ? pre_words : '0;
      end
      s2_dict_used_r <= pre_words;
    end
    if (s2_valid_r) begin
      s3_op_r <= s2_op_r;
      s3_count_r <= s2_count_r;
      s3_lane_r <= s2_lane_r;
      for (int k = 0; k < COPY_BYTES; k++) begin
        s3_src_r[k] <= s2_final[k].src;
      end
    end
    if (s2_valid_r || pre_data_r) begin
      for (int p = 0; p < FAR_READS; p++) begin
        for (int b = 0; b < WINDOW_BYTES; b++) begin
          s3_far_r[p][b] <= i_rd_data[p][8*b+:8];
        end
      end
    end
    if (pre_fill_r) begin
      for (int b = 0; b < WINDOW_BYTES; b++) begin
        win_r[b] <= s3_far_r[READ_A][b];
      end
    end else if (i_load_valid) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        win_r[{i_load_line[0], i_load_high, BEAT_OFS_W'(b)}] <= i_load_data[8*b+:8];
      end
    end else if (s3_valid_r) begin
      for (int k = 0; k < COPY_BYTES; k++) begin
        if (5'(k) < s3_count_r) begin
          win_r[WINDOW_IDX_W'(s3_op_r)+WINDOW_IDX_W'(k)] <= s3_out[k];
        end
      end
    end
  end

  // the finished line still sits in its half of the window
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      o_line_data[8*b+:8] = win_r[{s4_line_r[0], 6'(b)}];
    end
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      o_line_pair[8*b+:8] = win_r[b];
    end
  end

  // A dictionary load, which runs while the engine is idle, stages its lines
  // in the window as the page does, so the history's write data comes from
  // the window register alone.
  assign load_line = i_load_valid && i_load_high;

  assign o_line_valid = s4_valid_r;
  assign o_load_wr = s4_load_r;
  assign o_line_idx = s4_line_r;
  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r;
  assign o_op = op_r;
  assign o_replica = small_r;

`ifndef SYNTHESIS
  a_op_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> op_r <= page_r);

  a_issue_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> 32'(op_r) + 32'(lay_count) <= 32'(page_r));

  a_issue_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> lay_count != '0);

  a_pops_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> SEGQ_COUNT_W'(lay_pops) <= i_seg_count);

  a_composed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> !s2_final[0].intra && !s2_final[COPY_BYTES-1].intra);

  a_far_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_slot_r[0].valid && s1_slot_r[0].far_match
    |-> 32'(s1_slot_r[0].offset) > WINDOW_BYTES);

  a_line_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |=> !s4_valid_r);

  a_lines_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_inflight_r <= 3'd4);

  a_lay_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> lay_line == (7'(lay_count) >= to_line_end));

  // remainder as the taken slots give it
  logic [      SIZE_W-1:0] taken_rem;
  logic [COPY_COUNT_W-1:0] taken_done;
  logic [       SLOTS-1:0] cut_slots;

  always_comb begin
    int done;
    done       = 0;
    taken_rem  = '0;
    taken_done = '0;
    for (int s = 0; s < SLOTS; s++) begin
      cut_slots[s] = cut_at[s];
      if (take[s] && !(ends_in[s] && !rem_long[s])) begin
        taken_rem = rem_full[s] - SIZE_W'(COPY_BYTES - 32'(placed[s]));
        done = ((s == 0) ? int'(done_r) : 0) + COPY_BYTES - int'(placed[s]);
        taken_done = COPY_COUNT_W'((done > LIT_BYTES) ? LIT_BYTES : done);
      end
      if (lit_take[s]) begin
        taken_rem  = SIZE_W'(32'(rem_full[s]) - 32'(lits_left[s]));
        taken_done = i_seg[s].lits;
      end
    end
  end

  a_cut_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> $onehot0(cut_slots));

  a_cut_rem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> lay_rem == taken_rem && lay_done == taken_done);

  a_done_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(done_r) <= LIT_BYTES);

  // segment fields as the queue presents them
  logic segs_sound;

  always_comb begin
    segs_sound = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (SEGQ_COUNT_W'(s) < i_seg_count) begin
        segs_sound &= 32'(i_seg[s].lits) <= LIT_BYTES && 32'(i_seg[s].lits) <= 32'(i_seg[s].len);
        segs_sound &= i_seg[s].is_match || 32'(i_seg[s].len) <= LIT_BYTES;
        segs_sound &= !i_seg[s].is_match || 32'(i_seg[s].lits) < 32'(i_seg[s].len);
      end
    end
  end

  a_segments_sound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && !i_start && !i_flush |-> segs_sound);

  // copy choice, checked with full-width sums
  logic [31:0] pair_end        [    SLOTS];
  logic [31:0] s1_pair_end     [    SLOTS];
  logic        wait_pair_high;
  logic        wait_marked;
  logic        marks_exact;
  logic        marks_need_dict;
  logic        marked_port_a;
  logic        ports_in_order;
  logic        copy_b_low;
  logic        replica_low;
  logic [ 2:0] far_reads       [FAR_READS];
  int          far_taken;
  int          far_low;
  logic        dict_copy_a;

  always_comb begin
    int far_seen;
    int first;
    logic high_before;
    logic marked_before;
    logic waiter;
    logic reaches;
    far_seen = 0;
    far_taken = 0;
    first = 0;
    high_before = 1'b0;
    marked_before = 1'b0;
    waiter = 1'b1;
    wait_pair_high = 1'b0;
    wait_marked = 1'b0;
    marks_exact = 1'b1;
    marks_need_dict = 1'b1;
    marked_port_a = 1'b1;
    ports_in_order = 1'b1;
    copy_b_low = 1'b1;
    replica_low = 1'b1;
    for (int p = 0; p < FAR_READS; p++) begin
      far_reads[p] = '0;
    end
    far_low = int'(PAGE_MAX);
    dict_copy_a = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      pair_end[s] = 32'(op_r) + 32'(placed[s]) + 32'(lits_left[s]) + LINE_BYTES
                  - 32'(i_seg[s].offset);
      s1_pair_end[s] = 32'(s1_op_r) + 32'(s1_slot_r[s].mstart) + LINE_BYTES
                     - 32'(s1_slot_r[s].offset);
      // the slot that waits, and the far reads ahead of it
      reaches = i_seg[s].far_match && 32'(placed[s]) + 32'(lits_left[s]) < COPY_BYTES;
      if (reaches && SEGQ_COUNT_W'(s) < i_seg_count && waiter && !take[s]) begin
        wait_pair_high = high_before && pair_end[s] >= PAGE_16K;
        wait_marked = marked_before && i_seg[s].before_page;
        waiter = 1'b0;
      end
      if (reaches && take[s]) begin
        high_before |= (pair_end[s] >= PAGE_16K) || i_seg[s].before_page;
        marked_before |= i_seg[s].before_page;
        ports_in_order &= (32'(lay[s].port) == far_seen);
        far_seen++;
        far_taken++;
      end
      // a segment's first chunk is placed at its start
      if (SEGQ_COUNT_W'(s) < i_seg_count && placed[s] < 6'(COPY_BYTES) && i_seg[s].is_match
          && !(s == 0 && head_partial_r)) begin
        marks_exact &= i_seg[s].before_page
                    == (dict_r && int'(op_r) + int'(placed[s]) + int'(i_seg[s].lits)
                                  - int'(i_seg[s].offset) < 0);
      end
      if (SEGQ_COUNT_W'(s) < i_seg_count && !dict_r) begin
        marks_need_dict &= !i_seg[s].before_page;
      end
      if (lay[s].valid && lay[s].far_read && i_seg[s].before_page) begin
        marked_port_a &= (lay[s].port == FAR_READ_W'(READ_A));
      end
      if (s1_slot_r[s].valid && s1_slot_r[s].far_read && s1_slot_r[s].port == FAR_READ_W'(READ_B)) begin
        copy_b_low &= (s1_pair_end[s] < PAGE_16K);
      end
      if (s1_slot_r[s].valid && s1_slot_r[s].far_read && s1_slot_r[s].port >= FAR_READ_W'(READ_A1)) begin
        replica_low &= small_r && (s1_pair_end[s] <= PAGE_4K);
      end
      first = int'(s1_op_r) + int'(s1_slot_r[s].mstart) - int'(s1_slot_r[s].offset);
      if (s1_slot_r[s].valid && s1_slot_r[s].far_read) begin
        far_reads[s1_slot_r[s].port] += 3'd1;
        if (first < far_low) begin
          far_low = first;
        end
        if (first < 0 && s1_slot_r[s].port != FAR_READ_W'(READ_A)) begin
          dict_copy_a = 1'b0;
        end
      end
    end
  end

  // Copy B holds the first 16 KB only, and the replica rows a 4 KB page. A
  // 4 KB or 16 KB job without a dictionary takes its ports in slot order and
  // never waits, and a far read waits only for another one of its cycle
  // that also reaches 16 KB or the dictionary.
  a_copy_b_below_16k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> copy_b_low);

  a_copy_b_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en[READ_B] |-> 32'(o_rd_even_addr[READ_B]) < BANK_B_DEPTH
                        && 32'(o_rd_odd_addr[READ_B]) < BANK_B_DEPTH);

  a_replica_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> replica_low);

  a_replica_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en[READ_A1] || o_rd_en[READ_A2] |-> small_r && !pre_read
      && 32'(o_rd_even_addr[READ_A1]) < PAGE_4K / 128 && 32'(o_rd_odd_addr[READ_A1]) < PAGE_4K / 128
      && 32'(o_rd_even_addr[READ_A2]) < PAGE_4K / 128 && 32'(o_rd_odd_addr[READ_A2]) < PAGE_4K / 128);

  a_far_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> far_taken <= (small_r ? FAR_READS : FAR_READS_BIG));

  a_small_page_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !big_r && !dict_r |-> ports_in_order && !copy_wait);

  a_big_page_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !small_r |-> far_taken <= FAR_READS_BIG);

  a_copy_wait_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && copy_wait |-> (big_r && wait_pair_high) || (dict_r && wait_marked));

  // A match is marked exactly when it starts before the page, and only in a
  // dictionary job. Every far read of a marked match uses port 0.
  a_marks_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && !i_start && !i_flush && op_r != page_r |-> marks_exact);

  a_marks_need_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && !i_start && !i_flush && op_r != page_r && !dict_r |-> marks_need_dict);

  a_marked_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> marked_port_a);

  // one far read per port and cycle
  a_far_ports_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> far_reads[READ_A] <= 3'd1 && far_reads[READ_B] <= 3'd1
                   && far_reads[READ_A1] <= 3'd1 && far_reads[READ_A2] <= 3'd1);

  // Source bytes of far reads, checked with full-width signed sums. A job
  // without a dictionary never reads before the page, and a dictionary job
  // never before the dictionary's first byte, whose reads take port 0.
  a_far_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && !dict_r |-> far_low >= 0);

  a_far_in_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && dict_r |-> far_low >= -int'(dict_bytes_r) && dict_copy_a);

  a_dict_read_needs_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_read |-> i_dict_bytes != '0);

  a_dict_words_need_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_check_r && !dict_r |-> s2_dict_used_r == '0);

  a_check_with_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_check_r == (s2_valid_r || pre_data_r));

  // the page of a dictionary job never writes the dictionary's lines
  a_page_below_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s4_valid_r && dict_r |-> 32'(s4_line_r) * LINE_BYTES < PAGE_MAX - 32'(dict_bytes_r));

  a_dict_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r && !pre_fill_r);

  a_window_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_fill_r |-> !s3_valid_r);
`endif

endmodule
