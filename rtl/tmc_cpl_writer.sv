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
    input  logic      [NUM_QUEUES-1:0] i_q_restart,
    input  logic      [   ADDR_W-13:0] i_cq_base      [NUM_QUEUES],
    input  logic      [           3:0] i_cq_log2      [NUM_QUEUES],
    // tail and phase are only checked against the writer's own slot counters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [RING_IDX_W-1:0] i_cq_tail      [NUM_QUEUES],
    input  logic      [NUM_QUEUES-1:0] i_cq_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pasid_t                     i_cfg_pasid    [NUM_QUEUES],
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
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned GROUP_BEATS = 4;
  localparam int unsigned W_DEPTH = GROUP_BEATS;
  localparam int unsigned RECORD_BYTES = 16;
  localparam int unsigned RECORD_W = 8 * RECORD_BYTES;
  localparam int unsigned HALF_BYTES = BEAT_BYTES / 2;
  localparam int unsigned GROUP_MAX = GROUP_BEATS * BEAT_BYTES / RECORD_BYTES;
  localparam int unsigned GROUP_W = $clog2(GROUP_MAX);
  localparam int unsigned BURST_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BASE_W = ADDR_W - 12;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;

  typedef struct packed {
    queue_id_t queue_id;
    job_id_t   job;
  } record_info_t;

  typedef struct packed {
    job_id_t            job;
    logic [GROUP_W-1:0] count_m1;
  } burst_t;

  typedef struct packed {
    burst_t    burst;
    axi_resp_e resp;
  } answer_t;

  // a beat as two records and their halves' strobes
  typedef struct packed {
    logic [RECORD_W-1:0] upper;
    logic [RECORD_W-1:0] lower;
    logic                upper_valid;
    logic                lower_valid;
    logic                last;
  } beat_t;

  typedef struct packed {
    queue_id_t              queue_id;
    job_id_t                job;
    pasid_t                 pasid;
    cpl_t                   record;
    logic                   odd;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic                   joins;
    logic                   block_end;
  } staged_t;

  function automatic logic [RING_IDX_W-1:0] ring_mask(input logic [3:0] log2);
    return RING_IDX_W'((32'd1 << log2) - 32'd1);
  endfunction

  // input register
  logic                                  cpl_valid_r;
  cpl_req_t                              cpl_r;

  // slot assignment
  logic         [        RING_IDX_W-1:0] wr_slot_r        [NUM_QUEUES];
  logic         [        RING_IDX_W-1:0] wr_slot_nxt      [NUM_QUEUES];
  logic         [        NUM_QUEUES-1:0] wr_phase_r;
  logic         [        NUM_QUEUES-1:0] wr_phase_nxt;
  queue_id_t                             last_queue_r;
  logic                                  stage_load;
  logic         [        RING_IDX_W-1:0] slot;
  logic         [        RING_IDX_W-1:0] slot_mask;
  logic                                  ring_end;
  logic         [            BASE_W-1:0] record_page;
  cpl_t                                  record;
  staged_t                               staged_in;
  logic                                  staged_valid_r;
  staged_t                               staged_r;

  // burst packing
  logic                                  open_r;
  logic         [       BEAT_ADDR_W-1:0] group_addr_r;
  job_id_t                               group_job_r;
  pasid_t                                group_pasid_r;
  logic         [           GROUP_W-1:0] group_count_m1_r;
  logic         [     BURST_BEATS_W-1:0] group_pushed_r;
  logic         [          RECORD_W-1:0] lower_r;
  logic         [          RECORD_W-1:0] upper_r;
  logic                                  lower_valid_r;
  logic                                  upper_valid_r;
  logic                                  follow;
  logic                                  issue_room;
  logic                                  push_previous;
  logic                                  consume;
  logic                                  close_new;
  logic                                  close_old;
  logic                                  aw_push;
  logic                                  aw_room;
  logic                                  w_push;
  logic                                  w_room;
  logic         [     BURST_COUNT_W-1:0] burst_count_r;
  wr_req_t                               aw_in;
  beat_t                                 w_in;
  beat_t                                 w_out;
  burst_t                                burst_in;

  // responses and retirement
  logic                                  info_room;
  logic                                  info_valid;
  record_info_t                          info_in;
  record_info_t                          info_head;
  logic                                  sent_valid;
  burst_t                                sent_head;
  logic                                  answer_valid;
  answer_t                               answer_in;
  answer_t                               answer_head;
  answer_t                               retire_head;
  logic                                  answer_push;
  logic                                  retire;
  logic                                  retire_last;
  logic                                  retire_err;
  logic                                  retire_lost;
  logic         [           GROUP_W-1:0] retire_index_r;
  logic         [        NUM_QUEUES-1:0] failed_r;
  logic         [        NUM_QUEUES-1:0] failed_nxt;
  logic                                  release_valid_r;
  logic                                  publish_r;
  logic                                  lost_r;
  logic                                  evt_r;
  queue_id_t                             out_queue_r;
  job_id_t                               out_job_r;
  axi_resp_e                             out_resp_r;

  // occupancy is not needed, the ready outputs gate every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic         [ $clog2(W_DEPTH+1)-1:0] w_count;
  logic         [$clog2(NUM_JOBS+1)-1:0] info_count;
  logic         [     BURST_COUNT_W-1:0] sent_count;
  logic                                  sent_room;
  logic         [     BURST_COUNT_W-1:0] answer_count;
  logic                                  answer_room;
  /* verilator lint_on UNUSEDSIGNAL */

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

  assign stage_load = cpl_valid_r && (!staged_valid_r || consume);
  assign o_cpl_ready = i_rst_n && (!cpl_valid_r || stage_load);

  // slot assignment, the queue's next slot and phase
  assign slot = wr_slot_r[cpl_r.queue];
  assign slot_mask = ring_mask(i_cq_log2[cpl_r.queue]);
  assign ring_end = (slot == slot_mask);
  assign record_page = i_cq_base[cpl_r.queue] + BASE_W'(slot[RING_IDX_W-1:8]);

  always_comb begin
    record            = '0;
    record.tag        = cpl_r.tag;
    record.sq_index   = cpl_r.sq_index;
    record.status     = cpl_r.status;
    record.detail     = cpl_r.detail;
    record.out_size   = cpl_r.out_size[14:0];
    record.out_size_hi = cpl_r.out_size[SIZE_W-1:15];
    record.phase      = wr_phase_r[cpl_r.queue];
    record.page_crc   = cpl_r.result[31:0];
    record.stream_crc = cpl_r.result[63:32];
  end

  assign staged_in.queue_id = cpl_r.queue;
  assign staged_in.job = cpl_r.job;
  assign staged_in.pasid = i_cfg_pasid[cpl_r.queue];
  assign staged_in.record = record;
  assign staged_in.odd = slot[0];
  assign staged_in.beat_addr = {record_page, slot[7:1]};
  assign staged_in.joins = (cpl_r.queue == last_queue_r) && (slot[GROUP_W-1:0] != '0);
  assign staged_in.block_end = (slot[GROUP_W-1:0] == '1) || ring_end;

  always_comb begin
    wr_slot_nxt  = wr_slot_r;
    wr_phase_nxt = wr_phase_r;
    if (stage_load) begin
      wr_slot_nxt[cpl_r.queue] = ring_end ? '0 : slot + 1'b1;
      if (ring_end) begin
        wr_phase_nxt[cpl_r.queue] = !wr_phase_r[cpl_r.queue];
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_q_restart[q]) begin
        wr_slot_nxt[q]  = '0;
        wr_phase_nxt[q] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        wr_slot_r[q] <= '0;
      end
      wr_phase_r     <= '1;
      last_queue_r   <= '0;
      staged_valid_r <= 1'b0;
    end else begin
      wr_slot_r  <= wr_slot_nxt;
      wr_phase_r <= wr_phase_nxt;
      if (stage_load) begin
        last_queue_r <= cpl_r.queue;
      end
      if (stage_load) begin
        staged_valid_r <= 1'b1;
      end else if (consume) begin
        staged_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      staged_r <= staged_in;
    end
  end

  // burst packing
  // a record joins the open burst when it follows the burst's last record in
  // the same 128-byte block; the burst is closed at once when the record
  // behind it cannot join, and otherwise stays open while it has no room
  assign issue_room = aw_room && (burst_count_r < BURST_COUNT_W'(OUTSTANDING));
  assign follow = cpl_valid_r && (cpl_r.queue == staged_r.queue_id) && !staged_r.block_end;
  assign push_previous = open_r && !staged_r.odd && upper_valid_r;

  assign consume = staged_valid_r && (!open_r || staged_r.joins) && info_room &&
                   (!push_previous || w_room);
  assign close_new = consume && !follow && !push_previous && issue_room && w_room;
  assign close_old = open_r && !(staged_valid_r && staged_r.joins) && issue_room && w_room;

  assign aw_push = close_new || close_old;
  assign w_push = close_old || close_new || (consume && push_previous);

  always_comb begin
    aw_in          = '0;
    burst_in       = '0;
    w_in           = '0;
    w_in.last      = 1'b1;
    aw_in.job      = open_r ? group_job_r : staged_r.job;
    aw_in.pasid    = open_r ? group_pasid_r : staged_r.pasid;
    aw_in.addr     = {(open_r ? group_addr_r : staged_r.beat_addr), BEAT_OFS_W'(0)};
    aw_in.beats_m1 = open_r ? group_pushed_r : '0;
    burst_in.job   = aw_in.job;
    if (close_old || push_previous) begin
      burst_in.count_m1 = group_count_m1_r;
      w_in.upper = upper_r;
      w_in.lower = lower_r;
      w_in.upper_valid = upper_valid_r;
      w_in.lower_valid = lower_valid_r;
      w_in.last = close_old;
    end else begin
      burst_in.count_m1 = open_r ? group_count_m1_r + 1'b1 : '0;
      w_in.upper = staged_r.record;
      w_in.lower = lower_valid_r ? lower_r : staged_r.record;
      w_in.upper_valid = staged_r.odd;
      w_in.lower_valid = !staged_r.odd || lower_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      lower_valid_r <= 1'b0;
      upper_valid_r <= 1'b0;
      burst_count_r <= '0;
    end else begin
      if (close_old || close_new) begin
        open_r        <= 1'b0;
        lower_valid_r <= 1'b0;
        upper_valid_r <= 1'b0;
      end else if (consume) begin
        open_r <= 1'b1;
        if (staged_r.odd) begin
          upper_valid_r <= 1'b1;
        end else begin
          lower_valid_r <= 1'b1;
          upper_valid_r <= 1'b0;
        end
      end
      burst_count_r <= burst_count_r + BURST_COUNT_W'(aw_push)
          - BURST_COUNT_W'(retire && retire_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume) begin
      if (staged_r.odd) begin
        upper_r <= staged_r.record;
      end else begin
        lower_r <= staged_r.record;
      end
      if (!open_r) begin
        group_addr_r     <= staged_r.beat_addr;
        group_job_r      <= staged_r.job;
        group_pasid_r    <= staged_r.pasid;
        group_count_m1_r <= '0;
        group_pushed_r   <= '0;
      end else begin
        group_count_m1_r <= group_count_m1_r + 1'b1;
        group_pushed_r   <= group_pushed_r + BURST_BEATS_W'(push_previous);
      end
    end
  end

  tmc_fifo #(
      .WIDTH($bits(wr_req_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (aw_push),
      .o_in_ready (aw_room),
      .i_in_data  (aw_in),
      .o_out_valid(o_wr_aw_valid),
      .i_out_ready(i_wr_aw_ready),
      .o_out_data (o_wr_aw),
      .o_count    (aw_count)
  );

  tmc_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (w_push),
      .o_in_ready (w_room),
      .i_in_data  (w_in),
      .o_out_valid(o_wr_w_valid),
      .i_out_ready(i_wr_w_ready),
      .o_out_data (w_out),
      .o_count    (w_count)
  );

  assign o_wr_w.data = {w_out.upper, w_out.lower};
  assign o_wr_w.strb = {{HALF_BYTES{w_out.upper_valid}}, {HALF_BYTES{w_out.lower_valid}}};
  assign o_wr_w.last = w_out.last;

  // records in write order, popped one a cycle as their bursts are answered
  assign info_in.queue_id = staged_r.queue_id;
  assign info_in.job = staged_r.job;

  tmc_fifo #(
      .WIDTH($bits(record_info_t)),
      .DEPTH(NUM_JOBS)
  ) u_info_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (consume),
      .o_in_ready (info_room),
      .i_in_data  (info_in),
      .o_out_valid(info_valid),
      .i_out_ready(retire),
      .o_out_data (info_head),
      .o_count    (info_count)
  );

  // bursts waiting for their response, then waiting to retire
  tmc_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(OUTSTANDING)
  ) u_sent_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (aw_push),
      .o_in_ready (sent_room),
      .i_in_data  (burst_in),
      .o_out_valid(sent_valid),
      .i_out_ready(i_wr_b_valid),
      .o_out_data (sent_head),
      .o_count    (sent_count)
  );

  assign answer_in.burst = sent_head;
  assign answer_in.resp  = i_wr_b_resp;

  tmc_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(OUTSTANDING)
  ) u_answer_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (answer_push),
      .o_in_ready (answer_room),
      .i_in_data  (answer_in),
      .o_out_valid(answer_valid),
      .i_out_ready(retire && retire_last && answer_valid),
      .o_out_data (answer_head),
      .o_count    (answer_count)
  );

  // retirement, one record a cycle
  // a response with no burst ahead of it retires its first record at once,
  // and it is queued only if records are left
  // a queue whose record failed publishes nothing more until it is enabled again
  assign retire_head = answer_valid ? answer_head : answer_in;
  assign retire = (answer_valid || i_wr_b_valid) && info_valid;
  assign retire_last = (retire_index_r == retire_head.burst.count_m1);
  assign retire_err = retire_head.resp[1];
  assign answer_push = i_wr_b_valid && !(retire && retire_last && !answer_valid);
  assign retire_lost = retire_err || failed_r[info_head.queue_id];

  always_comb begin
    failed_nxt = failed_r & ~i_q_restart;
    if (retire && retire_err) begin
      failed_nxt[info_head.queue_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_index_r  <= '0;
      failed_r        <= '0;
      release_valid_r <= 1'b0;
      publish_r       <= 1'b0;
      lost_r          <= 1'b0;
      evt_r           <= 1'b0;
    end else begin
      if (retire) begin
        retire_index_r <= retire_last ? '0 : retire_index_r + 1'b1;
      end
      failed_r        <= failed_nxt;
      release_valid_r <= retire;
      publish_r       <= retire && !retire_lost;
      lost_r          <= retire && retire_lost;
      evt_r           <= retire && retire_err && (retire_index_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      out_queue_r <= info_head.queue_id;
      out_job_r   <= info_head.job;
      out_resp_r  <= retire_head.resp;
    end
  end

  assign o_cpl_release_valid = release_valid_r;
  assign o_cpl_release_job = out_job_r;
  assign o_publish_valid = publish_r;
  assign o_publish_queue = out_queue_r;
  assign o_cpl_err_valid = lost_r;
  assign o_cpl_err_queue = out_queue_r;

  assign o_evt_cpl_err_valid = evt_r;
  assign o_evt_cpl_err_queue = out_queue_r;
  assign o_evt_cpl_err_job = out_job_r;
  assign o_evt_cpl_err_resp = out_resp_r;

`ifndef SYNTHESIS
  // records of each queue between slot assignment and release
  localparam int unsigned HELD_W = $clog2(NUM_JOBS + 1);

  logic [HELD_W-1:0] held_r[NUM_QUEUES];

  // queue of the open burst
  queue_id_t open_queue_r;

  always_ff @(posedge i_clk) begin
    if (consume && !open_r) begin
      open_queue_r <= staged_r.queue_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held_r[q] <= held_r[q] + HELD_W'(stage_load && cpl_r.queue == queue_id_t'(q))
            - HELD_W'(release_valid_r && out_queue_r == queue_id_t'(q));
      end
    end
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_b_valid |-> sent_valid);

  a_b_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_b_valid |-> i_wr_b_job == sent_head.job);

  a_burst_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_count_r <= BURST_COUNT_W'(OUTSTANDING) &&
      32'(burst_count_r) == 32'(sent_count) + 32'(answer_count));

  a_info_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_valid_r |-> info_room);

  a_answer_has_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    answer_valid || i_wr_b_valid |-> info_valid);

  a_burst_first_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire && retire_index_r == '0 |-> info_head.job == retire_head.burst.job);

  a_burst_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire && retire_index_r != '0 |-> info_head.queue_id == out_queue_r);

  a_nothing_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_count_r == '0 && !open_r |-> !info_valid);

  // a record joins only an open burst of its own queue, at the burst's next slot
  a_joins_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume && open_r |-> staged_r.queue_id == open_queue_r && staged_r.beat_addr ==
      group_addr_r + BEAT_ADDR_W'(group_pushed_r) + BEAT_ADDR_W'(push_previous));

  a_burst_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_push |-> aw_in.pasid == i_cfg_pasid[open_r ? open_queue_r : staged_r.queue_id]);

  a_half_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume && open_r && staged_r.odd |-> lower_valid_r && !upper_valid_r);

  a_open_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> lower_valid_r || upper_valid_r);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    // with no failed record the writer's slot is CQ_TAIL plus the records held
    a_slot_follows_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !failed_r[q] |-> ((wr_slot_r[q] - i_cq_tail[q]) & ring_mask(
        i_cq_log2[q]
    )) == RING_IDX_W'(held_r[q]) &&
        wr_phase_r[q] == (i_cq_phase[q] ^ (wr_slot_r[q] < i_cq_tail[q])));

    a_restart_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_restart[q] |-> held_r[q] == '0 && !(cpl_valid_r && cpl_r.queue == queue_id_t'(q)));

    a_publish_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid_r && out_queue_r == queue_id_t'(q) |-> held_r[q] != '0);
  end
`endif

endmodule
