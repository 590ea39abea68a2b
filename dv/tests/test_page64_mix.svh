class test_page64_mix extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_mix");
  endfunction

  // Page sizes cycle 4 KB, 64 KB, 16 KB, 4 KB, 64 KB and so on, so that a
  // lane meets each size after each other size. Compression modes and verify
  // alternate, and every third job is the decompression of the model's
  // stream or, for every other one, the lz4 library's.
  function void build(int first, int count);
    int sizes[5] = '{PAGE_4K, PAGE_64K, PAGE_16K, PAGE_4K, PAGE_64K};
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    int size;
    for (int i = first; i < first + count; i++) begin
      size = sizes[i % 5];
      void'(corpus_page(200 + i, size, page));
      if (i % 3 == 2) begin
        if (i % 2 == 0) begin
          void'(tb_ref::compress(page, 0, bound_of(size), stream));
        end else if (tb_ref::lz4_compress(page, stream) <= 0) begin
          continue;
        end
        if (stream.size() > bound_of(size)) begin
          continue;
        end
        job = decompress_job(0, stream, page, size, i % 4 != 1);
        job.label = $sformatf("%s %0d KB %s stream", name, size / 1024,
                              i % 2 == 0 ? "model" : "library");
      end else begin
        job = new_compress(0, page, i % 2, -1, (i / 2) % 2);
        job.label = $sformatf("%s %0d KB %s mode%s", name, size / 1024,
                              i % 2 ? "word" : "byte", (i / 2) % 2 ? " verify" : "");
      end
      jobs.push_back(job);
    end
  endfunction

  // counts of finished jobs by size and kind, for the figure
  function string summary();
    int counts[string];
    string text;
    foreach (jobs[i]) begin
      string key;
      key = $sformatf("%0dK %s%s", jobs[i].page_size() / 1024,
                      jobs[i].compress() ? "compress" : "decompress",
                      jobs[i].desc.verify ? "+verify" : "");
      if (jobs[i].done) begin
        counts[key]++;
      end
    end
    foreach (counts[key]) begin
      text = {text, $sformatf(" %s:%0d", key, counts[key])};
    end
    return text;
  endfunction

  virtual task run();
    bit [31:0] lanes;
    int first;

    watchdog_limit = 8_000_000;
    bring_up();
    env.set_latency(20, 200);
    env.set_backpressure(70, 70);

    // one limit for every job that covers a 64 KB verify behind a 64 KB decompression
    env.host[0].write_reg(REG_WDOG_LIMIT, 32'd524288 + 32'd262144);
    for (int q = 0; q < 3; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end

    // compression lane 0 and decompression lane 4 alone, so that one lane of
    // each kind takes every size in turn
    env.host[0].write_reg(REG_LANE_CTRL, 32'hEE);
    repeat (50) @(negedge env.ctl[0].clk);
    env.host[0].check_reg(REG_LANE_STATUS, 32'hEE00, 32'hFF00);
    build(0, 15);
    run_jobs(0, jobs, 3, 4_000_000);

    // every lane
    env.host[0].write_reg(REG_LANE_CTRL, 32'h00);
    repeat (50) @(negedge env.ctl[0].clk);
    env.host[0].read_reg(REG_LANE_STATUS, lanes);
    if (lanes[15:8] != 0) begin
      tb_report::error($sformatf("LANE_STATUS 0x%04h after every lane returned", lanes[15:0]));
    end
    first = jobs.size();
    build(15, 20);
    run_jobs(0, jobs[first:$], 3, 4_000_000);
    check_done();
    figure($sformatf("%0d jobs:%s", jobs.size(), summary()));
  endtask
endclass
