class test_page64_wdog extends test_page64_base;
  localparam int HELD_QUEUE = 0;
  localparam int VERIFY_QUEUE = 1;
  localparam int LATER_QUEUE = 2;
  localparam int LATENCY = 80;
  // the limit that covers 64 KB jobs, and the memory wait of the verified
  // job's passes taken as 16 round trips
  localparam int WDOG_BASE = 524_288;
  localparam int MEMORY_WAIT = 16 * LATENCY;

  function new(tb_env env);
    super.new(env, "page64_wdog");
  endfunction

  function tb_job big_decompression(bit word_mode, string label);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    big_page(page);
    void'(tb_ref::compress(page, word_mode, PAGE_64K, stream));
    job = decompress_job(0, stream, page);
    job.label = $sformatf("%s, %s", name, label);
    void'(watch.add(0, job));
    return job;
  endfunction

  virtual task run();
    tb_job held[$];
    tb_job later[$];
    tb_job verified;
    page64_track verify_track;
    page64_track later_track;
    longint unsigned written;
    longint unsigned first_free;

    watchdog_limit = 4_000_000;
    set_up(LATENCY, LATENCY);
    env.host[0].write_reg(REG_WDOG_LIMIT, WDOG_BASE + MEMORY_WAIT);
    env.host[0].setup_queue(HELD_QUEUE, 3, 3);
    env.host[0].setup_queue(VERIFY_QUEUE, 2, 2);
    env.host[0].setup_queue(LATER_QUEUE, 2, 2);

    // every decompression lane takes a 64 KB page
    for (int i = 0; i < NUM_DLANES; i++) begin
      held.push_back(big_decompression(bit'(i % 2), "64 KB decompression holding a lane"));
      env.host[0].post(HELD_QUEUE, held[i]);
    end
    env.host[0].ring(HELD_QUEUE);
    wait_lanes(0, 8'hF0, 20_000);

    // a 4 KB verified compression, then more 64 KB pages that it must pass
    verified = small_compress(0, 0);
    verified.desc.verify = 1;
    verified.label = $sformatf("%s, 4 KB verify behind 64 KB decompressions", name);
    verify_track = watch.add(0, verified);
    env.host[0].submit(VERIFY_QUEUE, verified);
    repeat (200) @(negedge env.ctl[0].clk);
    for (int i = 0; i < 2; i++) begin
      later.push_back(big_decompression(1, "64 KB decompression posted after the verify"));
      env.host[0].post(LATER_QUEUE, later[i]);
    end
    env.host[0].ring(LATER_QUEUE);
    env.host[0].wait_done(1_000_000);

    // the verify pass waited for a lane and took the first one that freed
    written = verify_track.last_answer;
    first_free = '1;
    foreach (held[i]) begin
      if (held[i].done_cycle < first_free) begin
        first_free = held[i].done_cycle;
      end
    end
    if (verify_track.verify_bursts == 0) begin
      tb_report::error($sformatf("%s: no read of the verify pass", verified.label));
    end else begin
      if (verify_track.first_verify_read < written + 64'(1_000)) begin
        tb_report::error($sformatf("%s: verify read %0d cycles after the last write response of its output, so it did not wait",
                                   verified.label, verify_track.first_verify_read - written));
      end
      foreach (later[i]) begin
        later_track = watch.of_job(later[i]);
        if (later_track.read_bursts == 0) begin
          tb_report::error($sformatf("%s: later decompression %0d never read its stream",
                                     verified.label, i));
        end else if (later_track.first_read < verify_track.first_verify_read) begin
          tb_report::error($sformatf("%s: later decompression %0d read at cycle %0d, before the verify pass at %0d",
                                     verified.label, i, later_track.first_read,
                                     verify_track.first_verify_read));
        end
      end
    end
    figure($sformatf("WDOG_LIMIT %0d: the verified job took %0d cycles from its doorbell to its record, its verify pass started %0d cycles after the last write response of its output, and the first held decompression's record came %0d cycles after that response",
                     WDOG_BASE + MEMORY_WAIT, verified.done_cycle - verified.doorbell_cycle,
                     verify_track.first_verify_read - written, first_free - written));
  endtask
endclass
