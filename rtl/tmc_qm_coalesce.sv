module tmc_qm_coalesce (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_restart,
    input  logic        i_publish,
    input  logic [ 7:0] i_count_limit,
    input  logic [23:0] i_time_limit,
    input  logic        i_clear,
    output logic        o_irq
);

  localparam logic [7:0] COUNT_MAX = 8'hFF;
  localparam logic [23:0] TIME_MAX = 24'hFF_FFFF;

  logic [ 7:0] count_r;
  logic [ 7:0] count_nxt;
  logic [ 7:0] count_inc;
  logic [23:0] timer_r;
  logic [23:0] timer_nxt;
  logic        running_r;
  logic        running_nxt;
  logic        pending_r;
  logic        pending_nxt;
  logic        raise_count;
  logic        raise_time;

  assign count_inc   = (count_r == COUNT_MAX) ? COUNT_MAX : count_r + 8'd1;

  // raise conditions
  assign raise_count = i_publish && (i_count_limit != '0) && (count_inc >= i_count_limit);
  assign raise_time  = running_r && (i_time_limit != '0) && (timer_r >= i_time_limit);

  always_comb begin
    count_nxt   = count_r;
    timer_nxt   = timer_r;
    running_nxt = running_r;
    pending_nxt = pending_r;

    if (running_r && timer_r != TIME_MAX) begin
      timer_nxt = timer_r + 24'd1;
    end

    // a record published in the cycle of a timer raise opens the next interval
    if (raise_count) begin
      count_nxt   = '0;
      timer_nxt   = '0;
      running_nxt = 1'b0;
    end else if (raise_time) begin
      count_nxt   = i_publish ? 8'd1 : 8'd0;
      timer_nxt   = i_publish ? 24'd1 : 24'd0;
      running_nxt = i_publish;
    end else if (i_publish) begin
      count_nxt = count_inc;
      if (!running_r) begin
        timer_nxt   = 24'd1;
        running_nxt = 1'b1;
      end
    end

    if (i_clear) begin
      pending_nxt = 1'b0;
    end
    if (raise_count || raise_time) begin
      pending_nxt = 1'b1;
    end

    if (i_restart) begin
      count_nxt   = '0;
      timer_nxt   = '0;
      running_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      timer_r   <= '0;
      running_r <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      count_r   <= count_nxt;
      timer_r   <= timer_nxt;
      running_r <= running_nxt;
      pending_r <= pending_nxt;
    end
  end

  assign o_irq = pending_r;

`ifndef SYNTHESIS
  a_idle_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r |-> timer_r == '0);

  a_count_needs_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> running_r);

  a_raise_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (raise_count || raise_time) |=> o_irq);

  a_hold_until_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq && !i_clear |=> o_irq);
`endif

endmodule
