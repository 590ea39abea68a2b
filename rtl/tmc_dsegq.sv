module tmc_dsegq
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  logic  [PUSH_COUNT_W-1:0] i_push_count,
    input  dseg_t                    i_push_seg  [SLOTS],
    input  logic                     i_retract,
    output logic                     o_room,

    output logic                     o_empty,
    output logic  [SEGQ_COUNT_W-1:0] o_count,
    output dseg_t                    o_head     [SLOTS],
    input  logic  [PUSH_COUNT_W-1:0] i_pop_count
);

  localparam int unsigned PTR_W = $clog2(SEGQ_DEPTH);

  dseg_t                    slots_r      [SEGQ_DEPTH];
  dseg_t                    pend_seg_r   [     SLOTS];
  logic  [PUSH_COUNT_W-1:0] pend_count_r;
  logic  [       PTR_W-1:0] wr_ptr_r;
  logic  [       PTR_W-1:0] rd_ptr_r;
  logic  [SEGQ_COUNT_W-1:0] count_r;

  // Pushes are held one cycle before they are written, which keeps the
  // parser's decision off the storage write path and lets the parser take
  // them back. Room counts them.
  assign o_room  = (32'(count_r) + 32'(pend_count_r) + SLOTS <= SEGQ_DEPTH);
  assign o_empty = (count_r == '0) && (pend_count_r == '0);
  assign o_count = count_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_head[s] = slots_r[PTR_W'(rd_ptr_r+PTR_W'(s))];
    end
  end

  // storage, not reset
  always_ff @(posedge i_clk) begin
    pend_seg_r <= i_push_seg;
    for (int s = 0; s < SLOTS; s++) begin
      if (PUSH_COUNT_W'(s) < pend_count_r) begin
        slots_r[PTR_W'(wr_ptr_r+PTR_W'(s))] <= pend_seg_r[s];
        slots_r[PTR_W'(wr_ptr_r+PTR_W'(s))].far_match <= pend_seg_r[s].is_match
            && (pend_seg_r[s].offset > OFFSET_W'(WINDOW_BYTES));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_count_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
    end else begin
      pend_count_r <= i_push_count;
      wr_ptr_r <= wr_ptr_r + (i_retract ? '0 : PTR_W'(pend_count_r));
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop_count);
      count_r <= count_r + (i_retract ? '0 : SEGQ_COUNT_W'(pend_count_r)) - SEGQ_COUNT_W'(i_pop_count);
    end
  end

`ifndef SYNTHESIS
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    32'(count_r) + 32'(pend_count_r) + 32'(i_push_count) <= SEGQ_DEPTH);

  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    SEGQ_COUNT_W'(i_pop_count) <= count_r);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SEGQ_DEPTH);

  a_push_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_push_count) <= SLOTS);
`endif

endmodule
