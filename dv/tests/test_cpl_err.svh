class test_cpl_err extends tb_test;
  localparam int LOST = 5;

  tb_record_meter meter;
  byte unsigned zero[];

  function new(tb_env env);
    super.new(env, "cpl_err");
  endfunction

  task wait_written(int q, int count, longint unsigned limit_cycles);
    longint unsigned start;
    start = env.host[0].cycle();
    while (meter.written[q] < count) begin
      @(negedge env.ctl[0].clk);
      if (env.host[0].cycle() - start > limit_cycles) begin
        tb_report::error($sformatf(
                         "q %0d: %0d records written, expected %0d", q, meter.written[q], count));
        break;
      end
    end
  endtask

  task wait_head(int q, int head, longint unsigned limit_cycles);
    bit [31:0] value;
    longint unsigned start;
    start = env.host[0].cycle();
    forever begin
      env.host[0].read_reg(queue_reg(q, Q_SQ_HEAD), value);
      if (int'(value[11:0]) == head) begin
        break;
      end
      if (env.host[0].cycle() - start > limit_cycles) begin
        tb_report::error($sformatf("q %0d SQ_HEAD %0d never reached %0d", q, value[11:0], head));
        break;
      end
    end
  endtask

  // the host takes a record at its write response, a few cycles before CQ_TAIL
  // passes it and its interrupt rises, so wait for CQ_TAIL to reach the host's
  // head and then past the latest raise that the sink allows
  task wait_published(longint unsigned limit_cycles);
    bit [31:0] tail;
    longint unsigned start;
    start = env.host[0].cycle();
    for (int q = 0; q < 2; q++) begin
      forever begin
        env.host[0].read_reg(queue_reg(q, Q_CQ_TAIL), tail);
        if (int'(tail[11:0]) == env.host[0].cq_head[q]) begin
          break;
        end
        if (env.host[0].cycle() - start > limit_cycles) begin
          tb_report::error($sformatf("q %0d CQ_TAIL %0d never reached the host's head %0d", q,
                                     tail[11:0], env.host[0].cq_head[q]));
          break;
        end
        repeat (8) @(negedge env.ctl[0].clk);
      end
    end
    repeat (16) @(negedge env.ctl[0].clk);
  endtask

  // exactly one completion write error, for queue q, with the response
  task check_log(int q, int resp);
    bit [31:0] status;
    bit [31:0] entry;
    env.host[0].read_reg(REG_LOG_STATUS, status);
    if (status[4:0] != 5'd1 || status[8]) begin
      tb_report::error($sformatf("LOG_STATUS 0x%08h, expected one entry and no overflow", status));
    end
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[0].read_reg(REG_LOG_DATA, entry);
      env.host[0].write_reg(REG_LOG_POP, 0);
      if (i == 0 && (entry[3:0] != 4'd5 || int'(entry[11:8]) != q || int'(entry[31:24]) != resp
                     || entry[23:17] != '0)) begin
        tb_report::error(
            $sformatf("log entry 0x%08h, expected event 5, queue %0d, response %0d", entry, q, resp
            ));
      end
    end
    env.host[0].check_reg(REG_ERR_STATUS, 1);
    if (env.ctl[0].irq_err !== 1'b1) begin
      tb_report::error("o_irq_err low with a completion write error pending");
    end
    env.host[0].check_reg(REG_CNT_ECC_CORR, 0);
    env.host[0].check_reg(REG_CNT_PARITY, 0);
    env.host[0].write_reg(REG_ERR_STATUS, 1);
    env.host[0].check_reg(REG_ERR_STATUS, 0);
  endtask

  // a lost record carries its job's fields, its SQ index and the slot's phase
  function void check_lost(int slot, tb_job job, bit phase);
    cpl_t got;
    cpl_t want;
    got = env.host[0].slot_record(0, slot);
    want = job.expected;
    if (got.tag != job.desc.tag || int'(got.sq_index) != job.sq_index || got.phase != phase
        || got.status != want.status || got.detail != want.detail || got.out_size != want.out_size
        || got.page_crc != want.page_crc || got.stream_crc != want.stream_crc || got.rsvd != '0) begin
      tb_report::error($sformatf(
                       "slot %0d holds tag 0x%04h idx %0d phase %0d status %0d size %0d, expected the lost record of %s",
                       slot,
                       got.tag,
                       got.sq_index,
                       got.phase,
                       got.status,
                       got.out_size,
                       job.describe()
                       ));
    end
  endfunction

  // `extra` more records are published, then the record at the next slot fails
  // while the three after it are in flight and one job is still on its lane
  task scenario(int extra, int resp, bit other_queue);
    tb_host host;
    tb_job lost[$];
    tb_job job;
    tb_job bystander;
    byte unsigned big_page[];
    bit [31:0] status;
    longint unsigned addr;
    int slot;
    int first_lost;

    host = env.host[0];
    first_lost = meter.written[0] + extra;
    for (int i = 0; i < extra; i++) begin
      host.submit(0, new_compress(0, zero, 0));
    end
    host.wait_done(100_000);
    wait_written(0, first_lost, 10_000);

    addr = host.cq_base[0] + 64'(16 * first_lost);
    void'(env.mem.add_error(0, 1, addr, addr + 16, resp, 0, 1));
    env.port[0].b_hold[0] = 1;

    // one record burst each, all held in flight
    for (int i = 0; i < 4; i++) begin
      job = new_compress(0, zero, i % 2);
      job.may_vanish = 1;
      lost.push_back(job);
      host.submit(0, job);
      wait_written(0, first_lost + i + 1, 20_000);
      if (other_queue && i == 1) begin
        bystander = new_compress(0, zero, 1);
        host.submit(1, bystander);
        wait_written(1, 1, 20_000);
      end
    end

    // a 16 KB page that finishes after the failing response
    void'(corpus_page(7, PAGE_16K, big_page));
    job = new_compress(0, big_page, 0);
    job.may_vanish = 1;
    lost.push_back(job);
    host.submit(0, job);
    wait_head(0, first_lost + LOST, 20_000);
    env.port[0].b_hold[0] = 0;

    host.wait_queue_bits(0, QS_HALTED | QS_ENABLED | QS_BUSY, QS_HALTED, 200_000, status);
    if (status[9:8] != 2'd2) begin
      tb_report::error($sformatf("q 0 STATUS 0x%08h, expected halt cause 2", status));
    end
    host.check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000 | 32'(first_lost));
    host.check_reg(queue_reg(0, Q_SQ_HEAD), 32'(first_lost + LOST));
    if (meter.written[0] != first_lost + LOST || meter.failed_bursts[0] != 1) begin
      tb_report::error($sformatf(
                       "q 0: %0d records written and %0d bursts failed, expected %0d and 1",
                       meter.written[0],
                       meter.failed_bursts[0],
                       first_lost + LOST
                       ));
    end
    if (other_queue && !bystander.done) begin
      tb_report::error("the record of the other queue was not published");
    end

    // what the CQ holds: undefined at CQ_TAIL, lost records after it, then unchanged
    for (int k = 1; k < LOST; k++) begin
      check_lost(first_lost + k, lost[k], 1);
    end
    for (slot = first_lost + LOST; slot < host.cq_entries[0]; slot++) begin
      if (host.slot_record(0, slot) != '0) begin
        tb_report::error($sformatf("slot %0d past the lost records was written", slot));
      end
    end
    foreach (lost[i]) begin
      if (lost[i].done) begin
        tb_report::error($sformatf("%s: a lost record reached the host", lost[i].describe()));
      end
      host.discard(lost[i]);
    end

    // CQ_TAIL holds until the queue is enabled again
    repeat (500) @(negedge env.ctl[0].clk);
    host.check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000 | 32'(first_lost));
    check_log(0, resp);

    // recovery: clear the CQ to phase 0, enable, and post the lost jobs again
    host.stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    host.enable_queue(0);
    meter.restart(0);
    meter.written[0] = 0;
    meter.published[0] = 0;
    meter.failed_bursts[0] = 0;
    env.irq[0].configure(0, 1, 0);
    host.check_reg(queue_reg(0, Q_STATUS), QS_ENABLED, 32'h3FF);
    host.check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000);
    foreach (lost[i]) begin
      host.submit(0, new_compress(0, lost[i].page, int'(lost[i].desc.word_mode)));
    end
    host.wait_done(200_000);
    wait_published(2_000);
    host.check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000 | 32'(LOST));
    figure($sformatf(
           "response %0d on slot %0d: %0d records written after it, halt cause %0d, %s record of queue 1 published, %0d jobs run again",
           resp,
           first_lost,
           LOST - 1,
           status[9:8],
           other_queue ? "a" : "no",
           LOST
           ));
  endtask

  virtual task run();
    bring_up();
    env.set_latency(80, 80);
    meter = new(0, env.host[0]);
    env.port[0].listeners.push_back(meter);
    zero = new[PAGE_4K];

    // every published record of queue 0 raises its interrupt, so a lost one would too
    env.irq[0].configure(0, 1, 0);
    env.host[0].setup_queue(0, 4, 4, 1, 1, 0);
    env.host[0].setup_queue(1, 4, 4);

    // SLVERR on the queue's first record
    scenario(0, 2, 0);

    // DECERR at slot 8, with another queue's record in flight
    scenario(3, 3, 1);
  endtask
endclass
