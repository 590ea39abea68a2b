class test_write_depth extends tb_test;
  function new(tb_env env);
    super.new(env, "write_depth");
  endfunction

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    int kinds[4] = '{CORPUS_POINTER_ASCENDING, CORPUS_STACK, CORPUS_HEAP_MIX, CORPUS_STRING};

    // slow responses, so that every decompression lane fills its share of writes
    bring_up();
    env.set_latency(500, 700);
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 3, 3);
    end
    env.port[0].clear_stats();

    // 16 KB pages on every decompression lane at once, beside compressions
    for (int i = 0; i < 8; i++) begin
      void'(corpus_of_kind(kinds[i%4], PAGE_16K, page, 40 * i));
      void'(tb_ref::compress(page, i % 2, BOUND_16K, stream));
      if (stream.size() == 0) begin
        tb_report::error($sformatf("the model gave no stream for page %0d", i));
        continue;
      end
      jobs.push_back(new_decompress(0, stream, page, 1));
      if (i % 2 == 0) begin
        jobs.push_back(new_compress(0, page, 1));
      end
    end
    run_jobs(0, jobs, 4, 2_000_000);
    foreach (jobs[i]) begin
      if (!jobs[i].compress() && jobs[i].done && jobs[i].record.status != ST_SUCCESS) begin
        tb_report::error($sformatf("%s: status %0d", jobs[i].describe(), jobs[i].record.status));
      end
    end
    figure($sformatf(
           "at most %0d reads and %0d writes outstanding",
           env.port[0].rd_out_max,
           env.port[0].wr_out_max
           ));
  endtask
endclass
