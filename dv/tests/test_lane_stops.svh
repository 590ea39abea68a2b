class test_lane_stops extends test_lane_base;
  function new(tb_env env);
    super.new(env, "lane_stops");
  endfunction

  task wait_lanes(int count);
    bit [31:0] lanes;
    for (int tries = 0; tries < 2000; tries++) begin
      env.host[0].read_reg(REG_LANE_STATUS, lanes);
      if ($countones(lanes[3:0]) >= count) begin
        return;
      end
    end
    tb_report::error($sformatf("never saw %0d compression lanes busy (0x%02h)", count, lanes[7:0]));
  endtask

  // records exist exactly for the descriptors before SQ_HEAD
  task settle(tb_job jobs[$]);
    bit [31:0] head;
    int accepted;
    int stopped;
    env.host[0].read_reg(queue_reg(0, Q_SQ_HEAD), head);
    for (int wait_cycles = 0; wait_cycles < 50_000; wait_cycles++) begin
      accepted = 0;
      foreach (jobs[i]) begin
        accepted += int'(jobs[i].sq_index < int'(head[11:0]) && !jobs[i].done);
      end
      if (accepted == 0) begin
        break;
      end
      @(negedge env.ctl[0].clk);
    end
    repeat (200) @(negedge env.ctl[0].clk);
    accepted = 0;
    foreach (jobs[i]) begin
      if (jobs[i].sq_index < int'(head[11:0])) begin
        if (!jobs[i].done) begin
          tb_report::error($sformatf("%s: accepted but no record", jobs[i].describe()));
        end
        accepted++;
        stopped += int'(jobs[i].done && jobs[i].record.status == ST_ABORTED);
      end else begin
        if (jobs[i].done) begin
          tb_report::error($sformatf("%s: record for a descriptor past SQ_HEAD %0d",
                                     jobs[i].describe(), head[11:0]));
        end
        env.host[0].discard(jobs[i]);
      end
    end
    figure($sformatf("abort: %0d accepted of %0d, %0d ended ABORTED, SQ_HEAD %0d", accepted,
                     jobs.size(), stopped, head[11:0]));
  endtask

  task abort_phase();
    tb_job aborted[$];
    tb_job kept[$];
    bit [31:0] status;

    // a long memory keeps the jobs on their lanes while the other queue's end
    env.set_latency(300, 300);
    add_mixed(aborted, 12, 0);
    add_mixed(kept, 8, 0);
    foreach (aborted[i]) begin
      aborted[i].allow_aborted = 1;
      env.host[0].post(0, aborted[i]);
      if (i < kept.size()) begin
        env.host[0].post(1, kept[i]);
      end
    end
    env.host[0].ring(0);
    env.host[0].ring(1);
    start_holds();

    wait_lanes(3);
    repeat ($urandom_range(600, 0)) @(negedge env.ctl[0].clk);
    env.host[0].write_reg(queue_reg(0, Q_CTRL), 32'h4);
    env.host[0].wait_queue_bits(0, QS_ABORT_DONE | QS_ENABLED | QS_BUSY, QS_ABORT_DONE, 200_000,
                                status);
    stop_holds();
    settle(aborted);
    env.host[0].wait_done(200_000);
    env.mem.clear_errors();
    report_ends("abort", 0);

    // the queue runs again
    env.host[0].stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].enable_queue(0);
  endtask

  task timeout_phase();
    tb_job jobs[$];
    tb_job job;
    kind_e kinds[8] = '{KIND_PLAIN, KIND_ON_LIMIT, KIND_UNDER_LIMIT, KIND_SMALL_LIMIT,
                        KIND_RANDOM, KIND_ZERO, KIND_SAME_FILLED, KIND_DECOMPRESS};

    // data arrives long after the limit, on every lane and slot at once
    clear_meter();
    env.host[0].write_reg(REG_WDOG_LIMIT, 400);
    env.set_latency(1500, 1500);
    for (int i = 0; i < 12; i++) begin
      job = make_job(kinds[$urandom_range(7, 0)], 0);
      force_result(job, status_e'(ST_TIMEOUT), 0, "timeout");
      jobs.push_back(job);
    end
    run_jobs(0, jobs, 2, 300_000);
    env.host[0].check_reg(REG_ERR_STATUS, 1);
    env.host[0].write_reg(REG_ERR_STATUS, 1);
    env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    report_ends("timeout", 0);
  endtask

  virtual task run();
    int unsigned earlier[16];

    bring_up();
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
    earlier = env.sb.by_status;

    abort_phase();
    timeout_phase();

    // every lane back in service
    clear_meter();
    env.set_latency(80, 80);
    env.port[0].interleave_max = 1;
    for (int wave = 0; wave < 3; wave++) begin
      tb_job batch[$];
      tiny_pages = wave % 2 == 0;
      add_mixed(batch, 8);
      run_wave(batch, 4, 200_000);
      tiny_pages = 0;
    end
    env.mem.clear_errors();
    report_ends("after the stops", 0);

    check_destinations();
    figure($sformatf(
           "records: success %0d, pattern %0d, incompressible %0d, aborted %0d, timeout %0d, rd %0d, wr %0d; %0d write holds",
           env.sb.by_status[ST_SUCCESS] - earlier[ST_SUCCESS],
           env.sb.by_status[ST_PATTERN] - earlier[ST_PATTERN],
           env.sb.by_status[ST_INCOMPRESSIBLE] - earlier[ST_INCOMPRESSIBLE],
           env.sb.by_status[ST_ABORTED] - earlier[ST_ABORTED],
           env.sb.by_status[ST_TIMEOUT] - earlier[ST_TIMEOUT],
           env.sb.by_status[ST_RD_ERR] - earlier[ST_RD_ERR],
           env.sb.by_status[ST_WR_ERR] - earlier[ST_WR_ERR],
           holds
           ));
    require_statuses('{ST_SUCCESS, ST_PATTERN, ST_INCOMPRESSIBLE, ST_ABORTED, ST_TIMEOUT,
                       ST_RD_ERR, ST_WR_ERR}, earlier);
    env.host[0].check_reg(REG_LANE_STATUS, 0, 32'hFF);
  endtask
endclass
