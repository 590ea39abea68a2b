class test_page64_throughput extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_throughput");
  endfunction

  task measure(bit word_mode, int page_size, int pages);
    byte unsigned page[];
    longint unsigned first;
    longint unsigned last;
    real rate;
    jobs.delete();
    for (int i = 0; i < pages; i++) begin
      void'(corpus_page(i, page_size, page));
      jobs.push_back(new_compress(0, page, int'(word_mode)));
    end
    env.port[0].clear_stats();
    run_jobs(0, jobs, 4, 8_000_000);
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
    check_done();
    rate = real'(pages * page_size) / real'(last - first);
    figure($sformatf("%s mode: %0d pages of %0d KB in %0d cycles, %0.2f input bytes a cycle, up to %0d reads and %0d writes outstanding",
                     word_mode ? "word" : "byte", pages, page_size / 1024, last - first, rate,
                     env.port[0].rd_out_max, env.port[0].wr_out_max));
  endtask

  virtual task run();
    int pages;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 8;
    end
    watchdog_limit = 8_000_000;
    bring_up();
    env.set_latency(80, 80);
    env.sb.keep_finished = 0;
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 6, 6);
    end
    env.host[0].poll_interval = 16;

    // the same bytes in 16 KB pages, for the per-lane rate beside it
    measure(0, PAGE_64K, pages);
    measure(1, PAGE_64K, pages);
    measure(0, PAGE_16K, 4 * pages);
    measure(1, PAGE_16K, 4 * pages);
  endtask
endclass
