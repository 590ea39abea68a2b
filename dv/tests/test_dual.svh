class test_dual extends tb_test;
  function new(tb_env env);
    super.new(env, "dual");
  endfunction

  task load(int inst, ref tb_job jobs[$]);
    byte unsigned page[];
    byte unsigned stream[];
    for (int i = 0; i < 32; i++) begin
      void'(corpus_page(600 * inst + i, i % 9 == 8 ? PAGE_16K : PAGE_4K, page));
      if (i % 3 == 1) begin
        void'(tb_ref::compress(page, 0, page.size(), stream));
        if (stream.size() <= bound_of(page.size())) begin
          jobs.push_back(new_decompress(inst, stream, page, page.size() == PAGE_16K));
        end
      end else begin
        jobs.push_back(new_compress(inst, page, i % 2, -1, i % 5 == 0));
      end
    end
  endtask

  virtual task run();
    tb_job jobs[2][$];
    bring_up(1);
    env.port[0].set_latency(20, 200);
    env.port[1].set_latency(60, 100);
    env.port[0].set_backpressure(60, 80);
    env.port[1].set_backpressure(90, 50);
    for (int inst = 0; inst < 2; inst++) begin
      for (int q = 0; q < 3; q++) begin
        env.host[inst].setup_queue(q, 3, 4);
      end
      load(inst, jobs[inst]);
    end
    fork
      run_jobs(0, jobs[0], 3, 4_000_000);
      run_jobs(1, jobs[1], 3, 4_000_000);
    join
  endtask
endclass
