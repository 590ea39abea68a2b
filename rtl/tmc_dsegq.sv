module tmc_dsegq
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic  [PUSH_COUNT_W-1:0] i_push_count,
    input  dseg_t                    i_push_seg  [SLOTS],
    input  logic  [       SLOTS-1:0] i_late_mark,
    input  logic                     i_retract,
    output logic                     o_room,

    output logic                     o_empty,
    output logic  [SEGQ_COUNT_W-1:0] o_count,
    output dseg_t                    o_head     [SLOTS],
    input  logic  [PUSH_COUNT_W-1:0] i_pop_count
);

  localparam int unsigned PTR_W = $clog2(SEGQ_DEPTH);
  localparam int unsigned AHEAD = 2 * SLOTS;

  dseg_t                       slots_r      [     SEGQ_DEPTH];
  dseg_t                       pend_seg_r   [          SLOTS];
  dseg_t                       pend_marked  [          SLOTS];
  logic  [   PUSH_COUNT_W-1:0] pend_count_r;
  logic  [          PTR_W-1:0] wr_ptr_r;
  logic  [          PTR_W-1:0] rd_ptr_r;
  logic  [   SEGQ_COUNT_W-1:0] count_r;
  logic  [   SEGQ_COUNT_W-1:0] count_pushed;
  logic  [   SEGQ_COUNT_W-1:0] count_nxt;
  logic  [2**PUSH_COUNT_W-1:0] room_at_r;
  logic  [2**PUSH_COUNT_W-1:0] room_at      [2**PUSH_COUNT_W];
  logic  [            AHEAD:0] fill_r;
  logic  [            AHEAD:0] fill_nxt;
  dseg_t                       head_r       [          SLOTS];
  dseg_t                       ahead        [          AHEAD];

  // Pushes are held one cycle before they are written, which keeps the
  // parser's decision off the storage write path and lets the parser take
  // them back. Room counts them. The room flag is kept for every count of
  // held pushes and picked by that count, so the parser's late push count
  // goes straight into a register.
  assign o_room  = room_at_r[pend_count_r];
  assign o_empty = (count_r == '0) && (pend_count_r == '0);
  assign o_count = count_r;
  assign o_head  = head_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pend_marked[s] = pend_seg_r[s];
      pend_marked[s].far_match = pend_seg_r[s].is_match
          && (pend_seg_r[s].offset > OFFSET_W'(WINDOW_BYTES));
      pend_marked[s].before_page = pend_seg_r[s].is_match && i_late_mark[s];
    end
  end

  // Entries from the read pointer on, as they stand after this cycle's
  // writes. The count is kept one-hot here because its binary form is on the
  // room and layout paths, which must not wait for this wide mux.
  always_comb begin
    for (int i = 0; i < AHEAD; i++) begin
      ahead[i] = '0;
      if ((fill_r >> (i + 1)) != '0) begin
        ahead[i] = (i < SLOTS) ? head_r[i%SLOTS] : slots_r[PTR_W'(rd_ptr_r+PTR_W'(i))];
      end
      for (int c = 0; c <= i; c++) begin
        if (fill_r[c] && i - c < SLOTS) begin
          ahead[i] = ahead[i] | pend_marked[(i-c)%SLOTS];
        end
      end
    end
  end

  // storage, not reset
  always_ff @(posedge i_clk) begin
    pend_seg_r <= i_push_seg;
    for (int s = 0; s < SLOTS; s++) begin
      if (PUSH_COUNT_W'(s) < pend_count_r) begin
        slots_r[PTR_W'(wr_ptr_r+PTR_W'(s))] <= pend_marked[s];
      end
    end
  end

  // The pop count arrives late from the copy layout, so the next head is
  // picked from eight ready entries by the pop count alone.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      case (i_pop_count)
        3'd0: head_r[s] <= ahead[s];
        3'd1: head_r[s] <= ahead[s+1];
        3'd2: head_r[s] <= ahead[s+2];
        3'd3: head_r[s] <= ahead[s+3];
        default: head_r[s] <= ahead[s+4];
      endcase
    end
  end

  assign count_pushed = count_r + (i_retract ? '0 : SEGQ_COUNT_W'(pend_count_r));
  assign count_nxt = count_pushed - SEGQ_COUNT_W'(i_pop_count);

  function automatic logic [AHEAD:0] fill_code(input logic [SEGQ_COUNT_W-1:0] count);
    logic [AHEAD:0] code;
    for (int c = 0; c < AHEAD; c++) begin
      code[c] = (count == SEGQ_COUNT_W'(c));
    end
    code[AHEAD] = (count >= SEGQ_COUNT_W'(AHEAD));
    return code;
  endfunction

  assign fill_nxt = fill_code(count_nxt);

  // the pop count picks the room flags last, because it arrives late
  always_comb begin
    for (int p = 0; p < 2 ** PUSH_COUNT_W; p++) begin
      for (int q = 0; q < 2 ** PUSH_COUNT_W; q++) begin
        room_at[p][q] = (32'(count_pushed) + 32'(q) + SLOTS <= 32'(p) + SEGQ_DEPTH);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_count_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      room_at_r <= '1;
      fill_r <= (AHEAD + 1)'(1);
    end else begin
      pend_count_r <= i_push_count;
      wr_ptr_r <= wr_ptr_r + (i_retract ? '0 : PTR_W'(pend_count_r));
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop_count);
      count_r <= count_nxt;
      room_at_r <= room_at[i_pop_count];
      fill_r <= fill_nxt;
    end
  end

`ifndef SYNTHESIS
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(count_r) + 32'(pend_count_r) + 32'(i_push_count) <= SEGQ_DEPTH);

  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    SEGQ_COUNT_W'(i_pop_count) <= count_r);

  a_pop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_pop_count) <= SLOTS);

  a_room_tracks_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_room == (32'(count_r) + 32'(pend_count_r) + SLOTS <= SEGQ_DEPTH));

  a_fill_tracks_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r == fill_code(count_r));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SEGQ_DEPTH);

  a_push_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_push_count) <= SLOTS);

  // literals ahead of a match are at most 16 and never the whole segment
  for (genvar s = 0; s < SLOTS; s++) begin : g_push_check
    a_push_lits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      PUSH_COUNT_W'(s) < pend_count_r && !i_retract
      |-> 32'(pend_seg_r[s].lits) <= LIT_BYTES && 32'(pend_seg_r[s].lits) <= 32'(pend_seg_r[s].len)
          && (!pend_seg_r[s].is_match || 32'(pend_seg_r[s].lits) < 32'(pend_seg_r[s].len)));
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_head_check
    a_head_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      32'(count_r) > s |-> head_r[s] == slots_r[PTR_W'(rd_ptr_r+PTR_W'(s))]);
  end
`endif

endmodule
