module tmc_dwrite
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_start,
    input job_id_t i_job,
    input pasid_t  i_pasid,
    input addr_t   i_dst_addr,
    input logic    i_drain,

    input  logic                      i_line_valid,
    input  logic [        LINE_W-1:0] i_line_data,
    output logic [WLINES_COUNT_W-1:0] o_line_free,

    output logic     o_aw_valid,
    output wr_req_t  o_aw,
    input  logic     i_aw_ready,
    output logic     o_w_valid,
    output wr_beat_t o_w,
    input  logic     i_w_ready,

    output logic o_idle
);

  localparam logic [WLINES_COUNT_W-1:0] WLINES_FULL = WLINES_COUNT_W'(WLINES);

  job_id_t                      job_r;
  pasid_t                       pasid_r;
  addr_t                        dst_r;
  logic    [      LINE_IDX_W:0] lines_in_r;
  logic    [      LINE_IDX_W:0] lines_offered_r;
  logic    [WLINES_COUNT_W-1:0] lines_granted_r;
  logic                         aw_valid_r;
  logic                         half_r;
  logic    [ BURST_BEATS_W-1:0] beat_r;
  logic                         zero_strb_r;
  logic                         drained_r;

  logic                         fifo_in_ready;
  logic                         fifo_valid;
  logic    [        LINE_W-1:0] fifo_data;
  logic    [WLINES_COUNT_W-1:0] fifo_count;
  logic                         aw_take;
  logic                         w_take;
  logic                         line_pop;
  logic                         flush;

  // a burst is offered once its four lines are held, and stays offered
  assign o_aw_valid = aw_valid_r;
  assign o_aw.job = job_r;
  assign o_aw.pasid = pasid_r;
  assign o_aw.addr = dst_r + (ADDR_W'(lines_offered_r) << 6);
  assign o_aw.beats_m1 = BURST_BEATS_W'(MAX_BURST_BEATS - 1);
  assign o_aw.beat_idx = BEAT_IDX_W'(lines_offered_r) << 1;
  assign aw_take = aw_valid_r && i_aw_ready;

  // beats only for bursts whose address has been taken
  assign o_w_valid = fifo_valid && (lines_granted_r != '0);
  assign o_w.data = half_r ? fifo_data[LINE_W-1:DATA_W] : fifo_data[DATA_W-1:0];
  assign o_w.strb = zero_strb_r ? '0 : '1;
  assign o_w.last = (beat_r == BURST_BEATS_W'(MAX_BURST_BEATS - 1));
  assign w_take = o_w_valid && i_w_ready;
  assign line_pop = w_take && half_r;

  // lines that no burst will carry are dropped once the drain has sent the rest
  assign flush = i_start || (i_drain && !aw_valid_r && (lines_granted_r == '0));

  tmc_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(WLINES)
  ) u_lines (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_in_valid (i_line_valid && !i_drain),
      .o_in_ready (fifo_in_ready),
      .i_in_data  (i_line_data),
      .o_out_valid(fifo_valid),
      .i_out_ready(line_pop),
      .o_out_data (fifo_data),
      .o_count    (fifo_count)
  );

  assign o_line_free = WLINES_FULL - fifo_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
      pasid_r <= '0;
      dst_r <= '0;
      lines_in_r <= '0;
      lines_offered_r <= '0;
      lines_granted_r <= '0;
      aw_valid_r <= 1'b0;
      half_r <= 1'b0;
      beat_r <= '0;
      zero_strb_r <= 1'b0;
      drained_r <= 1'b0;
    end else if (i_start) begin
      job_r <= i_job;
      pasid_r <= i_pasid;
      dst_r <= i_dst_addr;
      lines_in_r <= '0;
      lines_offered_r <= '0;
      lines_granted_r <= '0;
      aw_valid_r <= 1'b0;
      half_r <= 1'b0;
      beat_r <= '0;
      zero_strb_r <= 1'b0;
      drained_r <= 1'b0;
    end else begin
      if (i_drain) begin
        drained_r <= 1'b1;
      end
      // the strobes of a beat on offer do not change under it
      if (!o_w_valid || w_take) begin
        zero_strb_r <= i_drain;
      end
      if (i_line_valid && !i_drain) begin
        lines_in_r <= lines_in_r + 1'b1;
      end
      if (aw_take) begin
        aw_valid_r <= 1'b0;
        lines_offered_r <= lines_offered_r + (LINE_IDX_W + 1)'(LINES_PER_BURST);
      end else if (!aw_valid_r && !i_drain && !drained_r
                   && (lines_in_r - lines_offered_r >= (LINE_IDX_W + 1)'(LINES_PER_BURST))) begin
        aw_valid_r <= 1'b1;
      end
      lines_granted_r <= lines_granted_r + (aw_take ? WLINES_COUNT_W'(LINES_PER_BURST) : '0)
                       - WLINES_COUNT_W'(line_pop);
      if (w_take) begin
        half_r <= ~half_r;
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  assign o_idle = !aw_valid_r && (lines_granted_r == '0) && (i_drain || (fifo_count == '0));

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));

  a_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid && !i_drain |-> fifo_in_ready);

  a_aw_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> 32'(fifo_count) >= 32'(lines_granted_r) + LINES_PER_BURST);

  a_aw_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> 32'(lines_offered_r) + LINES_PER_BURST <= PAGE_MAX / LINE_BYTES);

  a_granted_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(lines_granted_r) <= WLINES);
`endif

endmodule
