class test_fill_reset extends test_fill_stop;
  localparam int TRAFFIC_CORPUS = 5000;

  int feeding;

  function new(tb_env env);
    super.new(env);
    name = "fill_reset";
  endfunction

  task feed_list(int q, tb_job jobs[$]);
    feeding++;
    foreach (jobs[i]) begin
      if (env.host[0].halted) begin
        break;
      end
      env.host[0].post(q, jobs[i]);
      env.host[0].ring(q);
    end
    feeding--;
  endtask

  // the same pages and modes every round: 4 KB streams on the background
  // queues, two 16 KB pages and a 4 KB page on one queue, a 16 KB page on another
  task start_traffic(ref tb_job big);
    tb_job lists[5][$];
    corpus_next = TRAFFIC_CORPUS;
    for (int i = 0; i < 4; i++) begin
      for (int q = 0; q < BACKGROUND_QUEUES; q++) begin
        lists[q].push_back(page_job(0, 0, (i + q) % 2, "4 KB"));
      end
    end
    lists[BIG_QUEUE].push_back(page_job(0, 1, 0, "16 KB"));
    lists[BIG_QUEUE].push_back(page_job(0, 0, 1, "4 KB"));
    lists[BIG_QUEUE].push_back(page_job(0, 1, 1, "16 KB"));
    lists[OTHER_BIG_QUEUE].push_back(page_job(0, 1, 0, "16 KB"));
    big = lists[BIG_QUEUE][0];
    for (int q = 0; q < 5; q++) begin
      if (q == BIG_QUEUE) begin
        wait_all_lanes();
      end
      fork
        automatic int k = q;
        feed_list(k, lists[k]);
      join_none
      @(negedge env.ctl[0].clk);
    end
  endtask

  task bring_queues_up();
    env.host[0].enable_engine();
    set_up_queues();
  endtask

  task reset_at(point_e point, bit read_first);
    tb_job big;
    bit [31:0] data;
    bit error;
    bit reached;

    start_traffic(big);
    reach(point, big, reached);
    if (!reached) begin
      tb_report::error($sformatf("reset at %s: the point was passed", point_text(point)));
    end
    fork
      env.host[0].reset_pulse(3);
      if (read_first) begin
        env.apb[0].access_after_reset(0, REG_ID, '0, data, error);
      end else begin
        env.apb[0].access_after_reset(1, REG_WDOG_LIMIT, 32'h0000_0555, data, error);
      end
    join
    watch.forget(0);
    while (feeding > 0) begin
      @(negedge env.ctl[0].clk);
    end
    if (error || (read_first && data != 32'h544D_4345)) begin
      tb_report::error($sformatf("access in the first cycle after reset: PSLVERR %0d data 0x%08h",
                                 error, data));
    end
    if (!read_first) begin
      env.host[0].check_reg(REG_WDOG_LIMIT, 32'h0000_0555);
      env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    end
    env.host[0].check_reg(REG_CTRL, 0);
    env.host[0].check_reg(REG_STATUS, 32'h3);
    env.host[0].check_reg(REG_LANE_STATUS, 0);
    env.host[0].check_reg(queue_reg(BIG_QUEUE, Q_STATUS), 0);
    env.host[0].check_reg(queue_reg(BIG_QUEUE, Q_SQ_HEAD), 0);
    env.host[0].check_reg(queue_reg(BIG_QUEUE, Q_CQ_TAIL), 32'h1_0000);
    env.mem.clear_regions(0);
    figure($sformatf("reset at %s, %s in the first cycle after it", point_text(point),
                     read_first ? string'("ID read") : string'("WDOG_LIMIT write")));

    // the same traffic runs to the end
    bring_queues_up();
    start_traffic(big);
    while (feeding > 0) begin
      @(negedge env.ctl[0].clk);
    end
    env.host[0].wait_done(400_000);
  endtask

  virtual task run();
    set_up(100, 220);
    env.set_backpressure(90, 80);
    env.port[0].interleave_max = 1;
    set_up_queues();
    reset_at(AT_WAIT, 1);
    reset_at(AT_START, 0);
    reset_at(AT_MIDDLE, 1);
    finish();
  endtask
endclass
