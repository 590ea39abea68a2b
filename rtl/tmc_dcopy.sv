module tmc_dcopy
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_start,
    input logic              i_flush,
    input logic [SIZE_W-1:0] i_page_size,

    input  logic  [SEGQ_COUNT_W-1:0] i_seg_count,
    input  dseg_t                    i_seg      [SLOTS],
    output logic  [PUSH_COUNT_W-1:0] o_pop_count,

    input logic [WLINES_COUNT_W-1:0] i_line_free,

    output logic                   o_rd_en       [FAR_COPIES],
    output logic [BANK_ADDR_W-1:0] o_rd_even_addr[FAR_COPIES],
    output logic [BANK_ADDR_W-1:0] o_rd_odd_addr [FAR_COPIES],
    input  logic [     PAIR_W-1:0] i_rd_data     [FAR_COPIES],
    input  logic [ PAIR_WORDS-1:0] i_rd_single   [FAR_COPIES],
    input  logic [ PAIR_WORDS-1:0] i_rd_double   [FAR_COPIES],

    output logic                  o_line_valid,
    output logic [LINE_IDX_W-1:0] o_line_idx,
    output logic [    LINE_W-1:0] o_line_data,

    output logic              o_ecc_corr,
    output logic              o_ecc_err,
    output logic              o_blocked,
    output logic              o_idle,
    output logic [SIZE_W-1:0] o_op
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
    logic                    far_copy;
    logic [COPY_COUNT_W-1:0] kstart;
    logic [COPY_COUNT_W-1:0] count;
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
  logic  [      SIZE_W-1:0] op_r;
  logic  [  COPY_IDX_W-1:0] done_r;
  logic                     head_partial_r;
  logic  [      SIZE_W-1:0] head_rem_r;
  logic  [             2:0] lines_inflight_r;

  // layout
  slot_t                    lay              [       SLOTS];
  logic  [COPY_COUNT_W-1:0] lay_count;
  logic  [PUSH_COUNT_W-1:0] lay_pops;
  logic  [  COPY_IDX_W-1:0] lay_done;
  logic                     lay_partial;
  logic  [      SIZE_W-1:0] lay_rem;
  logic                     lay_line;
  logic  [             6:0] to_line_end;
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
  logic  [  PAIR_WORDS-1:0] s1_used          [  FAR_COPIES];
  logic  [      SIZE_W-1:0] s1_src_base      [  FAR_COPIES];
  logic                     s1_far_valid     [  FAR_COPIES];

  // compose
  logic                     s2_valid_r;
  logic  [       POS_W-1:0] s2_op_r;
  logic  [COPY_COUNT_W-1:0] s2_count_r;
  ref_t                     s2_ref_r         [  COPY_BYTES];
  logic  [             7:0] s2_lane_r        [  COPY_BYTES];
  logic  [  PAIR_WORDS-1:0] s2_used_r        [  FAR_COPIES];
  ref_t                     s2_final         [  COPY_BYTES];

  // gather
  logic                     s3_valid_r;
  logic  [       POS_W-1:0] s3_op_r;
  logic  [COPY_COUNT_W-1:0] s3_count_r;
  dsrc_t                    s3_src_r         [  COPY_BYTES];
  logic  [             7:0] s3_lane_r        [  COPY_BYTES];
  logic  [             7:0] s3_far_r         [  FAR_COPIES] [WINDOW_BYTES];
  logic  [             7:0] s3_out           [  COPY_BYTES];
  logic                     s3_line;
  logic  [             7:0] win_r            [WINDOW_BYTES];

  // line write
  logic                     s4_valid_r;
  logic  [  LINE_IDX_W-1:0] s4_line_r;

  // layout of up to four segments into 16 output bytes
  always_comb begin
    logic [COPY_COUNT_W-1:0] cum;
    logic                    taking;
    logic [             1:0] far_used;
    logic [      SIZE_W-1:0] rem;
    logic [COPY_COUNT_W-1:0] rem_short;
    logic [COPY_COUNT_W-1:0] room;
    cum = '0;
    taking = 1'b1;
    far_used = '0;
    lay_pops = '0;
    lay_done = '0;
    lay_rem = '0;
    lay_partial = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      lay[s] = '0;
      rem = (s == 0 && head_partial_r) ? head_rem_r : i_seg[s].len;
      rem_short = (rem > SIZE_W'(COPY_BYTES)) ? COPY_COUNT_W'(COPY_BYTES) : COPY_COUNT_W'(rem);
      room = COPY_COUNT_W'(COPY_BYTES) - cum;
      if (taking && (SEGQ_COUNT_W'(s) < i_seg_count) && (room != '0)
          && !(i_seg[s].far_match && far_used == 2'd2)) begin
        lay[s].valid = 1'b1;
        lay[s].is_match = i_seg[s].is_match;
        lay[s].far_match = i_seg[s].far_match;
        lay[s].far_copy = far_used[0];
        lay[s].kstart = cum;
        lay[s].count = (rem_short < room) ? rem_short : room;
        lay[s].offset = i_seg[s].offset;
        lay[s].lit_base = (s == 0) ? done_r : '0;
        lay[s].data = i_seg[s].data;
        cum = cum + lay[s].count;
        if (i_seg[s].far_match) begin
          far_used = far_used + 1'b1;
        end
        if (rem <= SIZE_W'(room)) begin
          lay_pops = lay_pops + 1'b1;
        end else begin
          taking = 1'b0;
          lay_partial = 1'b1;
          lay_rem = rem - SIZE_W'(room);
          lay_done = ((s == 0) ? done_r : '0) + COPY_IDX_W'(room);
        end
      end else begin
        taking = 1'b0;
      end
    end
    lay_count = cum;
  end

  // A line leaves at the write stage three cycles after layout. Room for it
  // is reserved here so the pipeline behind layout never stalls. Layout waits
  // for one free line whether or not it completes one, and the sums with op
  // are formed from registers, to keep the segment count off both.
  assign to_line_end = 7'(LINE_BYTES) - 7'(op_r[5:0]);
  assign op_line_next = op_r[SIZE_W-1:6] + 1'b1;
  assign lay_line = (7'(lay_count) >= to_line_end);
  assign op_low_sum = op_r[5:0] + 6'(lay_count);
  assign lay_op = {lay_line ? op_line_next : op_r[SIZE_W-1:6], op_low_sum};
  assign credit_ok = (WLINES_COUNT_W'(lines_inflight_r) < i_line_free);
  assign issue = active_r && !i_start && !i_flush && (op_r != page_r) && (i_seg_count != '0)
               && credit_ok;
  assign o_pop_count = issue ? lay_pops : '0;
  assign o_blocked = active_r && (i_seg_count != '0) && !credit_ok;

  // raw source of every output byte
  always_comb begin
    logic        [3:0] rel;
    logic        [4:0] reach;
    logic signed [5:0] back;
    logic              hit;
    logic        [1:0] pick;
    // the chosen slot's valid and count were used to choose it
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t             slot;
    /* verilator lint_on UNUSEDSIGNAL */
    rel   = '0;
    reach = '0;
    back  = '0;
    for (int c = 0; c < FAR_COPIES; c++) begin
      s1_used[c] = '0;
      s1_src_base[c] = '0;
      s1_far_valid[c] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (s1_slot_r[s].valid && s1_slot_r[s].far_match) begin
        s1_far_valid[s1_slot_r[s].far_copy] = 1'b1;
        s1_src_base[s1_slot_r[s].far_copy] = s1_op_r + SIZE_W'(s1_slot_r[s].kstart)
                                           - SIZE_W'(s1_slot_r[s].offset);
      end
    end
    for (int k = 0; k < COPY_BYTES; k++) begin
      s1_ref[k] = '0;
      s1_lane[k] = '0;
      hit = 1'b0;
      pick = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (s1_slot_r[s].valid && (5'(k) >= s1_slot_r[s].kstart)
            && (5'(k) < s1_slot_r[s].kstart + s1_slot_r[s].count)) begin
          hit  = 1'b1;
          pick = 2'(s);
        end
      end
      slot = s1_slot_r[pick];
      rel  = 4'(5'(k) - slot.kstart);
      if (!hit) begin
        // past the end of this cycle's output
      end else if (!slot.is_match) begin
        s1_ref[k].src.src = SRC_LANE;
        s1_ref[k].src.idx = WINDOW_IDX_W'(k);
        s1_lane[k] = slot.data[8*COPY_IDX_W'(slot.lit_base+rel)+:8];
      end else if (slot.far_match) begin
        s1_ref[k].src.src = slot.far_copy ? SRC_FAR1 : SRC_FAR0;
        s1_ref[k].src.idx = WINDOW_IDX_W'(s1_op_r) + WINDOW_IDX_W'(k) - WINDOW_IDX_W'(slot.offset);
        s1_used[slot.far_copy][s1_ref[k].src.idx[WINDOW_IDX_W-1:3]] = 1'b1;
      end else if (slot.offset >= OFFSET_W'(COPY_BYTES)) begin
        s1_ref[k].src.src = SRC_WIN;
        s1_ref[k].src.idx = WINDOW_IDX_W'(s1_op_r) + WINDOW_IDX_W'(k) - WINDOW_IDX_W'(slot.offset);
      end else begin
        // short offset, the run repeats its last offset bytes
        reach = 5'(MOD_TABLE[4*{slot.offset[3:0], rel}+:4]);
        back  = 6'(slot.kstart) - 6'(slot.offset[3:0]) + 6'(reach);
        if (back < 0) begin
          s1_ref[k].src.src = SRC_WIN;
          s1_ref[k].src.idx = WINDOW_IDX_W'(s1_op_r) + WINDOW_IDX_W'(back);
        end else begin
          s1_ref[k].intra   = 1'b1;
          s1_ref[k].src.idx = WINDOW_IDX_W'(back);
        end
      end
    end
  end

  // far reads, two lines of each copy
  always_comb begin
    logic [LINE_IDX_W-1:0] line;
    for (int c = 0; c < FAR_COPIES; c++) begin
      line = s1_src_base[c][SIZE_W-2:6];
      o_rd_en[c] = s1_valid_r && s1_far_valid[c];
      o_rd_odd_addr[c] = line[LINE_IDX_W-1:1];
      o_rd_even_addr[c] = line[LINE_IDX_W-1:1] + BANK_ADDR_W'(line[0]);
    end
  end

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
  always_comb begin
    o_ecc_corr = 1'b0;
    o_ecc_err  = 1'b0;
    for (int c = 0; c < FAR_COPIES; c++) begin
      if (s2_valid_r && ((i_rd_single[c] & s2_used_r[c]) != '0)) begin
        o_ecc_corr = 1'b1;
      end
      if (s2_valid_r && ((i_rd_double[c] & s2_used_r[c]) != '0)) begin
        o_ecc_err = 1'b1;
      end
    end
  end

  // gather
  always_comb begin
    for (int k = 0; k < COPY_BYTES; k++) begin
      case (s3_src_r[k].src)
        SRC_LANE: s3_out[k] = s3_lane_r[s3_src_r[k].idx[COPY_IDX_W-1:0]];
        SRC_WIN:  s3_out[k] = win_r[s3_src_r[k].idx];
        SRC_FAR0: s3_out[k] = s3_far_r[0][s3_src_r[k].idx];
        default:  s3_out[k] = s3_far_r[1][s3_src_r[k].idx];
      endcase
    end
  end

  assign s3_line = s3_valid_r && ((7'(s3_op_r[5:0]) + 7'(s3_count_r)) >= 7'(LINE_BYTES));

  // control and stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      page_r <= '0;
      op_r <= '0;
      done_r <= '0;
      head_partial_r <= 1'b0;
      head_rem_r <= '0;
      lines_inflight_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s4_line_r <= '0;
    end else if (i_start || i_flush) begin
      active_r <= i_start;
      page_r <= i_page_size;
      op_r <= '0;
      done_r <= '0;
      head_partial_r <= 1'b0;
      head_rem_r <= '0;
      lines_inflight_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      if (issue) begin
        op_r <= lay_op;
        done_r <= lay_done;
        head_partial_r <= lay_partial;
        head_rem_r <= lay_rem;
      end
      lines_inflight_r <= lines_inflight_r + 3'(issue && lay_line) - 3'(s4_valid_r);
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_line;
      if (s3_line) begin
        s4_line_r <= s3_op_r[POS_W-1:6];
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
    end
    if (s2_valid_r) begin
      s3_op_r <= s2_op_r;
      s3_count_r <= s2_count_r;
      s3_lane_r <= s2_lane_r;
      for (int k = 0; k < COPY_BYTES; k++) begin
        s3_src_r[k] <= s2_final[k].src;
      end
      for (int c = 0; c < FAR_COPIES; c++) begin
        for (int b = 0; b < WINDOW_BYTES; b++) begin
          s3_far_r[c][b] <= i_rd_data[c][8*b+:8];
        end
      end
    end
    if (s3_valid_r) begin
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
  end

  assign o_line_valid = s4_valid_r;
  assign o_line_idx = s4_line_r;
  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r;
  assign o_op = op_r;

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
`endif

endmodule
