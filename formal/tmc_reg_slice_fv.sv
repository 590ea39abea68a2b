module tmc_reg_slice_fv #(
    parameter int unsigned WIDTH = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_in_valid,
    input logic [WIDTH-1:0] i_in_data,
    input logic             i_out_ready,
    input logic             i_pick
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned SEQ_W = 4;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;

  tmc_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (i_in_data),
      .o_out_valid(out_valid),
      .i_out_ready(i_out_ready),
      .o_out_data (out_data)
  );

  logic             push;
  logic             pop;
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [SEQ_W-1:0] held;
  logic             tracked_r;
  logic [SEQ_W-1:0] tracked_seq_r;
  logic [WIDTH-1:0] tracked_data_r;
  logic [SEQ_W-1:0] tracked_ahead;
  logic             tracked_pop;
  logic             live_r;
  logic             stall_r;
  logic [WIDTH-1:0] out_data_r;

  assign push = i_in_valid && in_ready;
  assign pop = out_valid && i_out_ready;
  assign held = in_seq_r - out_seq_r;
  assign tracked_ahead = tracked_seq_r - out_seq_r;
  assign tracked_pop = tracked_r && pop && (out_seq_r == tracked_seq_r);

  // token sequence numbers, one arbitrary token followed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
      tracked_r <= 1'b0;
    end else begin
      in_seq_r  <= in_seq_r + SEQ_W'(push);
      out_seq_r <= out_seq_r + SEQ_W'(pop);
      if (push && i_pick && !tracked_r) begin
        tracked_r      <= 1'b1;
        tracked_seq_r  <= in_seq_r;
        tracked_data_r <= i_in_data;
      end else if (tracked_pop) begin
        tracked_r <= 1'b0;
      end
    end
  end

  // previous cycle
  always_ff @(posedge i_clk) begin
    live_r     <= i_rst_n;
    stall_r    <= out_valid && !i_out_ready;
    out_data_r <= out_data;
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
  end

  a_order :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_pop || out_data == tracked_data_r);

  a_held_max :
  assert property (@(posedge i_clk) !i_rst_n || 32'(held) <= DEPTH);

  a_in_ready :
  assert property (@(posedge i_clk) !i_rst_n || in_ready == (32'(held) < DEPTH));

  a_out_valid :
  assert property (@(posedge i_clk) !i_rst_n || out_valid == (held != '0));

  a_tracked_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_r || tracked_ahead < held);

  a_out_stable :
  assert property (@(posedge i_clk)
    !i_rst_n || init_r || !live_r || !stall_r || (out_valid && out_data == out_data_r));

  c_full :
  cover property (@(posedge i_clk) i_rst_n && 32'(held) == DEPTH && tracked_pop);
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_pop |-> out_data == tracked_data_r);

  a_held_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held) <= DEPTH);

  a_in_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_ready == (32'(held) < DEPTH));

  a_out_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid == (held != '0));

  a_tracked_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_r |-> tracked_ahead < held);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && !i_out_ready |=> out_valid && $stable(out_data));
`endif

endmodule
