class test_irq extends tb_test;
  function new(tb_env env);
    super.new(env, "irq");
  endfunction

  virtual task run();
    byte unsigned page[];
    int counts[4] = '{4, 0, 3, 1};
    int times[4] = '{0, 600, 2000, 0};
    int raises;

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

    for (int q = 0; q < 4; q++) begin
      figure($sformatf("queue %0d count %0d time %0d: %0d interrupts, %0d hidden while pending",
                       q, counts[q], times[q], env.irq[0].raises[q], env.irq[0].hidden[q]));
      raises += env.irq[0].raises[q];
      if (env.irq[0].raises[q] == 0) begin
        tb_report::error($sformatf("queue %0d never raised its interrupt", q));
      end
    end
    for (int q = 4; q < NUM_QUEUES; q++) begin
      if (env.irq[0].raises[q] != 0) begin
        tb_report::error($sformatf("idle queue %0d raised its interrupt", q));
      end
    end
  endtask
endclass
