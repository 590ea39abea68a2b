class test_drain extends test_abort;
  function new(tb_env env);
    super.new(env);
    name = "drain";
  endfunction

  virtual task run();
    tb_job jobs[$];
    tb_job job;
    byte unsigned page[];
    bit [31:0] status;

    bring_up();
    env.set_latency(150, 150);
    env.host[0].setup_queue(0, 4, 4);

    // DRAIN: what was read runs to its own result
    for (int i = 0; i < 14; i++) begin
      void'(corpus_page(i, PAGE_4K, page));
      job = new_compress(0, page, i % 2);
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);
    repeat (200) @(negedge env.ctl[0].clk);
    env.host[0].write_reg(queue_reg(0, Q_CTRL), 32'h3);
    env.host[0].wait_queue_bits(0, QS_DRAINED | QS_ENABLED | QS_BUSY, QS_DRAINED, 200_000,
                                status);
    settle(0, jobs, 0);
    env.host[0].wait_done(100_000);

    // clearing ENABLE drains too
    env.host[0].stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].enable_queue(0);
    jobs.delete();
    for (int i = 0; i < 10; i++) begin
      void'(corpus_page(50 + i, PAGE_4K, page));
      job = new_compress(0, page, 0);
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);
    repeat (100) @(negedge env.ctl[0].clk);
    env.host[0].write_reg(queue_reg(0, Q_CTRL), 32'h0);
    env.host[0].wait_queue_bits(0, QS_DRAINED | QS_ENABLED | QS_BUSY, QS_DRAINED, 200_000,
                                status);
    settle(0, jobs, 0);
    env.host[0].wait_done(100_000);
  endtask
endclass
