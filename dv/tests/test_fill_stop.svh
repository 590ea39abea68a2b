class test_fill_stop extends test_fill_base;
  typedef enum int {
    AT_WAIT,
    AT_START,
    AT_MIDDLE
  } point_e;

  typedef enum int {
    DO_ABORT,
    DO_DRAIN,
    HALT_BEHIND,
    HALT_ON_PAGE
  } action_e;

  localparam bit [3:0] EVENT_DESC_ERROR = 4'd4;
  localparam int SIDE_QUEUE = 5;

  function new(tb_env env);
    super.new(env, "fill_stop");
  endfunction

  static function string point_text(point_e point);
    case (point)
      AT_WAIT: return "a 16 KB head waiting for a lane";
      AT_START: return "the first read of a 16 KB page";
      default: return "the middle of a 16 KB page";
    endcase
  endfunction

  static function string action_text(action_e action);
    case (action)
      DO_ABORT: return "abort";
      DO_DRAIN: return "drain";
      HALT_BEHIND: return "halt on the next descriptor";
      default: return "halt on its own descriptor";
    endcase
  endfunction

  // the 16 KB page heads the queue, with two 4 KB pages behind it
  task post_case(action_e action, bit word_mode, ref tb_job jobs[$]);
    tb_job job;
    jobs.delete();
    jobs.push_back(page_job(0, 1, word_mode, "16 KB"));
    jobs.push_back(page_job(0, 0, !word_mode, "4 KB behind"));
    jobs.push_back(page_job(0, 0, word_mode, "4 KB behind"));
    foreach (jobs[i]) begin
      jobs[i].allow_aborted = action == DO_ABORT;
      env.host[0].post(BIG_QUEUE, jobs[i]);
    end
  endtask

  task reach(point_e point, tb_job big, output bit reached);
    fill_track track;
    track = watch.of_job(big);
    case (point)
      AT_WAIT: wait_accepted_idle(big, 50_000, reached);
      AT_START: begin
        wait_first_read(big, 100_000);
        reached = track.bursts > 0 && track.beats < PAGE_16K / BEAT_BYTES / 8;
      end
      default: begin
        wait_beats(big, PAGE_16K / BEAT_BYTES / 2, 150_000);
        reached = track.beats >= PAGE_16K / BEAT_BYTES / 2 && track.beats < PAGE_16K / BEAT_BYTES;
      end
    endcase
  endtask

  // aborted jobs log their errors too, so the log is emptied before a halt
  task clear_log();
    bit [31:0] status;
    env.host[0].read_reg(REG_LOG_STATUS, status);
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[0].write_reg(REG_LOG_POP, 0);
    end
    env.host[0].write_reg(REG_LOG_STATUS, 32'h100);
    env.host[0].write_reg(REG_ERR_STATUS, 1);
    env.host[0].check_reg(REG_LOG_STATUS, 0, 32'h11F);
  endtask

  // the queue halted with cause 1 and logged one descriptor read error
  task check_halt(int resp);
    bit [31:0] status;
    bit [31:0] entry;
    int found;
    env.host[0].wait_queue_bits(BIG_QUEUE, QS_HALTED | QS_ENABLED | QS_BUSY, QS_HALTED, 200_000,
                                status);
    if (status[9:8] != 2'd1) begin
      tb_report::error($sformatf("q %0d STATUS 0x%08h, expected halt cause 1", BIG_QUEUE, status));
    end
    env.host[0].read_reg(REG_LOG_STATUS, status);
    found = 0;
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[0].read_reg(REG_LOG_DATA, entry);
      env.host[0].write_reg(REG_LOG_POP, 0);
      if (entry[3:0] == EVENT_DESC_ERROR) begin
        found++;
        if (int'(entry[11:8]) != BIG_QUEUE || int'(entry[31:24]) != resp) begin
          tb_report::error($sformatf("descriptor read error logged as 0x%08h, expected queue %0d response %0d",
                                     entry, BIG_QUEUE, resp));
        end
      end
    end
    if (found != 1) begin
      tb_report::error($sformatf("%0d descriptor read errors logged, expected 1", found));
    end
    if (env.ctl[0].irq_err !== 1'b1) begin
      tb_report::error("o_irq_err low after a descriptor read error");
    end
    env.host[0].write_reg(REG_ERR_STATUS, 1);
  endtask

  task run_case(point_e point, action_e action, bit word_mode);
    tb_job jobs[$];
    bit [31:0] status;
    bit reached;
    int accepted;
    int resp;
    int head;
    longint unsigned slot;

    post_case(action, word_mode, jobs);
    resp = 2 + int'(word_mode);
    if (action == HALT_BEHIND || action == HALT_ON_PAGE) begin
      clear_log();
      slot = env.host[0].sq_base[BIG_QUEUE] + 64'(32 * (jobs[0].sq_index + int'(action == HALT_BEHIND)));
      void'(env.mem.add_error(0, 0, slot, slot + 32, resp, 0, 1));
    end
    env.host[0].ring(BIG_QUEUE);

    case (action)
      DO_ABORT, DO_DRAIN: begin
        reach(point, jobs[0], reached);
        if (action == DO_ABORT) begin
          watch.mark_stop(0, BIG_QUEUE);
        end
        env.host[0].write_reg(queue_reg(BIG_QUEUE, Q_CTRL), action == DO_ABORT ? 32'h5 : 32'h3);
        if (action == DO_ABORT) begin
          env.host[0].wait_queue_bits(BIG_QUEUE, QS_ABORT_DONE | QS_ENABLED | QS_BUSY,
                                      QS_ABORT_DONE, 200_000, status);
        end else begin
          env.host[0].wait_queue_bits(BIG_QUEUE, QS_DRAINED | QS_ENABLED | QS_BUSY, QS_DRAINED,
                                      200_000, status);
        end
      end
      default: begin
        check_halt(resp);
        reached = 1;
        read_sq_head(BIG_QUEUE, head);
        if (head != jobs[0].sq_index + int'(action == HALT_BEHIND)) begin
          tb_report::error($sformatf("SQ_HEAD %0d after the halt, expected %0d", head,
                                     jobs[0].sq_index + int'(action == HALT_BEHIND)));
        end
      end
    endcase
    settle(BIG_QUEUE, jobs, accepted);
    env.mem.clear_errors();
    if (!reached) begin
      tb_report::error($sformatf("%s at %s: the point was passed before the stop",
                                 action_text(action), point_text(point)));
    end
    figure($sformatf("%s%s: %0d of 3 accepted, 16 KB page %s", action_text(action),
                     action == DO_ABORT || action == DO_DRAIN ? {" at ", point_text(point)} : "",
                     accepted, jobs[0].done ? $sformatf("status %0d", jobs[0].record.status)
                                            : "never accepted"));
    restart_queue(BIG_QUEUE);
  endtask

  // The queue whose 4 KB pages fill every lane is aborted while a 16 KB head
  // of another queue waits, so the page starts on a lane that its stopped
  // jobs have just left.
  task abort_beside();
    tb_job side_jobs[$];
    tb_job big;
    tb_job waited[$];
    tb_job previous;
    bit [31:0] status;
    bit reached;
    int accepted;
    int stopped;
    env.host[0].setup_queue(SIDE_QUEUE, 4, 4);
    for (int i = 0; i < 8; i++) begin
      side_jobs.push_back(page_job(0, 0, i % 2, "4 KB beside"));
      side_jobs[i].allow_aborted = 1;
      env.host[0].post(SIDE_QUEUE, side_jobs[i]);
    end
    env.host[0].ring(SIDE_QUEUE);
    wait_all_lanes();
    big = page_job(0, 1, 1, "16 KB beside an aborted queue");
    env.host[0].submit(BIG_QUEUE, big);
    wait_accepted_idle(big, 50_000, reached);
    watch.mark_stop(0, SIDE_QUEUE);
    env.host[0].write_reg(queue_reg(SIDE_QUEUE, Q_CTRL), 32'h5);
    env.host[0].wait_queue_bits(SIDE_QUEUE, QS_ABORT_DONE | QS_ENABLED | QS_BUSY, QS_ABORT_DONE,
                                200_000, status);
    settle(SIDE_QUEUE, side_jobs, accepted);
    if (!reached) begin
      tb_report::error("abort beside: the 16 KB page started before the abort");
    end
    waited.push_back(big);
    wait_jobs(waited, 200_000);
    foreach (side_jobs[i]) begin
      stopped += int'(side_jobs[i].done && side_jobs[i].record.status == ST_ABORTED);
    end
    previous = watch.previous_on_lane(big);
    if (previous == null || !previous.done || previous.record.status != ST_ABORTED) begin
      tb_report::error("abort beside: the 16 KB page did not follow an aborted job on its lane");
    end
    figure($sformatf("abort of the queue beside a waiting 16 KB head: %0d of 8 accepted, %0d ended ABORTED, 16 KB page status %0d",
                     accepted, stopped, big.record.status));
  endtask

  // lanes leave and return to service while 16 KB heads wait on two queues
  task toggle_lanes(ref bit stop);
    bit [3:0] out;
    while (!stop) begin
      repeat ($urandom_range(600, 200)) @(negedge env.ctl[0].clk);
      out = 4'($urandom_range(14, 0));
      env.host[0].write_reg(REG_LANE_CTRL, 32'(out));
    end
    env.host[0].write_reg(REG_LANE_CTRL, 0);
  endtask

  virtual task run();
    tb_job big[$];
    bit stop;

    set_up(200, 300);
    env.set_backpressure(90, 85);
    env.port[0].interleave_max = 1;
    set_up_queues();
    abort_beside();
    start_background();
    wait_all_lanes();

    run_case(AT_WAIT, DO_ABORT, 0);
    run_case(AT_START, DO_ABORT, 1);
    run_case(AT_MIDDLE, DO_ABORT, 0);
    run_case(AT_WAIT, DO_DRAIN, 1);
    run_case(AT_WAIT, HALT_BEHIND, 0);
    run_case(AT_WAIT, HALT_ON_PAGE, 1);

    stop = 0;
    fork
      toggle_lanes(stop);
    join_none
    for (int i = 0; i < 4; i++) begin
      big.push_back(page_job(0, 1, i % 2, "16 KB, lanes toggled"));
      env.host[0].post(i % 2 == 0 ? BIG_QUEUE : OTHER_BIG_QUEUE, big[i]);
    end
    env.host[0].ring(BIG_QUEUE);
    env.host[0].ring(OTHER_BIG_QUEUE);
    wait_jobs(big, 400_000);
    stop = 1;

    stop_background();
    env.host[0].wait_done(300_000);
    repeat (700) @(negedge env.ctl[0].clk);
    env.host[0].check_reg(REG_LANE_CTRL, 0);
    finish();
  endtask
endclass
