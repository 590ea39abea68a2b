class test_watchdog extends tb_test;
  function new(tb_env env);
    super.new(env, "watchdog");
  endfunction

  virtual task run();
    tb_job jobs[$];
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];

    bring_up();
    env.host[0].setup_queue(0, 4, 4);
    void'(corpus_of_kind(CORPUS_HEAP_MIX, PAGE_4K, page));
    void'(tb_ref::compress(page, 0, PAGE_4K, stream));

    // data arrives long after the limit
    env.host[0].write_reg(REG_WDOG_LIMIT, 400);
    env.set_latency(1500, 1500);
    for (int i = 0; i < 4; i++) begin
      job = i % 2 == 0 ? new_compress(0, page, int'(i == 2)) : new_decompress(0, stream, page, 0);
      job.override_status = 1;
      job.forced_status = ST_TIMEOUT;
      job.forced_detail = 0;
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);
    env.host[0].wait_done(100_000);
    env.host[0].check_reg(REG_ERR_STATUS, 1);
    env.host[0].write_reg(REG_ERR_STATUS, 1);

    // a limit well above the job time never fires
    env.set_latency(80, 80);
    env.host[0].write_reg(REG_WDOG_LIMIT, 100_000);
    for (int i = 0; i < 4; i++) begin
      env.host[0].submit(0, i % 2 == 0 ? new_compress(0, page, 0) :
                                         new_decompress(0, stream, page, 0));
    end
    env.host[0].wait_done(100_000);

    // 0 disables it
    env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    env.set_latency(3000, 3000);
    env.host[0].submit(0, new_compress(0, page, 1));
    env.host[0].submit(0, new_decompress(0, stream, page, 0));
    env.host[0].wait_done(200_000);
  endtask
endclass
