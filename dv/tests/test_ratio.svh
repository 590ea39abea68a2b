class test_ratio extends tb_test;
  function new(tb_env env);
    super.new(env, "ratio");
  endfunction

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    longint unsigned engine_total;
    longint unsigned library_total;
    int library_size[$];
    int pages;
    int patterns;
    real ratio;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 512;
    end
    watchdog_limit = 10_000_000;
    bring_up();
    env.set_latency(80, 80);
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 6, 6);
    end
    for (int i = 0; i < pages; i++) begin
      void'(corpus_page(i, PAGE_4K, page));
      jobs.push_back(new_compress(0, page, 0));
      library_size.push_back(tb_ref::lz4_compress(page, stream));
    end
    run_jobs(0, jobs, 4, 20_000_000);

    foreach (jobs[i]) begin
      if (!jobs[i].done || jobs[i].record.status == ST_PATTERN) begin
        patterns += jobs[i].done;
        continue;
      end
      engine_total += 64'(jobs[i].record.status == ST_SUCCESS ? int'(jobs[i].record.out_size) : PAGE_4K);
      library_total += 64'(library_size[i] > 0 && library_size[i] < PAGE_4K ? library_size[i] :
                                                                              PAGE_4K);
    end
    ratio = real'(engine_total) / real'(library_total);
    figure($sformatf("%0d pages, %0d pattern pages left out: byte mode %0d bytes, library %0d bytes, ratio %0.4f (target at most 1.08)",
                     pages, patterns, engine_total, library_total, ratio));
    if (ratio > 1.08) begin
      tb_report::error($sformatf("byte mode is %0.1f%% larger than the library", 100.0 * (ratio - 1.0)));
    end
  endtask
endclass
