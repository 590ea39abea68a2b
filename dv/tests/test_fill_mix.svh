class test_fill_mix extends test_fill_base;
  function new(tb_env env);
    super.new(env, "fill_mix");
  endfunction

  virtual task run();
    tb_job big[$];
    tb_job job;

    set_up(60, 220);
    env.set_backpressure(85, 75);
    env.port[0].interleave_max = 1;
    set_up_queues();
    start_background();
    wait_all_lanes();

    // 16 KB pages on two queues behind and between 4 KB pages of their own
    for (int i = 0; i < 6; i++) begin
      job = page_job(0, i % 3 != 2, i % 2, size_text(i % 3 != 2));
      big.push_back(job);
      env.host[0].post(BIG_QUEUE, job);
      job = page_job(0, i % 3 != 0, (i + 1) % 2, size_text(i % 3 != 0));
      big.push_back(job);
      env.host[0].post(OTHER_BIG_QUEUE, job);
    end
    env.host[0].ring(BIG_QUEUE);
    env.host[0].ring(OTHER_BIG_QUEUE);
    wait_jobs(big, 400_000);

    stop_background();
    env.host[0].wait_done(200_000);
    finish();
    if (watch.started_16k != 8) begin
      tb_report::error($sformatf("%0d 16 KB pages started, expected 8", watch.started_16k));
    end
    if (watch.started_16k_crowded == 0) begin
      tb_report::error("no 16 KB page started while the other three lanes were reading");
    end
  endtask
endclass
