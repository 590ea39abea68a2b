class test_lanes extends tb_test;
  bit stop_watch;

  function new(tb_env env);
    super.new(env, "lanes");
  endfunction

  // only the lanes left in service may ever hold a job
  task watch_lanes(bit [7:0] allowed);
    bit [31:0] lanes;
    while (!stop_watch) begin
      env.host[0].read_reg(REG_LANE_STATUS, lanes);
      if ((lanes[7:0] & ~allowed) != 0) begin
        tb_report::error($sformatf("LANE_STATUS 0x%04h: a lane out of service holds a job",
                                   lanes[15:0]));
      end
      repeat (16) @(negedge env.ctl[0].clk);
    end
  endtask

  task run_batch(int first);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job jobs[$];
    for (int i = 0; i < 12; i++) begin
      void'(corpus_page(first + i, PAGE_4K, page));
      if (i % 2 == 1) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        jobs.push_back(new_decompress(0, stream, page, 0));
      end else begin
        jobs.push_back(new_compress(0, page, int'(i % 4 == 0)));
      end
    end
    run_jobs(0, jobs, 2, 1_000_000);
  endtask

  virtual task run();
    bit [31:0] lanes;

    bring_up();
    env.set_latency(40, 120);
    env.host[0].setup_queue(0, 4, 4);
    env.host[0].setup_queue(1, 4, 4);

    // compression lanes 1 to 3 and decompression lanes 5 to 7 out of service
    env.host[0].write_reg(REG_LANE_CTRL, 32'hEE);
    env.host[0].check_reg(REG_LANE_CTRL, 32'hEE, 32'hFF);
    repeat (50) @(negedge env.ctl[0].clk);
    env.host[0].check_reg(REG_LANE_STATUS, 32'hEE00, 32'hFFFF);
    stop_watch = 0;
    fork
      watch_lanes(8'h11);
    join_none
    run_batch(0);
    stop_watch = 1;

    // the lanes return to service
    env.host[0].write_reg(REG_LANE_CTRL, 32'h00);
    repeat (50) @(negedge env.ctl[0].clk);
    env.host[0].read_reg(REG_LANE_STATUS, lanes);
    if (lanes[15:8] != 0) begin
      tb_report::error($sformatf("LANE_STATUS 0x%04h after every lane returned", lanes[15:0]));
    end
    run_batch(100);
  endtask
endclass
