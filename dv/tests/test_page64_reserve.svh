class test_page64_reserve extends test_page64_base;
  localparam int BIG_QUEUE = 0;
  localparam int HEAD_QUEUE = 4;
  localparam int BACKGROUND_QUEUES = 3;
  // The reserved lane holds at most two 4 KB jobs, each about a sixteenth of
  // the 64 KB job's 16,400 cycles in byte mode, so the 16 KB page must start
  // within a quarter of that job's least time (16,384 cycles at 4 bytes a cycle).
  localparam int START_LIMIT = 4_096;

  bit background_on;
  int background_running;

  function new(tb_env env);
    super.new(env, "page64_reserve");
  endfunction

  // 4 KB byte-mode pages, so that the lanes keep turning over
  task feed_background(int q);
    tb_job job;
    background_running++;
    while (background_on) begin
      job = small_compress(0, 0);
      job.label = {name, " background"};
      env.host[0].post(q, job);
      env.host[0].ring(q);
      @(negedge env.ctl[0].clk);
    end
    background_running--;
  endtask

  task start_background();
    background_on = 1;
    for (int q = 1; q <= BACKGROUND_QUEUES; q++) begin
      fork
        automatic int k = q;
        feed_background(k);
      join_none
    end
  endtask

  task stop_background();
    background_on = 0;
    while (background_running > 0) begin
      @(negedge env.ctl[0].clk);
    end
  endtask

  // The 64 KB page starts alone on the lane given, 4 KB jobs fill the others,
  // and a 16 KB page then heads a queue of its own.
  task run_round(int big_lane);
    byte unsigned page[];
    tb_job big;
    tb_job head;
    page64_track big_track;
    page64_track head_track;
    longint unsigned accepted;
    longint unsigned slot;
    bit reached;
    bit [3:0] others;

    big_page(page);
    big = compress_job(0, page, 0);
    big.label = $sformatf("%s, 64 KB page on lane %0d", name, big_lane);
    big_track = watch.add(0, big);
    only_lane(0, big_lane);
    env.host[0].submit(BIG_QUEUE, big);
    wait_progress(big_track, 0, 1, 20_000, reached);
    if (big_track.read_id != big_lane + 1) begin
      tb_report::error($sformatf("%s: read on id %0d", big.label, big_track.read_id));
    end
    only_lane(0, -1);

    others = 4'hF & ~(4'd1 << big_lane);
    start_background();
    wait_lanes(0, 8'(others), 20_000);
    repeat (1_500) @(negedge env.ctl[0].clk);
    if (big.done) begin
      tb_report::error($sformatf("%s: ended before the 16 KB page was posted", big.label));
    end

    page = new[PAGE_16K];
    void'(corpus_page(corpus_next, PAGE_16K, page));
    corpus_next++;
    head = compress_job(0, page, 0);
    head.label = $sformatf("%s, 16 KB head beside the 64 KB page on lane %0d", name, big_lane);
    head_track = watch.add(0, head);
    slot = env.host[0].sq_base[HEAD_QUEUE] + 64'(32 * env.host[0].sq_tail[HEAD_QUEUE]);
    env.host[0].submit(HEAD_QUEUE, head);
    wait_progress(head_track, 0, 1, 60_000, reached);
    accepted = watch.descriptor_returned(0, slot);
    stop_background();

    if (head_track.read_bursts == 0) begin
      tb_report::error($sformatf("%s: never started", head.label));
    end else begin
      if (head_track.read_id == big_track.read_id) begin
        tb_report::error($sformatf("%s: started on id %0d, the lane of the 64 KB page",
                                   head.label, head_track.read_id));
      end
      if (big.done && head_track.first_read >= big.done_cycle) begin
        tb_report::error($sformatf("%s: started at cycle %0d, after the 64 KB record at %0d",
                                   head.label, head_track.first_read, big.done_cycle));
      end
      if (accepted == 0 || head_track.first_read - accepted > 64'(START_LIMIT)) begin
        tb_report::error($sformatf("%s: first read %0d cycles after its descriptor returned, limit %0d",
                                   head.label, head_track.first_read - accepted, START_LIMIT));
      end
    end

    wait_job(big, 200_000);
    env.host[0].wait_done(200_000);
    figure($sformatf("64 KB page on lane %0d for %0d cycles from its first read; 16 KB page on id %0d started %0d cycles after its descriptor returned",
                     big_lane, big.done_cycle - big_track.first_read, head_track.read_id,
                     head_track.first_read - accepted));
  endtask

  virtual task run();
    watchdog_limit = 4_000_000;
    set_up(80, 80);
    env.host[0].setup_queue(BIG_QUEUE, 2, 2);
    for (int q = 1; q <= BACKGROUND_QUEUES; q++) begin
      env.host[0].setup_queue(q, 2, 2);
    end
    env.host[0].setup_queue(HEAD_QUEUE, 2, 2);
    run_round(0);
  endtask
endclass
