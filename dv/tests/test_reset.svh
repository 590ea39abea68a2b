class test_reset extends tb_test;
  function new(tb_env env);
    super.new(env, "reset");
  endfunction

  task load_instance(int inst, int first, int count, ref tb_job jobs[$]);
    byte unsigned page[];
    byte unsigned stream[];
    for (int i = 0; i < count; i++) begin
      void'(corpus_page(first + i, PAGE_4K, page));
      if (i % 3 == 2) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        jobs.push_back(new_decompress(inst, stream, page, 0));
      end else begin
        jobs.push_back(new_compress(inst, page, i % 2));
      end
    end
  endtask

  // instance 0 is reset under traffic while instance 1 carries on
  task reset_under_traffic(bit read_first, int delay);
    tb_job jobs[$];
    bit [31:0] data;
    bit error;
    load_instance(0, 200 + delay, 24, jobs);
    fork
      run_jobs(0, jobs, 2, 50_000_000);
    join_none
    repeat (delay) @(negedge env.ctl[0].clk);
    fork
      env.host[0].reset_pulse(3);
      if (read_first) begin
        env.apb[0].access_after_reset(0, REG_ID, '0, data, error);
      end else begin
        env.apb[0].access_after_reset(1, REG_WDOG_LIMIT, 32'h0000_0777, data, error);
      end
    join
    while (feeders[0] > 0) begin
      @(negedge env.ctl[0].clk);
    end
    if (error || (read_first && data != 32'h544D_4345)) begin
      tb_report::error($sformatf("access in the first cycle after reset: PSLVERR %0d data 0x%08h",
                                 error, data));
    end
    if (!read_first) begin
      env.host[0].check_reg(REG_WDOG_LIMIT, 32'h0000_0777);
      env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    end
    env.host[0].check_reg(REG_CTRL, 0);
    env.host[0].check_reg(REG_LANE_STATUS, 0);
    env.host[0].check_reg(queue_reg(0, Q_STATUS), 0);
    env.host[0].check_reg(queue_reg(1, Q_CQ_TAIL), 32'h1_0000);
    env.mem.clear_regions(0);
  endtask

  virtual task run();
    tb_job other[$];
    tb_job jobs[$];

    watchdog_limit = 8_000_000;
    bring_up(1);
    env.set_latency(20, 150);
    env.host[1].setup_queue(0, 4, 4);
    load_instance(1, 0, 40, other);
    fork
      run_jobs(1, other, 1, 50_000_000);
    join_none

    for (int round = 0; round < 3; round++) begin
      env.host[0].enable_engine();
      env.host[0].setup_queue(0, 4, 4);
      env.host[0].setup_queue(1, 4, 4);
      reset_under_traffic(round != 1, 300 + 700 * round);
    end

    // after the last reset the instance runs a clean batch
    env.host[0].enable_engine();
    env.host[0].setup_queue(0, 4, 4);
    load_instance(0, 500, 12, jobs);
    run_jobs(0, jobs, 1, 1_000_000);
    env.host[1].wait_done(2_000_000);
  endtask
endclass
