class test_irq_pending extends tb_test;
  localparam int QUEUE = 0;
  localparam int OTHER = 1;

  bit watching;
  int drops;

  function new(tb_env env);
    super.new(env, "irq_pending");
  endfunction

  // counts falls of the held interrupt line while software has not cleared it
  task watch();
    bit previous;
    previous = env.ctl[0].irq[QUEUE];
    while (watching) begin
      @(negedge env.ctl[0].clk);
      #(SAMPLE_DELAY);
      if (previous && env.ctl[0].irq[QUEUE] !== 1'b1) begin
        drops++;
      end
      previous = env.ctl[0].irq[QUEUE] === 1'b1;
    end
  endtask

  task expect_pending(bit level, string when);
    bit [31:0] value;
    if (env.ctl[0].irq[QUEUE] !== level) begin
      tb_report::error(
          $sformatf("%s: o_irq[%0d] is %b, expected %b", when, QUEUE, env.ctl[0].irq[QUEUE], level
          ));
    end
    env.host[0].read_reg(queue_reg(QUEUE, Q_IRQ_STATUS), value);
    if (value[0] != level) begin
      tb_report::error($sformatf("%s: IRQ_STATUS of queue %0d reads 0x%08h", when, QUEUE, value));
    end
    env.host[0].read_reg(REG_IRQ_STATUS, value);
    if (value[QUEUE] != level || value[OTHER] != 1'b0) begin
      tb_report::error($sformatf("%s: global IRQ_STATUS reads 0x%08h", when, value));
    end
  endtask

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    int hidden_before;

    bring_up();
    env.set_latency(20, 60);
    env.irq[0].configure(QUEUE, 1, 0);
    env.host[0].setup_queue(QUEUE, 3, 3, 1, 1, 0);
    env.irq[0].configure(OTHER, 0, 0);
    env.host[0].setup_queue(OTHER, 3, 3);
    void'(corpus_of_kind(CORPUS_STACK, PAGE_4K, page));

    // software leaves the first interrupt pending; the sink must not clear it
    env.irq[0].clearing[QUEUE] = 1;
    env.host[0].submit(QUEUE, new_compress(0, page, 0));
    env.host[0].wait_done(200_000);
    repeat (40) @(negedge env.ctl[0].clk);
    expect_pending(1, "after the first record");

    // more records raise the interrupt again while it is pending
    watching = 1;
    fork
      watch();
    join_none
    hidden_before = env.irq[0].hidden[QUEUE];
    for (int i = 0; i < 5; i++) begin
      jobs.push_back(new_compress(0, page, i % 2));
    end
    for (int i = 0; i < 3; i++) begin
      jobs.push_back(new_compress(0, page, 0));
    end
    foreach (jobs[i]) begin
      env.host[0].post(i < 5 ? QUEUE : OTHER, jobs[i]);
    end
    env.host[0].ring(QUEUE);
    env.host[0].ring(OTHER);
    env.host[0].wait_done(500_000);
    repeat (40) @(negedge env.ctl[0].clk);
    expect_pending(1, "after five more records");
    if (env.irq[0].hidden[QUEUE] - hidden_before != 5) begin
      tb_report::error(
          $sformatf("%0d raises while pending, expected 5", env.irq[0].hidden[QUEUE] - hidden_before
          ));
    end

    // a write of 0 keeps it, a write of 1 clears it
    env.host[0].write_reg(queue_reg(QUEUE, Q_IRQ_STATUS), 32'h0);
    repeat (4) @(negedge env.ctl[0].clk);
    expect_pending(1, "after writing 0");
    watching = 0;
    repeat (2) @(negedge env.ctl[0].clk);
    if (drops != 0) begin
      tb_report::error($sformatf("o_irq[%0d] fell %0d times while pending", QUEUE, drops));
    end
    env.host[0].write_reg(queue_reg(QUEUE, Q_IRQ_STATUS), 32'h1);
    repeat (4) @(negedge env.ctl[0].clk);
    expect_pending(0, "after writing 1");

    // the sink clears again, and every record raises once more
    env.irq[0].clearing[QUEUE] = 0;
    jobs.delete();
    for (int i = 0; i < 4; i++) begin
      jobs.push_back(new_compress(0, page, 1));
    end
    run_jobs(0, jobs, 1, 500_000);
    repeat (200) @(negedge env.ctl[0].clk);
    expect_pending(0, "after the sink cleared every raise");
    figure($sformatf(
           "%0d raises seen, %0d while pending", env.irq[0].raises[QUEUE], env.irq[0].hidden[QUEUE]
           ));
  endtask
endclass
