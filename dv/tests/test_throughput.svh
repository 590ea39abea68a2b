class test_throughput extends tb_test;
  // every queue bound to a PASID of its own, translation without walks
  bit pasid_queues;

  function new(tb_env env, string name = "throughput");
    super.new(env, name);
  endfunction

  function int space_of(int q);
    return pasid_queues ? 'h100 + q : -1;
  endfunction

  task measure(bit word_mode, int pages, real target, output real bytes_per_cycle,
               ref tb_job jobs[$]);
    byte unsigned page[];
    longint unsigned first;
    longint unsigned last;
    jobs.delete();
    for (int i = 0; i < pages; i++) begin
      void'(corpus_page(i, PAGE_4K, page));
      jobs.push_back(new_compress(0, page, int'(word_mode), -1, 0, -1, space_of(i % 4)));
    end
    env.port[0].clear_stats();
    first = env.host[0].cycle();
    run_jobs(0, jobs, 4, 20_000_000);
    first = jobs[0].doorbell_cycle;
    last = 0;
    foreach (jobs[i]) begin
      if (jobs[i].doorbell_cycle < first) begin
        first = jobs[i].doorbell_cycle;
      end
      if (jobs[i].done_cycle > last) begin
        last = jobs[i].done_cycle;
      end
    end
    bytes_per_cycle = real'(pages * PAGE_4K) / real'(last - first);
    figure($sformatf("%s mode: %0d pages in %0d cycles, %0.2f input bytes a cycle (target %0.0f), up to %0d reads and %0d writes outstanding",
                     word_mode ? "word" : "byte", pages, last - first, bytes_per_cycle, target,
                     env.port[0].rd_out_max, env.port[0].wr_out_max));
    if (bytes_per_cycle < target) begin
      tb_report::error($sformatf("%s mode throughput %0.2f below %0.0f bytes a cycle",
                                 word_mode ? "word" : "byte", bytes_per_cycle, target));
    end
  endtask

  virtual task run();
    tb_job jobs[$];
    real rate;
    int pages;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 512;
    end
    watchdog_limit = 20_000_000;
    bring_up();
    env.set_latency(80, 80);
    env.sb.keep_finished = 0;
    for (int q = 0; q < 4; q++) begin
      if (pasid_queues) begin
        env.host[0].setup_queue_pasid(q, space_of(q), q % 2);
      end
      env.host[0].setup_queue(q, 6, 6);
    end
    env.host[0].poll_interval = 16;
    measure(0, pages, 12.0, rate, jobs);
    measure(1, pages, 26.0, rate, jobs);
  endtask
endclass

class test_pasid_throughput extends test_throughput;
  function new(tb_env env);
    super.new(env, "pasid_throughput");
    pasid_queues = 1;
  endfunction
endclass
