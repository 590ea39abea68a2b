class test_lz4_decomp extends tb_test;
  function new(tb_env env);
    super.new(env, "lz4_decomp");
  endfunction

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    int pages;
    bit big;
    if (!$value$plusargs("PAGES=%d", pages)) begin
      pages = 48;
    end
    bring_up();
    env.set_latency(20, 200);
    env.set_backpressure(70, 70);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end

    // the library's streams, with and without the stream CRC
    for (int i = 0; i < pages; i++) begin
      big = i % 8 == 3;
      void'(corpus_page(1000 + i, big ? PAGE_16K : PAGE_4K, page));
      if (tb_ref::lz4_compress(page, stream) <= 0) begin
        tb_report::error($sformatf("the lz4 library did not compress page %0d", i));
        continue;
      end
      jobs.push_back(new_decompress(0, stream, page, big, i % 3 != 0));
    end
    run_jobs(0, jobs, 2, 4_000_000);
    foreach (jobs[i]) begin
      if (jobs[i].done && jobs[i].record.status != ST_SUCCESS) begin
        tb_report::error($sformatf("%s: library stream did not decode", jobs[i].describe()));
      end
    end
  endtask
endclass
