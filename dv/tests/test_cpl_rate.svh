class test_cpl_rate extends tb_test;
  localparam int TARGET_PER_1000 = 250;
  localparam int STREAM_JOBS = 96;
  localparam int BATCH = 24;
  localparam int ROUNDS = 4;
  localparam int QUIET_CYCLES = 400;

  tb_record_meter meter;
  byte unsigned zero[];
  byte unsigned short_stream[];

  function new(tb_env env);
    super.new(env, "cpl_rate");
  endfunction

  // zero pages and decompressions of the zero page's short stream
  function tb_job next_job(int i);
    if (i % 2 == 0) begin
      return new_compress(0, zero, i % 4 == 0);
    end
    return new_decompress(0, short_stream, zero, 0);
  endfunction

  // any read, or any write other than a record, still open
  function bit data_busy();
    tb_axi_port port;
    port = env.port[0];
    if (port.reads.size() > 0 || port.early_beats.size() > 0) begin
      return 1;
    end
    foreach (port.writes[i]) begin
      if (port.writes[i].id != 0) begin
        return 1;
      end
    end
    foreach (port.answers[i]) begin
      if (port.answers[i].id != 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task wait_accepted(int q, longint unsigned limit_cycles);
    bit [31:0] head;
    longint unsigned start;
    start = env.host[0].cycle();
    forever begin
      env.host[0].read_reg(queue_reg(q, Q_SQ_HEAD), head);
      if (int'(head[11:0]) == env.host[0].sq_tail[q]) begin
        break;
      end
      if (env.host[0].cycle() - start > limit_cycles) begin
        tb_report::error($sformatf(
                         "SQ_HEAD %0d never reached %0d", head[11:0], env.host[0].sq_tail[q]));
        break;
      end
    end
  endtask

  task wait_data_quiet(longint unsigned limit_cycles);
    int quiet;
    longint unsigned start;
    start = env.host[0].cycle();
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge env.ctl[0].clk);
      quiet = data_busy() ? 0 : quiet + 1;
      if (env.host[0].cycle() - start > limit_cycles) begin
        tb_report::error("data traffic never went quiet");
        break;
      end
    end
  endtask

  // record responses are held until every job of the batch is done, so the
  // whole batch waits for the writer when they are released
  task backlog_round(int round, ref int records, ref longint unsigned cycles);
    int target;
    int written_early;
    int late_reads;
    longint unsigned release_cycle;
    longint unsigned start;
    longint unsigned span;

    env.port[0].b_hold[0] = 1;
    target = meter.written[0] + BATCH;
    for (int i = 0; i < BATCH; i++) begin
      env.host[0].post(0, next_job(round + i));
    end
    env.host[0].ring(0);
    wait_accepted(0, 200_000);
    wait_data_quiet(200_000);

    written_early = meter.written[0];
    release_cycle = env.host[0].cycle();
    env.port[0].b_hold[0] = 0;
    start = release_cycle;
    while (meter.written[0] < target) begin
      @(negedge env.ctl[0].clk);
      if (env.port[0].reads.size() > 0) begin
        late_reads++;
      end
      if (env.host[0].cycle() - start > 100_000) begin
        tb_report::error($sformatf(
                         "round %0d: %0d of %0d records written",
                         round,
                         meter.written[0] - (target - BATCH),
                         BATCH
                         ));
        break;
      end
    end
    span = target > written_early ? meter.last_written[0] - release_cycle + 1 : 0;
    figure($sformatf(
           "round %0d: %0d records waiting at the release, written in %0d cycles",
           round,
           target - written_early,
           span
           ));
    if (late_reads > 0) begin
      tb_report::error($sformatf(
                       "round %0d: reads after the release, so not every job was done", round));
    end
    records += target - written_early;
    cycles += span;
    env.host[0].wait_done(100_000);
  endtask

  virtual task run();
    tb_job jobs[$];
    longint unsigned start;
    longint unsigned stream_cycles;
    longint unsigned backlog_cycles;
    int backlog_records;
    int rate;

    bring_up();
    env.set_latency(80, 80);
    env.host[0].setup_queue(0, 6, 6);
    meter = new(0, env.host[0]);
    env.port[0].listeners.push_back(meter);
    zero = new[PAGE_4K];
    void'(tb_ref::compress(zero, 0, PAGE_4K, short_stream));

    // a steady stream on one queue
    for (int i = 0; i < STREAM_JOBS; i++) begin
      jobs.push_back(next_job(i));
    end
    start = env.host[0].cycle();
    run_jobs(0, jobs, 1, 1_000_000);
    stream_cycles = env.host[0].cycle() - start;
    figure($sformatf(
           "stream: %0d jobs in %0d cycles, %0d completions per 1,000 cycles",
           STREAM_JOBS,
           stream_cycles,
           64'(STREAM_JOBS) * 1000 / stream_cycles
           ));

    // backlogs
    for (int round = 0; round < ROUNDS; round++) begin
      backlog_round(round, backlog_records, backlog_cycles);
    end
    rate = int'(64'(backlog_records) * 1000 / (backlog_cycles > 0 ? backlog_cycles : 1));
    figure($sformatf(
           "records written while records wait: %0d per 1,000 cycles (%0d in %0d cycles), largest burst %0d records; target %0d",
           rate,
           backlog_records,
           backlog_cycles,
           meter.largest_burst,
           TARGET_PER_1000
           ));
    if (rate < TARGET_PER_1000) begin
      tb_report::error($sformatf(
                       "the writer wrote %0d records per 1,000 cycles while records waited, below %0d",
                       rate,
                       TARGET_PER_1000
                       ));
    end
    if (meter.written[0] != meter.published[0]) begin
      tb_report::error(
          $sformatf("%0d records written but %0d published", meter.written[0], meter.published[0]));
    end
  endtask
endclass
