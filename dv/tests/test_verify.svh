class test_verify extends tb_test;
  function new(tb_env env);
    super.new(env, "verify");
  endfunction

  virtual task run();
    tb_job jobs[$];
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];
    longint unsigned base;

    bring_up();
    env.set_latency(40, 120);
    env.host[0].setup_queue(0, 4, 4);
    env.host[0].setup_queue(1, 4, 4);

    // verified pages beside plain decompressions that compete for the lanes
    for (int i = 0; i < 16; i++) begin
      void'(corpus_page(300 + i, PAGE_4K, page));
      jobs.push_back(new_compress(0, page, i % 2, -1, 1));
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() <= BOUND_4K) begin
        jobs.push_back(new_decompress(0, stream, page, 0));
      end
    end
    run_jobs(0, jobs, 2, 1_000_000);

    // the read-back fails on its first beat, so the job ends RD_ERR with the
    // address of the verify pass's first burst
    void'(corpus_of_kind(CORPUS_STRUCTURE, PAGE_4K, page));
    job = new_compress(0, page, 0, -1, 1);
    base = 64'(job.desc.dst_addr);
    void'(env.mem.add_error(0, 0, base, base + 64'h20, 2));
    job.override_status = 1;
    job.forced_status = ST_RD_ERR;
    job.forced_detail = 2;
    job.forced_fault_addr = base & ~64'h1F;
    env.host[0].submit(0, job);
    env.host[0].wait_done(200_000);
    env.mem.clear_errors();
  endtask
endclass
