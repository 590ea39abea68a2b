module tmc_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_in_valid,
    output logic                       o_in_ready,
    input  logic [          WIDTH-1:0] i_in_data,
    output logic                       o_out_valid,
    input  logic                       i_out_ready,
    output logic [          WIDTH-1:0] o_out_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] slots_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  assign o_in_ready = (count_r != FULL_COUNT);
  assign o_out_valid = (count_r != '0);
  assign o_out_data = slots_r[rd_ptr_r];
  assign o_count = count_r;

  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;

  // pointers and occupancy
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage, not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      slots_r[wr_ptr_r] <= i_in_data;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "tmc_fifo: DEPTH must be at least 1");
  end

  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wr_ptr_r) < DEPTH && 32'(rd_ptr_r) < DEPTH);

  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == FULL_COUNT) == (wr_ptr_r == rd_ptr_r));

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_out_valid);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_valid && !i_out_ready && !i_flush |=> o_out_valid && $stable(
      o_out_data
  ));
`endif

endmodule
