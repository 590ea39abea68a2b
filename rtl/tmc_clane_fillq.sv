module tmc_clane_fillq #(
    parameter int unsigned WIDTH = 266,
    parameter int unsigned DEPTH = 24
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_in_valid,
    input  logic [          WIDTH-1:0] i_in_data,
    output logic                       o_out_valid,
    input  logic                       i_out_ready,
    output logic [          WIDTH-1:0] o_out_data,
    output logic [$clog2(DEPTH+4)-1:0] o_count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 4);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [ ADDR_W-1:0] wr_addr_r;
  logic [ ADDR_W-1:0] rd_addr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic               inflight_r;
  logic [  WIDTH-1:0] ram_data;
  logic               rd_en;
  logic               wr_en;
  logic               pop;
  logic               skid_in_ready;
  logic [        1:0] skid_count;

  // the ram answers a cycle late, so two entries wait at the output
  // The ram is not touched in reset, where the counters may not yet hold
  // their reset values.
  assign pop = o_out_valid && i_out_ready;
  assign wr_en = i_in_valid && i_rst_n;
  assign rd_en = (ram_count_r != '0) && i_rst_n &&
                 (32'(skid_count) + 32'(inflight_r) < 32'd2 + 32'(pop));

  tmc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_in_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r   <= '0;
      rd_addr_r   <= '0;
      ram_count_r <= '0;
      inflight_r  <= 1'b0;
    end else begin
      if (i_in_valid) begin
        wr_addr_r <= (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      end
      if (rd_en) begin
        rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(i_in_valid) - COUNT_W'(rd_en);
      inflight_r  <= rd_en;
    end
  end

  tmc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (inflight_r),
      .o_in_ready (skid_in_ready),
      .i_in_data  (ram_data),
      .o_out_valid(o_out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (o_out_data),
      .o_count    (skid_count)
  );

  assign o_count = ram_count_r + COUNT_W'(inflight_r) + COUNT_W'(skid_count);

`ifndef SYNTHESIS
  a_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> 32'(ram_count_r) < DEPTH);

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> skid_in_ready);
`endif

endmodule
