class test_lane_mix extends test_lane_base;
  function new(tb_env env);
    super.new(env, "lane_mix");
  endfunction

  virtual task run();
    tb_job jobs[$];
    int unsigned earlier[16];
    longint unsigned start;
    int count;

    if (!$value$plusargs("PAGES=%d", count)) begin
      count = 64;
    end
    bring_up();
    // one latency and beats interleaved across IDs, so that the lanes' last
    // beats fall close together
    env.set_latency(80, 80);
    env.port[0].interleave_max = 1;
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 3, 3);
    end
    earlier = env.sb.by_status;

    start = env.host[0].cycle();
    for (int wave = 0; wave < count / 8; wave++) begin
      tb_job batch[$];
      tiny_pages = wave % 2 == 0;
      add_mixed(batch, 8);
      run_wave(batch, 4, 200_000);
      tiny_pages = 0;
      jobs = {jobs, batch};
    end
    env.mem.clear_errors();

    check_destinations();
    report_ends("mixed endings", 1);
    figure($sformatf(
           "%0d jobs in %0d cycles, %0d write holds; success %0d, pattern %0d, incompressible %0d, rd %0d, wr %0d",
           jobs.size(),
           env.host[0].cycle() - start,
           holds,
           env.sb.by_status[ST_SUCCESS] - earlier[ST_SUCCESS],
           env.sb.by_status[ST_PATTERN] - earlier[ST_PATTERN],
           env.sb.by_status[ST_INCOMPRESSIBLE] - earlier[ST_INCOMPRESSIBLE],
           env.sb.by_status[ST_RD_ERR] - earlier[ST_RD_ERR],
           env.sb.by_status[ST_WR_ERR] - earlier[ST_WR_ERR]
           ));
    require_statuses('{ST_SUCCESS, ST_PATTERN, ST_INCOMPRESSIBLE, ST_RD_ERR, ST_WR_ERR}, earlier);
    env.host[0].check_reg(REG_LANE_STATUS, 0, 32'hFF);
  endtask
endclass
