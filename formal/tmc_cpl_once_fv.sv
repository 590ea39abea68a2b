module tmc_cpl_once_fv
  import tmc_pkg::*;
#(
    parameter int unsigned QUEUES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // records from the job table
    input logic     i_cpl_valid,
    input cpl_req_t i_cpl,

    input logic [QUEUES-1:0] i_q_restart,

    // record writes
    input logic      i_aw_ready,
    input logic      i_w_ready,
    input logic      i_b_valid,
    input axi_resp_e i_b_resp
);

  localparam int unsigned BURSTS = 8;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned RECORD_BITS = $bits(cpl_t);
  localparam int unsigned RING_MASK = 7;
  localparam logic [15:0] FOLLOW_TAG = 16'hF00D;

  logic      [NUM_QUEUES-1:0] q_restart;
  logic      [   ADDR_W-13:0] cq_base       [NUM_QUEUES];
  logic      [           3:0] cq_log2       [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_tail       [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] cq_phase;
  logic                       cpl_ready;
  logic                       release_valid;
  job_id_t                    release_job;
  logic                       publish_valid;
  queue_id_t                  publish_queue;
  logic                       cpl_err_valid;
  queue_id_t                  cpl_err_queue;
  logic                       evt_valid;
  queue_id_t                  evt_queue;
  job_id_t                    evt_job;
  axi_resp_e                  evt_resp;
  logic                       aw_valid;
  wr_req_t                    aw;
  logic                       w_valid;
  wr_beat_t                   w;
  logic                       b_valid;
  job_id_t                    b_job;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_restart[q] = (q < QUEUES) ? i_q_restart[q] : 1'b0;
      cq_base[q]   = '0;
      cq_log2[q]   = 4'd3;
    end
  end

  tmc_cpl_writer u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cpl_valid        (i_cpl_valid),
      .i_cpl              (i_cpl),
      .o_cpl_ready        (cpl_ready),
      .o_cpl_release_valid(release_valid),
      .o_cpl_release_job  (release_job),
      .i_q_restart        (q_restart),
      .i_cq_base          (cq_base),
      .i_cq_log2          (cq_log2),
      .i_cq_tail          (cq_tail),
      .i_cq_phase         (cq_phase),
      .o_publish_valid    (publish_valid),
      .o_publish_queue    (publish_queue),
      .o_cpl_err_valid    (cpl_err_valid),
      .o_cpl_err_queue    (cpl_err_queue),
      .o_evt_cpl_err_valid(evt_valid),
      .o_evt_cpl_err_queue(evt_queue),
      .o_evt_cpl_err_job  (evt_job),
      .o_evt_cpl_err_resp (evt_resp),
      .o_wr_aw_valid      (aw_valid),
      .o_wr_aw            (aw),
      .i_wr_aw_ready      (i_aw_ready),
      .o_wr_w_valid       (w_valid),
      .o_wr_w             (w),
      .i_wr_w_ready       (i_w_ready),
      .i_wr_b_valid       (b_valid),
      .i_wr_b_job         (b_job),
      .i_wr_b_resp        (i_b_resp)
  );

  // Record bursts answered in order. The memory keeps the job of every
  // burst address it took and answers once address and last beat are in.
  job_id_t               aw_jobs_r    [BURSTS];
  logic    [BURST_W-1:0] aw_head_r;
  logic    [BURST_W-1:0] aw_tail_r;
  logic    [  BURST_W:0] aw_count_r;
  logic    [  BURST_W:0] last_count_r;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  handover;

  assign aw_fire = aw_valid && i_aw_ready;
  assign w_fire = w_valid && i_w_ready;
  assign b_valid = i_b_valid && (aw_count_r != '0) && (last_count_r != '0);
  assign b_job = aw_jobs_r[aw_head_r];
  assign handover = i_cpl_valid && cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r    <= '0;
      aw_tail_r    <= '0;
      aw_count_r   <= '0;
      last_count_r <= '0;
    end else begin
      if (aw_fire) begin
        aw_tail_r <= aw_tail_r + 1'b1;
      end
      if (b_valid) begin
        aw_head_r <= aw_head_r + 1'b1;
      end
      aw_count_r   <= aw_count_r + (BURST_W + 1)'(aw_fire) - (BURST_W + 1)'(b_valid);
      last_count_r <= last_count_r + (BURST_W + 1)'(w_fire && w.last) - (BURST_W + 1)'(b_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_jobs_r[aw_tail_r] <= aw.job;
    end
  end

  // completion ring tails, moved by every published record as the queue
  // manager does
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!i_rst_n || q_restart[q]) begin
        cq_tail[q]  <= '0;
        cq_phase[q] <= 1'b1;
      end else if (publish_valid && publish_queue == queue_id_t'(q)) begin
        cq_tail[q] <= (cq_tail[q] + 1'b1) & RING_IDX_W'(RING_MASK);
        if (cq_tail[q] == RING_IDX_W'(RING_MASK)) begin
          cq_phase[q] <= !cq_phase[q];
        end
      end
    end
  end

  // queue of every held job, for the release count

  queue_id_t queue_of_r[NUM_JOBS];

  always_ff @(posedge i_clk) begin
    if (handover) begin
      queue_of_r[i_cpl.job] <= i_cpl.queue;
    end
  end

  // job slots held by the writer and records held per queue
  logic [NUM_JOBS-1:0] held_jobs_r;
  logic [         3:0] queue_held_r    [QUEUES];
  logic [         3:0] queue_held_here;

  always_comb begin
    queue_held_here = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (i_cpl.queue == queue_id_t'(q)) begin
        queue_held_here = queue_held_r[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_jobs_r <= '0;
      for (int q = 0; q < QUEUES; q++) begin
        queue_held_r[q] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_JOBS; s++) begin
        if (handover && i_cpl.job == job_id_t'(s)) begin
          held_jobs_r[s] <= 1'b1;
        end else if (release_valid && release_job == job_id_t'(s)) begin
          held_jobs_r[s] <= 1'b0;
        end
      end
      for (int q = 0; q < QUEUES; q++) begin
        queue_held_r[q] <= queue_held_r[q] + 4'(handover && i_cpl.queue == queue_id_t'(q))
                         - 4'(release_valid && queue_of_r[release_job] == queue_id_t'(q));
      end
    end
  end

  // The followed record is the one record in flight with FOLLOW_TAG. It is
  // handed over, seen on W, and its job slot released.
  logic          follow_r;
  job_id_t       job_r;
  logic    [1:0] records_r;
  logic    [1:0] record_seen;
  cpl_t          record_lower;
  cpl_t          record_upper;
  logic          handover_pick;
  logic          release_pick;

  assign record_lower = w.data[RECORD_BITS-1:0];
  assign record_upper = w.data[2*RECORD_BITS-1:RECORD_BITS];
  assign record_seen = 2'(w_fire && w.strb[0] && record_lower.tag == FOLLOW_TAG)
                     + 2'(w_fire && w.strb[STRB_W/2] && record_upper.tag == FOLLOW_TAG);
  assign handover_pick = handover && i_cpl.tag == FOLLOW_TAG;
  assign release_pick = follow_r && release_valid && release_job == job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r  <= 1'b0;
      job_r     <= '0;
      records_r <= '0;
    end else begin
      if (handover_pick) begin
        follow_r  <= 1'b1;
        job_r     <= i_cpl.job;
        records_r <= '0;
      end
      if (record_seen != '0) begin
        records_r <= records_r + record_seen;
      end
      if (release_pick) begin
        follow_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // seam rules of the job table, the queue manager and the memory
  cpl_req_t cpl_last_r;
  logic     cpl_waiting_r;

  always_ff @(posedge i_clk) begin
    cpl_last_r    <= i_cpl;
    cpl_waiting_r <= i_rst_n && i_cpl_valid && !cpl_ready;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (cpl_waiting_r) begin
      assume (i_cpl_valid && i_cpl == cpl_last_r);
    end
    if (i_cpl_valid) begin
      assume (32'(i_cpl.queue) < QUEUES && !held_jobs_r[i_cpl.job]);
      assume (32'(queue_held_here) < RING_MASK);
      assume (i_cpl.tag != FOLLOW_TAG || !follow_r);
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (i_q_restart[q]) begin
        assume (queue_held_r[q] == '0 && !(i_cpl_valid && i_cpl.queue == queue_id_t'(q)));
      end
    end
  end

  a_one_record :
  assert property (@(posedge i_clk)
    !i_rst_n || record_seen == '0 || (follow_r && records_r == '0 && record_seen == 2'd1));

  a_release_written :
  assert property (@(posedge i_clk) !i_rst_n || !release_pick || records_r == 2'd1);

  a_release_held :
  assert property (@(posedge i_clk) !i_rst_n || !release_valid || held_jobs_r[release_job]);

  c_release :
  cover property (@(posedge i_clk) i_rst_n && release_pick);
`else
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    record_seen != '0 |-> follow_r && records_r == '0 && record_seen == 2'd1);

  a_release_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_pick |-> records_r == 2'd1);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> held_jobs_r[release_job]);
`endif

endmodule
