class test_abort extends tb_test;
  function new(tb_env env);
    super.new(env, "abort");
  endfunction

  // records exist exactly for the descriptors before SQ_HEAD
  task settle(int q, tb_job jobs[$], bit aborted);
    bit [31:0] head;
    int records;
    int stopped;
    env.host[0].read_reg(queue_reg(q, Q_SQ_HEAD), head);
    repeat (200) @(negedge env.ctl[0].clk);
    foreach (jobs[i]) begin
      if (jobs[i].sq_index < int'(head[11:0])) begin
        if (!jobs[i].done) begin
          tb_report::error($sformatf("%s: accepted but no record", jobs[i].describe()));
        end
        records++;
        stopped += jobs[i].done && jobs[i].record.status == ST_ABORTED;
      end else begin
        if (jobs[i].done) begin
          tb_report::error($sformatf("%s: record for a descriptor past SQ_HEAD %0d",
                                     jobs[i].describe(), head[11:0]));
        end
        env.host[0].discard(jobs[i]);
      end
    end
    figure($sformatf("%s: %0d accepted of %0d, %0d ended ABORTED, SQ_HEAD %0d",
                     aborted ? "abort" : "drain", records, jobs.size(), stopped, head[11:0]));
    if (aborted && stopped == 0) begin
      tb_report::error("abort stopped no job");
    end
  endtask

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

  virtual task run();
    tb_job jobs[$];
    tb_job job;
    byte unsigned page[];
    bit [31:0] status;
    bit [31:0] lanes;

    bring_up();
    env.set_latency(300, 300);
    env.host[0].setup_queue(0, 4, 4);
    env.host[0].setup_queue(1, 4, 4);

    // a long memory latency keeps the jobs on their lanes
    for (int i = 0; i < 12; i++) begin
      void'(corpus_page(i, PAGE_4K, page));
      job = new_compress(0, page, i % 2);
      job.allow_aborted = 1;
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);

    // a job on another queue keeps its own result
    void'(corpus_page(40, PAGE_4K, page));
    job = new_compress(0, page, 0);
    env.host[0].submit(1, job);

    wait_lanes(3);
    env.host[0].write_reg(queue_reg(0, Q_CTRL), 32'h4);
    env.host[0].wait_queue_bits(0, QS_ABORT_DONE | QS_ENABLED | QS_BUSY, QS_ABORT_DONE, 100_000,
                                status);
    settle(0, jobs, 1);
    env.host[0].read_reg(REG_LANE_STATUS, lanes);
    env.host[0].wait_done(100_000);

    // the queue comes back and runs normally
    env.set_latency(80, 80);
    env.host[0].stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].enable_queue(0);
    for (int i = 0; i < 6; i++) begin
      void'(corpus_page(100 + i, PAGE_4K, page));
      env.host[0].submit(0, new_compress(0, page, i % 2));
    end
    env.host[0].wait_done(200_000);
    env.host[0].check_reg(REG_LANE_STATUS, 0, 32'hFF);
  endtask
endclass
