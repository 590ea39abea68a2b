class test_page64_latency extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_latency");
  endfunction

  virtual task run();
    record_clock clock;
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];
    int kind;
    int measured;
    longint unsigned start;
    longint unsigned latency;

    clock = new();
    env.port[0].listeners.push_back(clock);
    bring_up();
    env.set_latency(80, 80);
    env.host[0].setup_queue(0, 3, 3);
    env.host[0].poll_interval = 1;

    // the first page whose byte-mode stream is within 10% of 32 KB
    for (int index = 0; index < 200 && measured < 1; index++) begin
      kind = corpus_page(index, PAGE_64K, page);
      void'(tb_ref::compress(page, 0, PAGE_64K, stream));
      if (stream.size() < 29491 || stream.size() > 36045) begin
        continue;
      end
      job = decompress_job(0, stream, page, PAGE_64K);
      env.host[0].post(0, job);
      repeat (20) @(negedge env.ctl[0].clk);
      start = env.host[0].cycle();
      env.host[0].ring(0);
      env.host[0].wait_done(400_000);
      latency = clock.last_record_b - start;
      measured++;
      figure($sformatf("64 KB page %0d kind %0d, %0d bytes compressed: %0d cycles from the doorbell to the record's write response",
                       index, kind, stream.size(), latency));
    end
    if (measured == 0) begin
      tb_report::error("no 64 KB corpus page compresses to about half");
    end
    check_done();
  endtask
endclass
