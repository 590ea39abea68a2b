class test_corpus extends tb_test;
  function new(tb_env env);
    super.new(env, "corpus");
  endfunction

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    int pages;
    int limit;
    bit big;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 96;
    end
    watchdog_limit = 8_000_000;
    bring_up();
    env.set_latency(20, 200);
    env.set_backpressure(70, 70);
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 4, 4, q + 1);
    end

    // byte and word mode alternate; every eighth page is 16 KB, every fifth has a tight limit
    for (int i = 0; i < pages; i++) begin
      big = i % 8 == 7;
      void'(corpus_page(i, big ? PAGE_16K : PAGE_4K, page));
      limit = i % 5 == 4 ? $urandom_range(page.size(), page.size() / 4) : page.size();
      jobs.push_back(new_compress(0, page, i % 2, limit));
    end
    run_jobs(0, jobs, 4, 4_000_000);
    figure($sformatf("%0d pages: %0d success, %0d pattern, %0d incompressible",
                     pages, env.sb.by_status[ST_SUCCESS], env.sb.by_status[ST_PATTERN],
                     env.sb.by_status[ST_INCOMPRESSIBLE]));
  endtask
endclass
