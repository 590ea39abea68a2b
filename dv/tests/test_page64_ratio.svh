class test_page64_ratio extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_ratio");
  endfunction

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    longint unsigned engine_total;
    longint unsigned library_total;
    int library_size[$];
    int pages;
    int patterns;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 16;
    end
    watchdog_limit = 8_000_000;
    bring_up();
    env.set_latency(80, 80);
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 6, 6);
    end
    for (int i = 0; i < pages; i++) begin
      void'(corpus_page(i, PAGE_64K, page));
      jobs.push_back(new_compress(0, page, 0));
      library_size.push_back(tb_ref::lz4_compress(page, stream));
    end
    run_jobs(0, jobs, 4, 8_000_000);
    check_done();

    // pattern pages left out, incompressible pages counted as the page size
    foreach (jobs[i]) begin
      if (!jobs[i].done || jobs[i].record.status == ST_PATTERN) begin
        patterns += jobs[i].done;
        continue;
      end
      engine_total += 64'(jobs[i].record.status == ST_SUCCESS ? record_size(jobs[i].record) :
                          PAGE_64K);
      library_total += 64'(library_size[i] > 0 && library_size[i] < PAGE_64K ? library_size[i] :
                           PAGE_64K);
    end
    figure($sformatf("%0d pages of 64 KB, %0d pattern pages left out: byte mode %0d bytes, library %0d bytes, ratio %0.4f",
                     pages, patterns, engine_total, library_total,
                     real'(engine_total) / real'(library_total)));
  endtask
endclass
