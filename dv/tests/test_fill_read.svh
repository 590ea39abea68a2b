class test_fill_read extends test_fill_base;
  localparam int DECOMP_QUEUES = 2;

  int errors_injected;
  bit decomp_on;
  int decomp_running;

  function new(tb_env env);
    super.new(env, "fill_read");
  endfunction

  // decompressions keep read data of other IDs between the compression beats
  task feed_decompress(int q);
    byte unsigned page[];
    byte unsigned stream[];
    int kind;
    tb_job job;
    decomp_running++;
    while (decomp_on) begin
      kind = corpus_page(corpus_next, PAGE_4K, page);
      corpus_next++;
      if (kind == CORPUS_ZERO || kind == CORPUS_SAME_FILLED) begin
        continue;
      end
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      job = new_decompress(0, stream, page, 0);
      job.label = {name, " decompression"};
      env.host[0].post(q, job);
      env.host[0].ring(q);
      @(negedge env.ctl[0].clk);
    end
    decomp_running--;
  endtask

  // SLVERR or DECERR on one beat of one source burst
  function void inject(tb_job job, int burst, int beat, int resp);
    longint unsigned addr;
    addr = 64'(job.desc.src_addr) + 64'(BURST_BYTES * burst + BEAT_BYTES * beat);
    void'(env.mem.add_error(0, 0, addr, addr + 64'(BEAT_BYTES), resp));
    job.override_status = 1;
    job.forced_status = ST_RD_ERR;
    job.forced_detail = resp;
    job.label = $sformatf("%s, %s on beat %0d of burst %0d", job.label,
                          resp == 2 ? string'("SLVERR") : string'("DECERR"), beat, burst);
    errors_injected++;
  endfunction

  // one lane: the failing 4 KB page is the older or the younger of the two
  // the lane holds, and the other one must come out right
  task pair_case(bit older_fails, int burst, int beat, int resp, bit word_mode);
    tb_job jobs[$];
    jobs.push_back(page_job(0, 0, word_mode, "4 KB older"));
    jobs.push_back(page_job(0, 0, !word_mode, "4 KB younger"));
    jobs.push_back(page_job(0, 0, word_mode, "4 KB next"));
    inject(jobs[older_fails ? 0 : 1], burst, beat, resp);
    foreach (jobs[i]) begin
      env.host[0].post(BIG_QUEUE, jobs[i]);
    end
    env.host[0].ring(BIG_QUEUE);
    wait_jobs(jobs, 200_000);
    env.mem.clear_errors();
  endtask

  // one lane: a 4 KB page before a 16 KB page and two after it; victim 1
  // fails the 16 KB page, victim 0 the page it waits for
  task big_case(int victim, int burst, int beat, int resp, bit word_mode);
    tb_job jobs[$];
    jobs.push_back(page_job(0, 0, word_mode, "4 KB before"));
    jobs.push_back(page_job(0, 1, word_mode, "16 KB"));
    jobs.push_back(page_job(0, 0, !word_mode, "4 KB after"));
    jobs.push_back(page_job(0, 0, word_mode, "4 KB after"));
    inject(jobs[victim], burst, beat, resp);
    foreach (jobs[i]) begin
      env.host[0].post(BIG_QUEUE, jobs[i]);
    end
    env.host[0].ring(BIG_QUEUE);
    wait_jobs(jobs, 300_000);
    env.mem.clear_errors();
  endtask

  // every lane: errors on the first, a middle or the last beat of a random
  // burst of some pages among clean ones
  task spread_case(int count);
    tb_job jobs[$];
    tb_job job;
    int beats[3] = '{0, 4, 7};
    int q;
    for (int i = 0; i < count; i++) begin
      job = page_job(0, i % 4 == 1, $urandom_range(1, 0), size_text(i % 4 == 1));
      if (i % 3 == 0) begin
        inject(job, $urandom_range(job.page_size() / BURST_BYTES - 1, 0), beats[(i / 3) % 3],
               $urandom_range(3, 2));
      end
      jobs.push_back(job);
    end
    foreach (jobs[i]) begin
      q = i % 2 == 0 ? BIG_QUEUE : OTHER_BIG_QUEUE;
      env.host[0].post(q, jobs[i]);
      env.host[0].ring(q);
    end
    wait_jobs(jobs, 600_000);
    env.mem.clear_errors();
  endtask

  virtual task run();
    set_up(30, 180);
    env.set_backpressure(85, 60);
    env.port[0].interleave_max = 1;
    for (int q = 0; q < DECOMP_QUEUES; q++) begin
      env.host[0].setup_queue(q, 2, 2);
    end
    env.host[0].setup_queue(BIG_QUEUE, 3, 3);
    env.host[0].setup_queue(OTHER_BIG_QUEUE, 3, 3);
    decomp_on = 1;
    for (int q = 0; q < DECOMP_QUEUES; q++) begin
      fork
        automatic int k = q;
        feed_decompress(k);
      join_none
    end

    // compression on lane 0 alone
    env.host[0].write_reg(REG_LANE_CTRL, 32'h0E);
    pair_case(0, 0, 0, 2, 0);
    pair_case(1, 7, 4, 3, 1);
    pair_case(0, 15, 7, 3, 0);
    pair_case(1, 15, 7, 2, 1);
    pair_case(1, 0, 0, 3, 0);
    pair_case(0, 8, 3, 2, 1);
    big_case(1, 0, 0, 2, 0);
    big_case(1, 31, 4, 3, 1);
    big_case(1, 63, 7, 2, 0);
    big_case(1, 0, 7, 3, 1);
    big_case(0, 6, 4, 3, 0);

    // beats back to back from a memory that answers in 1 to 4 cycles
    env.set_latency(1, 4);
    env.set_backpressure(100, 100);
    pair_case(0, 5, 4, 2, 1);
    big_case(1, 40, 0, 3, 0);
    env.set_latency(30, 180);
    env.set_backpressure(85, 60);

    // every compression lane
    env.host[0].write_reg(REG_LANE_CTRL, 0);
    spread_case(16);

    decomp_on = 0;
    while (decomp_running > 0) begin
      @(negedge env.ctl[0].clk);
    end
    env.host[0].wait_done(200_000);
    finish();
    if (watch.errors_seen < errors_injected) begin
      tb_report::error($sformatf("%0d error beats returned, %0d injected", watch.errors_seen,
                                 errors_injected));
    end
  endtask
endclass
