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
  pasid_t                     cfg_pasid     [NUM_QUEUES];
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

  // Every queue has its own ring page, so that a burst address names its
  // queue, and its own PASID, a free constant in the proof.
  pasid_t queue_pasid[QUEUES];

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    queue_pasid <= queue_pasid;
  end
`else
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      queue_pasid[q] = {1'b1, q[0], PASID_W'(32'h1_2345 * (q + 1))};
    end
  end
`endif

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_restart[q] = (q < QUEUES) ? i_q_restart[q] : 1'b0;
      cq_base[q]   = (ADDR_W - 12)'(q);
      cq_log2[q]   = 4'd3;
      cfg_pasid[q] = (q < QUEUES) ? queue_pasid[q] : '0;
    end
  end

  function automatic pasid_t pasid_at(input logic [ADDR_W-1:0] addr);
    return cfg_pasid[addr[12+:QUEUE_W]];
  endfunction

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
      .i_cfg_pasid        (cfg_pasid),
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

  // job slots held by the writer, and records held per queue counted from
  // them
  logic [NUM_JOBS-1:0] held_jobs_r;
  logic [     JOB_W:0] queue_held      [QUEUES];
  logic [     JOB_W:0] queue_held_here;

  always_comb begin
    queue_held_here = '0;
    for (int q = 0; q < QUEUES; q++) begin
      queue_held[q] = '0;
      for (int s = 0; s < NUM_JOBS; s++) begin
        queue_held[q] += (JOB_W + 1)'(held_jobs_r[s] && queue_of_r[s] == queue_id_t'(q));
      end
      if (i_cpl.queue == queue_id_t'(q)) begin
        queue_held_here = queue_held[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_jobs_r <= '0;
    end else begin
      for (int s = 0; s < NUM_JOBS; s++) begin
        if (handover && i_cpl.job == job_id_t'(s)) begin
          held_jobs_r[s] <= 1'b1;
        end else if (release_valid && release_job == job_id_t'(s)) begin
          held_jobs_r[s] <= 1'b0;
        end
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

  // induction view of the writer
  localparam int unsigned INFO_DEPTH = NUM_JOBS;
  localparam int unsigned INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_PTR_W = $clog2(W_DEPTH);
  localparam int unsigned SUM_W = 8;
  localparam int unsigned SEQ_W = INFO_PTR_W + 1;
  localparam int unsigned GROUP_W = 3;

  typedef struct packed {
    queue_id_t queue_id;
    job_id_t   job;
  } info_view_t;

  typedef struct packed {
    job_id_t            job;
    logic [GROUP_W-1:0] count_m1;
  } burst_view_t;

  typedef struct packed {
    burst_view_t burst;
    axi_resp_e   resp;
  } answer_view_t;

  typedef struct packed {
    cpl_t upper;
    cpl_t lower;
    logic upper_valid;
    logic lower_valid;
    logic last;
  } beat_view_t;

  logic               staged_valid;
  logic [GROUP_W-1:0] staged_slot;
  logic               staged_follow;
  logic               open;
  logic [GROUP_W-1:0] group_m1;
  cpl_t               beat_lower;
  cpl_t               beat_upper;

  assign staged_valid = u_dut.staged_valid_r;
  assign staged_slot = {u_dut.staged_r.beat_addr[1:0], u_dut.staged_r.odd};
  assign staged_follow = staged_valid && u_dut.staged_r.record.tag == FOLLOW_TAG;
  assign open = u_dut.open_r;
  assign group_m1 = u_dut.group_count_m1_r;
  assign beat_lower = u_dut.lower_r;
  assign beat_upper = u_dut.upper_r;

  // FIFO entries
  logic         [INFO_PTR_W-1:0] info_rd;
  logic         [INFO_PTR_W-1:0] info_wr;
  logic         [  INFO_PTR_W:0] info_count;
  info_view_t                    info_at      [INFO_DEPTH];
  logic         [INFO_DEPTH-1:0] info_held;
  logic         [   BURST_W-1:0] sent_rd;
  logic         [     BURST_W:0] sent_count;
  burst_view_t                   sent_at      [    BURSTS];
  logic         [   BURST_W-1:0] answer_rd;
  logic         [     BURST_W:0] answer_count;
  answer_view_t                  answer_at    [    BURSTS];
  logic         [   W_PTR_W-1:0] w_rd;
  logic         [     W_PTR_W:0] w_count;
  beat_view_t                    w_at         [   W_DEPTH];
  logic         [   W_DEPTH-1:0] w_held;

  assign info_rd = u_dut.u_info_fifo.rd_ptr_r;
  assign info_wr = u_dut.u_info_fifo.wr_ptr_r;
  assign info_count = u_dut.u_info_fifo.count_r;
  assign sent_rd = u_dut.u_sent_fifo.rd_ptr_r;
  assign sent_count = u_dut.u_sent_fifo.count_r;
  assign answer_rd = u_dut.u_answer_fifo.rd_ptr_r;
  assign answer_count = u_dut.u_answer_fifo.count_r;
  assign w_rd = u_dut.u_w_fifo.rd_ptr_r;
  assign w_count = u_dut.u_w_fifo.count_r;

  always_comb begin
    for (int i = 0; i < INFO_DEPTH; i++) begin
      info_at[i]   = u_dut.u_info_fifo.slots_r[i];
      info_held[i] = {1'b0, INFO_PTR_W'(i) - info_rd} < info_count;
    end
    for (int i = 0; i < BURSTS; i++) begin
      sent_at[i]   = u_dut.u_sent_fifo.slots_r[i];
      answer_at[i] = u_dut.u_answer_fifo.slots_r[i];
    end
    for (int i = 0; i < W_DEPTH; i++) begin
      w_at[i]   = u_dut.u_w_fifo.slots_r[i];
      w_held[i] = {1'b0, W_PTR_W'(i) - w_rd} < w_count;
    end
  end

  // Records are numbered in info FIFO order. Every sent or answered burst
  // keeps the number just past its last record, so that the lemmas compare
  // neighbours instead of summing the FIFOs.
  logic [  SEQ_W-1:0] seq_in_r;
  logic [  SEQ_W-1:0] seq_out_r;
  logic [  SEQ_W-1:0] sent_end_r  [BURSTS];
  logic [  SEQ_W-1:0] answer_end_r[BURSTS];
  logic [BURST_W-1:0] sent_wr;
  logic [BURST_W-1:0] answer_wr;

  assign sent_wr   = u_dut.u_sent_fifo.wr_ptr_r;
  assign answer_wr = u_dut.u_answer_fifo.wr_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_in_r  <= '0;
      seq_out_r <= '0;
    end else begin
      seq_in_r  <= seq_in_r + SEQ_W'(u_dut.consume);
      seq_out_r <= seq_out_r + SEQ_W'(u_dut.retire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_dut.aw_push && u_dut.sent_room) begin
      sent_end_r[sent_wr] <= seq_in_r + SEQ_W'(u_dut.consume);
    end
    if (u_dut.answer_push && u_dut.answer_room) begin
      answer_end_r[answer_wr] <= sent_end_r[sent_rd];
    end
  end

  // queue and last slot of the open burst, and where the followed record went
  queue_id_t               open_queue_r;
  logic      [GROUP_W-1:0] open_last_r;
  logic                    f_consumed_r;
  logic                    f_sealed_r;
  logic      [  SEQ_W-1:0] f_seq_r;
  logic      [BURST_W-1:0] f_sent_slot_r;

  always_ff @(posedge i_clk) begin
    if (u_dut.consume) begin
      open_queue_r <= u_dut.staged_r.queue_id;
      open_last_r  <= staged_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || handover_pick) begin
      f_consumed_r <= 1'b0;
      f_sealed_r   <= 1'b0;
    end else begin
      if (u_dut.consume && staged_follow) begin
        f_consumed_r <= 1'b1;
        f_seq_r      <= seq_in_r;
      end
      if (u_dut.aw_push && ((f_consumed_r && !f_sealed_r) || (u_dut.consume && staged_follow))) begin
        f_sealed_r    <= 1'b1;
        f_sent_slot_r <= u_dut.u_sent_fifo.wr_ptr_r;
      end
    end
  end

  // end of the answered bursts, of the sent ones, and start of the
  // followed record's burst
  logic [  SEQ_W-1:0] answer_last;
  logic [  SEQ_W-1:0] sent_last;
  logic [  SEQ_W-1:0] f_start;
  logic [BURST_W-1:0] f_burst;

  assign answer_last = (answer_count != '0) ? answer_end_r[answer_wr-1'b1] : seq_out_r;
  assign sent_last = (sent_count != '0) ? sent_end_r[sent_wr-1'b1] : answer_last;
  assign f_burst = f_sent_slot_r - sent_rd;
  assign f_start = (f_burst == '0) ? answer_last : sent_end_r[f_sent_slot_r-1'b1];

  // copies of the followed record, and W beats with a last flag ahead of it
  logic [  SUM_W-1:0] follow_copies;
  logic               beat_follow;
  logic [W_DEPTH-1:0] w_follow;
  logic [  SUM_W-1:0] w_lasts;
  logic [  SUM_W-1:0] lasts_ahead   [W_DEPTH];

  always_comb begin
    beat_follow = open && ((u_dut.lower_valid_r && beat_lower.tag == FOLLOW_TAG)
                           || (u_dut.upper_valid_r && beat_upper.tag == FOLLOW_TAG));
    follow_copies = SUM_W'(u_dut.cpl_valid_r && u_dut.cpl_r.tag == FOLLOW_TAG)
        + SUM_W'(staged_follow)
        + SUM_W'(open && u_dut.lower_valid_r && beat_lower.tag == FOLLOW_TAG)
        + SUM_W'(open && u_dut.upper_valid_r && beat_upper.tag == FOLLOW_TAG);
    w_lasts = '0;
    for (int i = 0; i < W_DEPTH; i++) begin
      w_follow[i] = w_held[i] && ((w_at[i].lower_valid && w_at[i].lower.tag == FOLLOW_TAG)
                                  || (w_at[i].upper_valid && w_at[i].upper.tag == FOLLOW_TAG));
      follow_copies += SUM_W'(w_held[i] && w_at[i].lower_valid && w_at[i].lower.tag == FOLLOW_TAG)
          + SUM_W'(w_held[i] && w_at[i].upper_valid && w_at[i].upper.tag == FOLLOW_TAG);
      w_lasts += SUM_W'(w_held[i] && w_at[i].last);
      lasts_ahead[i] = '0;
      for (int k = 0; k < W_DEPTH; k++) begin
        if (w_held[k] && w_at[k].last && W_PTR_W'(k) - w_rd < W_PTR_W'(i) - w_rd) begin
          lasts_ahead[i] += 1'b1;
        end
      end
    end
  end

  // Every record in the writer holds its own job slot, which names its queue.
  // The harness keeps the info FIFO entry of every job slot in it, so that
  // no two entries need to be compared.
  logic    [  NUM_JOBS-1:0] in_info_r;
  logic    [INFO_PTR_W-1:0] info_slot_of_r[NUM_JOBS];
  job_id_t                  info_head_job;

  assign info_head_job = info_at[info_rd].job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_info_r <= '0;
    end else begin
      if (u_dut.retire) begin
        in_info_r[info_head_job] <= 1'b0;
      end
      if (u_dut.consume) begin
        in_info_r[u_dut.staged_r.job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_dut.consume) begin
      info_slot_of_r[u_dut.staged_r.job] <= info_wr;
    end
  end

  logic lemma_jobs;

  always_comb begin
    lemma_jobs = (in_info_r & ~held_jobs_r) == '0;
    if (u_dut.cpl_valid_r) begin
      lemma_jobs &= held_jobs_r[u_dut.cpl_r.job] && !in_info_r[u_dut.cpl_r.job]
          && 32'(u_dut.cpl_r.queue) < QUEUES && queue_of_r[u_dut.cpl_r.job] == u_dut.cpl_r.queue;
      lemma_jobs &= !(staged_valid && u_dut.staged_r.job == u_dut.cpl_r.job);
      lemma_jobs &= !(u_dut.release_valid_r && u_dut.out_job_r == u_dut.cpl_r.job);
    end
    if (staged_valid) begin
      lemma_jobs &= held_jobs_r[u_dut.staged_r.job] && !in_info_r[u_dut.staged_r.job]
          && 32'(u_dut.staged_r.queue_id) < QUEUES
          && queue_of_r[u_dut.staged_r.job] == u_dut.staged_r.queue_id;
      lemma_jobs &= !(u_dut.release_valid_r && u_dut.out_job_r == u_dut.staged_r.job);
    end
    if (u_dut.release_valid_r) begin
      lemma_jobs &= held_jobs_r[u_dut.out_job_r] && !in_info_r[u_dut.out_job_r];
    end
    for (int i = 0; i < INFO_DEPTH; i++) begin
      if (info_held[i]) begin
        lemma_jobs &= in_info_r[info_at[i].job] && info_slot_of_r[info_at[i].job] == INFO_PTR_W'(i)
            && 32'(info_at[i].queue_id) < QUEUES && queue_of_r[info_at[i].job] == info_at[i].queue_id;
      end
    end
  end

  // lemmas
  logic lemma_fifos;
  logic lemma_bursts;
  logic lemma_records;
  logic lemma_beat;
  logic lemma_slots;
  logic lemma_copies;
  logic lemma_follow;

  assign lemma_fifos = 32'(info_count) <= INFO_DEPTH && info_wr - info_rd == INFO_PTR_W'(info_count)
      && 32'(sent_count) <= BURSTS && u_dut.u_sent_fifo.wr_ptr_r - sent_rd == BURST_W'(sent_count)
      && 32'(answer_count) <= BURSTS
      && u_dut.u_answer_fifo.wr_ptr_r - answer_rd == BURST_W'(answer_count)
      && 32'(w_count) <= W_DEPTH && u_dut.u_w_fifo.wr_ptr_r - w_rd == W_PTR_W'(w_count)
      && 32'(u_dut.u_aw_fifo.count_r) <= 2
      && (u_dut.u_aw_fifo.wr_ptr_r ^ u_dut.u_aw_fifo.rd_ptr_r) == u_dut.u_aw_fifo.count_r[0];

  // bursts sent and answered match the burst count, the W FIFO's last beats
  // and the harness's own counts
  assign lemma_bursts = 32'(u_dut.burst_count_r) <= BURSTS
      && 32'(u_dut.burst_count_r) == 32'(sent_count) + 32'(answer_count)
      && SUM_W'(sent_count) == SUM_W'(last_count_r) + w_lasts
      && 32'(sent_count) == 32'(aw_count_r) + 32'(u_dut.u_aw_fifo.count_r)
      && (answer_count != '0 ? u_dut.retire_index_r <= answer_at[answer_rd].burst.count_m1
                             : u_dut.retire_index_r == '0);

  // the info FIFO holds the records of the answered, sent and open bursts,
  // each burst's records following the one before
  always_comb begin
    lemma_records = seq_in_r - seq_out_r == SEQ_W'(info_count)
        && INFO_PTR_W'(seq_in_r) == info_wr && INFO_PTR_W'(seq_out_r) == info_rd
        && seq_in_r - sent_last == (open ? SEQ_W'(group_m1) + 1'b1 : '0);
    for (int i = 0; i < BURSTS; i++) begin
      if ({1'b0, BURST_W'(i) - answer_rd} < answer_count) begin
        lemma_records &= answer_end_r[i] - seq_out_r != '0
            && answer_end_r[i] - seq_out_r <= SEQ_W'(info_count);
        if (BURST_W'(i) == answer_rd) begin
          lemma_records &= answer_end_r[i] - seq_out_r
              == SEQ_W'(answer_at[i].burst.count_m1) + 1'b1 - SEQ_W'(u_dut.retire_index_r);
        end else begin
          lemma_records &= answer_end_r[i] - answer_end_r[BURST_W'(i)-1'b1]
              == SEQ_W'(answer_at[i].burst.count_m1) + 1'b1;
        end
      end
      if ({1'b0, BURST_W'(i) - sent_rd} < sent_count) begin
        lemma_records &= sent_end_r[i] - seq_out_r != '0
            && sent_end_r[i] - seq_out_r <= SEQ_W'(info_count);
        lemma_records &= sent_end_r[i]
            - ((BURST_W'(i) == sent_rd) ? answer_last : sent_end_r[BURST_W'(i)-1'b1])
            == SEQ_W'(sent_at[i].count_m1) + 1'b1;
      end
    end
  end

  // the beat registers hold the open burst's last record and the one before
  // it in the same beat
  always_comb begin
    if (open) begin
      lemma_beat = u_dut.upper_valid_r == open_last_r[0]
          && u_dut.lower_valid_r == (!open_last_r[0] || group_m1 != '0) && group_m1 <= open_last_r
          && 32'(open_queue_r) < QUEUES && info_count != '0
          && info_at[info_wr-1'b1].queue_id == open_queue_r;
    end else begin
      lemma_beat = !u_dut.lower_valid_r && !u_dut.upper_valid_r;
    end
  end

  // the writer's next slot of a queue follows its last staged record
  always_comb begin
    lemma_slots = 1'b1;
    for (int q = 0; q < QUEUES; q++) begin
      lemma_slots &= u_dut.wr_slot_r[q] <= RING_IDX_W'(RING_MASK);
    end
    if (staged_valid) begin
      lemma_slots &= u_dut.last_queue_r == u_dut.staged_r.queue_id
          && GROUP_W'(u_dut.wr_slot_r[u_dut.staged_r.queue_id]) == staged_slot + 1'b1
          && u_dut.staged_r.block_end == (staged_slot == '1)
          && (!u_dut.staged_r.joins || staged_slot != '0);
      if (open && u_dut.staged_r.joins) begin
        lemma_slots &= open_queue_r == u_dut.staged_r.queue_id && staged_slot == open_last_r + 1'b1;
      end
    end else if (open) begin
      lemma_slots &= open_queue_r == u_dut.last_queue_r
          && GROUP_W'(u_dut.wr_slot_r[u_dut.last_queue_r]) == open_last_r + 1'b1;
    end
  end

  // the followed record has one copy in the writer until it is written
  assign lemma_copies = records_r <= 2'd1
      && follow_copies == ((follow_r && records_r == '0) ? SUM_W'(1) : SUM_W'(0));

  // the followed record before its write: its copy, its job and the records
  // and bursts ahead of it
  logic copy_in_open;
  logic copy_in_sealed;

  always_comb begin
    copy_in_open   = beat_follow;
    copy_in_sealed = 1'b0;
    for (int i = 0; i < W_DEPTH; i++) begin
      copy_in_open |= w_follow[i] && lasts_ahead[i] == w_lasts;
      copy_in_sealed |= w_follow[i] && lasts_ahead[i] == SUM_W'(f_burst) - SUM_W'(last_count_r);
    end
  end

  always_comb begin
    lemma_follow = 1'b1;
    if (follow_r && records_r == '0) begin
      if (!f_consumed_r) begin
        lemma_follow = !f_sealed_r
            && ((u_dut.cpl_valid_r && u_dut.cpl_r.tag == FOLLOW_TAG && u_dut.cpl_r.job == job_r)
                || (staged_follow && u_dut.staged_r.job == job_r));
      end else begin
        lemma_follow = f_seq_r - seq_out_r < SEQ_W'(info_count)
            && info_at[INFO_PTR_W'(f_seq_r)].job == job_r;
        if (!f_sealed_r) begin
          lemma_follow &= open && f_seq_r - seq_out_r >= sent_last - seq_out_r && copy_in_open;
        end else begin
          lemma_follow &= {1'b0, f_burst} < sent_count && SUM_W'(f_burst) >= SUM_W'(last_count_r)
              && f_seq_r - seq_out_r < sent_end_r[f_sent_slot_r] - seq_out_r
              && f_seq_r - seq_out_r >= f_start - seq_out_r;
          lemma_follow &= copy_in_sealed;
        end
      end
    end
  end

  // the staged record, the open burst and every burst waiting for AW carry
  // the PASID of the queue their address belongs to
  localparam int unsigned AW_DEPTH = 2;

  wr_req_t aw_at[AW_DEPTH];
  logic    lemma_pasid;
  logic    burst_pasid;

  always_comb begin
    lemma_pasid = 1'b1;
    if (staged_valid) begin
      lemma_pasid &= u_dut.staged_r.pasid == pasid_at({u_dut.staged_r.beat_addr, BEAT_OFS_W'(0)});
    end
    if (open) begin
      lemma_pasid &= u_dut.group_pasid_r == pasid_at({u_dut.group_addr_r, BEAT_OFS_W'(0)});
    end
    for (int i = 0; i < AW_DEPTH; i++) begin
      aw_at[i] = u_dut.u_aw_fifo.slots_r[i];
      if ({1'b0, 1'(i) - u_dut.u_aw_fifo.rd_ptr_r} < u_dut.u_aw_fifo.count_r) begin
        lemma_pasid &= aw_at[i].pasid == pasid_at(aw_at[i].addr);
      end
    end
  end

  assign burst_pasid = !aw_valid || aw.pasid == pasid_at(aw.addr);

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
        assume (queue_held[q] == '0 && !(i_cpl_valid && i_cpl.queue == queue_id_t'(q)));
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

  l_fifos :
  assert property (@(posedge i_clk) !i_rst_n || lemma_fifos);

  l_bursts :
  assert property (@(posedge i_clk) !i_rst_n || lemma_bursts);

  l_records :
  assert property (@(posedge i_clk) !i_rst_n || lemma_records);

  l_beat :
  assert property (@(posedge i_clk) !i_rst_n || lemma_beat);

  l_slots :
  assert property (@(posedge i_clk) !i_rst_n || lemma_slots);

  l_jobs :
  assert property (@(posedge i_clk) !i_rst_n || lemma_jobs);

  l_copies :
  assert property (@(posedge i_clk) !i_rst_n || lemma_copies);

  l_follow :
  assert property (@(posedge i_clk) !i_rst_n || lemma_follow);

  l_pasid :
  assert property (@(posedge i_clk) !i_rst_n || lemma_pasid);

  a_burst_pasid :
  assert property (@(posedge i_clk) !i_rst_n || burst_pasid);

  c_release :
  cover property (@(posedge i_clk) i_rst_n && release_pick);

  c_pasid_burst :
  cover property (@(posedge i_clk) i_rst_n && aw_valid && aw.pasid.valid && aw.addr[12]);
`else
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    record_seen != '0 |-> follow_r && records_r == '0 && record_seen == 2'd1);

  a_release_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_pick |-> records_r == 2'd1);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> held_jobs_r[release_job]);

  l_fifos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_fifos);

  l_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_bursts);

  l_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_records);

  l_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_beat);

  l_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_slots);

  l_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_jobs);

  l_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_copies);

  l_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_follow);

  l_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_pasid);

  a_burst_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_pasid);
`endif

endmodule
