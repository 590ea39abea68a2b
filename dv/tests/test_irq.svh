class test_irq extends tb_test;
  localparam int HELD_JOBS = 6;
  localparam int HELD_TIME = 2;
  localparam int HELD_OPENS = 4;
  localparam int HELD_CLOSES = 5;
  localparam int SPACED_TIME = 40;
  localparam int SPACED_OPENS = 6;
  localparam int SPACED_CLOSES = 7;

  function new(tb_env env);
    super.new(env, "irq");
  endfunction

  // Records held behind their responses are published one a cycle on release,
  // so with IRQ_TIME 2 the third record lands in the cycle of the time raise.
  task held_records(int q, int count);
    byte unsigned zero[];
    zero = new[PAGE_4K];
    env.irq[0].configure(q, count, HELD_TIME);
    env.host[0].setup_queue(q, 4, 4, 1, count, HELD_TIME);
    env.port[0].b_hold[0] = 1;
    for (int i = 0; i < HELD_JOBS; i++) begin
      env.host[0].post(q, new_compress(0, zero, 0));
    end
    env.host[0].ring(q);
    repeat (4000) @(negedge env.ctl[0].clk);
    env.port[0].b_hold[0] = 0;
    env.host[0].wait_done(100_000);
    repeat (200) @(negedge env.ctl[0].clk);
  endtask

  // Lets exactly one held record response through. The hold is changed between
  // the port's drive and its sample, so the next drive sees it.
  task release_one();
    #(SAMPLE_DELAY / 2.0);
    env.port[0].b_hold[0] = 0;
    @(negedge env.ctl[0].clk);
    #(SAMPLE_DELAY / 2.0);
    env.port[0].b_hold[0] = 1;
  endtask

  // Two records published exactly IRQ_TIME cycles apart, so the second falls in
  // the cycle of the time raise. It opens an interval that raises again
  // IRQ_TIME later, unless it also reaches IRQ_COUNT (2) and closes the first.
  task spaced_records(int q, int count);
    byte unsigned zero[];
    int expected;
    zero = new[PAGE_4K];
    expected = count == 2 ? 1 : 2;
    env.irq[0].configure(q, count, SPACED_TIME);
    env.host[0].setup_queue(q, 4, 4, 1, count, SPACED_TIME);
    env.port[0].b_hold[0] = 1;
    for (int i = 0; i < 2; i++) begin
      env.host[0].post(q, new_compress(0, zero, 0));
      env.host[0].ring(q);
      repeat (2000) @(negedge env.ctl[0].clk);
    end
    release_one();
    repeat (SPACED_TIME - 1) @(negedge env.ctl[0].clk);
    release_one();
    repeat (3 * SPACED_TIME) @(negedge env.ctl[0].clk);
    env.port[0].b_hold[0] = 0;
    env.host[0].wait_done(100_000);
    repeat (200) @(negedge env.ctl[0].clk);
    if (env.irq[0].raises[q] != expected) begin
      tb_report::error($sformatf("queue %0d (count %0d, time %0d): %0d interrupts, expected %0d",
                                 q, count, SPACED_TIME, env.irq[0].raises[q], expected));
    end
  endtask

  virtual task run();
    byte unsigned page[];
    int counts[4] = '{4, 0, 3, 1};
    int times[4] = '{0, 600, 2000, 0};
    int raises;
    int opens;
    int closes;

    bring_up();
    for (int q = 0; q < 4; q++) begin
      env.irq[0].configure(q, counts[q], times[q]);
      env.host[0].setup_queue(q, 4, 4, 1, counts[q], times[q]);
    end
    void'(corpus_of_kind(CORPUS_STRING, PAGE_4K, page));

    // bursts and gaps, so both thresholds fire
    for (int round = 0; round < 6; round++) begin
      for (int q = 0; q < 4; q++) begin
        for (int i = 0; i < 1 + (round + q) % 5; i++) begin
          env.host[0].post(q, new_compress(0, page, round % 2));
        end
        env.host[0].ring(q);
      end
      repeat (500 + 700 * (round % 3)) @(negedge env.ctl[0].clk);
    end
    env.host[0].wait_done(500_000);
    repeat (3000) @(negedge env.ctl[0].clk);

    // a record in the cycle of a time raise, then one that also reaches the count
    held_records(HELD_OPENS, 0);
    held_records(HELD_CLOSES, 3);
    figure($sformatf("held records: %0d opened and %0d closed an interval at a time raise",
                     env.irq[0].time_opens, env.irq[0].time_closes));
    if (env.irq[0].time_opens == 0 || env.irq[0].time_closes == 0) begin
      tb_report::error("the held records did not meet a time raise as intended");
    end

    // the same two cases where the outcome shows after the first clear
    opens = env.irq[0].time_opens;
    closes = env.irq[0].time_closes;
    spaced_records(SPACED_OPENS, 0);
    spaced_records(SPACED_CLOSES, 2);
    if (env.irq[0].time_opens != opens + 1 || env.irq[0].time_closes != closes + 1) begin
      tb_report::error("the spaced records did not meet a time raise as intended");
    end
    figure($sformatf("spaced records: queue %0d %0d interrupts, queue %0d %0d interrupts",
                     SPACED_OPENS, env.irq[0].raises[SPACED_OPENS], SPACED_CLOSES,
                     env.irq[0].raises[SPACED_CLOSES]));

    for (int q = 0; q < 4; q++) begin
      figure($sformatf("queue %0d count %0d time %0d: %0d interrupts, %0d hidden while pending",
                       q, counts[q], times[q], env.irq[0].raises[q], env.irq[0].hidden[q]));
      raises += env.irq[0].raises[q];
      if (env.irq[0].raises[q] == 0) begin
        tb_report::error($sformatf("queue %0d never raised its interrupt", q));
      end
    end
    for (int q = SPACED_CLOSES + 1; q < NUM_QUEUES; q++) begin
      if (env.irq[0].raises[q] != 0) begin
        tb_report::error($sformatf("idle queue %0d raised its interrupt", q));
      end
    end
  endtask
endclass
