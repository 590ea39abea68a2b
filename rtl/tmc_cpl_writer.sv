module tmc_cpl_writer
  import tmc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // completions from the job table
    input  logic     i_cpl_valid,
    input  cpl_req_t i_cpl,
    output logic     o_cpl_ready,
    output logic     o_cpl_release_valid,
    output job_id_t  o_cpl_release_job,

    // completion ring state
    input  logic      [   ADDR_W-13:0] i_cq_base      [NUM_QUEUES],
    input  logic      [RING_IDX_W-1:0] i_cq_tail      [NUM_QUEUES],
    input  logic      [NUM_QUEUES-1:0] i_cq_phase,
    output logic                       o_publish_valid,
    output queue_id_t                  o_publish_queue,
    output logic                       o_cpl_err_valid,
    output queue_id_t                  o_cpl_err_queue,

    // log event
    output logic      o_evt_cpl_err_valid,
    output queue_id_t o_evt_cpl_err_queue,
    output job_id_t   o_evt_cpl_err_job,
    output axi_resp_e o_evt_cpl_err_resp,

    // write requester 0
    output logic      o_wr_aw_valid,
    output wr_req_t   o_wr_aw,
    input  logic      i_wr_aw_ready,
    output logic      o_wr_w_valid,
    output wr_beat_t  o_wr_w,
    input  logic      i_wr_w_ready,
    input  logic      i_wr_b_valid,
    input  job_id_t   i_wr_b_job,
    input  axi_resp_e i_wr_b_resp
);

  localparam int unsigned OUTSTANDING = 8;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned HALF_BYTES = BEAT_BYTES / 2;
  localparam int unsigned RECORD_LOG2 = 4;

  typedef struct packed {
    queue_id_t queue_id;
    job_id_t   job;
  } pending_t;

  logic      [           NUM_QUEUES-1:0] rec_busy_r;
  logic      [           NUM_QUEUES-1:0] rec_busy_nxt;

  logic                                  take;
  logic                                  cpl_valid_r;
  cpl_req_t                              cpl_r;
  logic                                  aw_in_ready;
  logic                                  w_in_ready;
  logic                                  pending_in_ready;
  cpl_t                                  record;
  logic      [           RING_IDX_W-1:0] slot;
  logic      [               ADDR_W-1:0] record_addr;
  wr_req_t                               aw_in;
  wr_beat_t                              w_in;
  pending_t                              pending_in;
  pending_t                              pending_head;
  logic                                  pending_valid;

  // occupancy is not needed, the ready outputs gate every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(STAGE_DEPTH+1)-1:0] aw_count;
  logic      [$clog2(STAGE_DEPTH+1)-1:0] w_count;
  logic      [$clog2(OUTSTANDING+1)-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                  b_valid_r;
  logic                                  b_ok_r;
  axi_resp_e                             b_resp_r;
  pending_t                              b_pending_r;

  // input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else if (o_cpl_ready) begin
      cpl_valid_r <= i_cpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_cpl_ready && i_cpl_valid) begin
      cpl_r <= i_cpl;
    end
  end

  // one record per queue in flight, so a lost record never has a later one behind it
  assign take = cpl_valid_r && !rec_busy_r[cpl_r.queue] && aw_in_ready && w_in_ready &&
                pending_in_ready;
  assign o_cpl_ready = i_rst_n && (!cpl_valid_r || take);

  // record at the queue's tail
  assign slot = i_cq_tail[cpl_r.queue];

  always_comb begin
    record            = '0;
    record.tag        = cpl_r.tag;
    record.sq_index   = cpl_r.sq_index;
    record.status     = cpl_r.status;
    record.detail     = cpl_r.detail;
    record.out_size   = cpl_r.out_size;
    record.phase      = i_cq_phase[cpl_r.queue];
    record.page_crc   = cpl_r.result[31:0];
    record.stream_crc = cpl_r.result[63:32];
  end

  assign record_addr = {i_cq_base[cpl_r.queue], 12'h000} + ADDR_W'({slot, RECORD_LOG2'(0)});

  assign aw_in.job = cpl_r.job;
  assign aw_in.addr = {record_addr[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)};
  assign aw_in.beats_m1 = '0;

  // a record is half a beat
  assign w_in.data = {record, record};
  assign w_in.strb = record_addr[RECORD_LOG2] ? {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}}
                                              : {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};
  assign w_in.last = 1'b1;

  assign pending_in.queue_id = cpl_r.queue;
  assign pending_in.job = cpl_r.job;

  tmc_fifo #(
      .WIDTH($bits(wr_req_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_aw_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (take),
      .o_in_ready (aw_in_ready),
      .i_in_data  (aw_in),
      .o_out_valid(o_wr_aw_valid),
      .i_out_ready(i_wr_aw_ready),
      .o_out_data (o_wr_aw),
      .o_count    (aw_count)
  );

  tmc_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_w_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (take),
      .o_in_ready (w_in_ready),
      .i_in_data  (w_in),
      .o_out_valid(o_wr_w_valid),
      .i_out_ready(i_wr_w_ready),
      .o_out_data (o_wr_w),
      .o_count    (w_count)
  );

  tmc_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(OUTSTANDING)
  ) u_pending_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (take),
      .o_in_ready (pending_in_ready),
      .i_in_data  (pending_in),
      .o_out_valid(pending_valid),
      .i_out_ready(i_wr_b_valid),
      .o_out_data (pending_head),
      .o_count    (pending_count)
  );

  // write responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r   <= 1'b0;
      b_ok_r      <= 1'b0;
      b_resp_r    <= RESP_OKAY;
      b_pending_r <= '0;
    end else begin
      b_valid_r <= i_wr_b_valid;
      if (i_wr_b_valid) begin
        b_ok_r      <= !i_wr_b_resp[1];
        b_resp_r    <= i_wr_b_resp;
        b_pending_r <= pending_head;
      end
    end
  end

  always_comb begin
    rec_busy_nxt = rec_busy_r;
    if (b_valid_r) begin
      rec_busy_nxt[b_pending_r.queue_id] = 1'b0;
    end
    if (take) begin
      rec_busy_nxt[cpl_r.queue] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_busy_r <= '0;
    end else begin
      rec_busy_r <= rec_busy_nxt;
    end
  end

  assign o_publish_valid = b_valid_r && b_ok_r;
  assign o_publish_queue = b_pending_r.queue_id;
  assign o_cpl_err_valid = b_valid_r && !b_ok_r;
  assign o_cpl_err_queue = b_pending_r.queue_id;
  assign o_cpl_release_valid = b_valid_r;
  assign o_cpl_release_job = b_pending_r.job;

  assign o_evt_cpl_err_valid = b_valid_r && !b_ok_r;
  assign o_evt_cpl_err_queue = b_pending_r.queue_id;
  assign o_evt_cpl_err_job = b_pending_r.job;
  assign o_evt_cpl_err_resp = b_resp_r;

`ifndef SYNTHESIS
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl
  ));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid && !i_wr_aw_ready |=> o_wr_aw_valid && $stable(
      o_wr_aw
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_w_valid && !i_wr_w_ready |=> o_wr_w_valid && $stable(
      o_wr_w
  ));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_b_valid |-> pending_valid);

  a_b_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_b_valid |-> i_wr_b_job == pending_head.job);

  a_b_queue_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> rec_busy_r[b_pending_r.queue_id]);
`endif

endmodule
