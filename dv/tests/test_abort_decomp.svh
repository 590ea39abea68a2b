class test_abort_decomp extends test_abort;
  function new(tb_env env);
    super.new(env);
    name = "abort_decomp";
  endfunction

  task wait_decompression_lanes(int count);
    bit [31:0] lanes;
    for (int tries = 0; tries < 2000; tries++) begin
      env.host[0].read_reg(REG_LANE_STATUS, lanes);
      if ($countones(lanes[7:4]) >= count) begin
        return;
      end
    end
    tb_report::error($sformatf("never saw %0d decompression lanes busy (0x%02h)", count, lanes[7:0]
                     ));
  endtask

  virtual task run();
    tb_job jobs[$];
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];
    bit [31:0] status;
    bit big;

    bring_up();
    env.set_latency(300, 300);
    env.host[0].setup_queue(0, 4, 4);
    env.host[0].setup_queue(1, 4, 4);

    // decompressions and verified compressions that sit on their lanes
    for (int i = 0; i < 12; i++) begin
      big = i % 3 != 2;
      void'(corpus_page(200 + i, big ? PAGE_16K : PAGE_4K, page));
      if (i % 4 == 3) begin
        job = new_compress(0, page, 0, -1, 1);
      end else begin
        void'(tb_ref::compress(page, i % 2, big ? BOUND_16K : BOUND_4K, stream));
        if (stream.size() == 0) begin
          continue;
        end
        job = new_decompress(0, stream, page, big);
      end
      job.allow_aborted = 1;
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);

    // a decompression on another queue keeps its own result
    void'(corpus_page(240, PAGE_4K, page));
    void'(tb_ref::compress(page, 0, BOUND_4K, stream));
    env.host[0].submit(1, new_decompress(0, stream, page, 0));

    wait_decompression_lanes(3);
    env.host[0].write_reg(queue_reg(0, Q_CTRL), 32'h4);
    env.host[0].wait_queue_bits(0, QS_ABORT_DONE | QS_ENABLED | QS_BUSY, QS_ABORT_DONE, 200_000,
                                status);
    settle(0, jobs, 1);
    env.host[0].wait_done(200_000);

    // the queue comes back and runs normally
    env.set_latency(80, 80);
    env.host[0].stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].enable_queue(0);
    for (int i = 0; i < 6; i++) begin
      void'(corpus_page(260 + i, PAGE_4K, page));
      void'(tb_ref::compress(page, 1, BOUND_4K, stream));
      env.host[0].submit(0, new_decompress(0, stream, page, 0));
    end
    env.host[0].wait_done(200_000);
    env.host[0].check_reg(REG_LANE_STATUS, 0, 32'hFF);
  endtask
endclass
