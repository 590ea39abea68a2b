class test_ras_base extends tb_test;
  localparam int TARGET_QUEUE = 3;
  localparam int BACKGROUND_QUEUES = 3;
  localparam bit [3:0] EVENT_CORRECTED = 4'd1;
  localparam bit [3:0] EVENT_PARITY = 4'd2;
  localparam bit [3:0] EVENT_JOB_ERROR = 4'd3;

  int corpus_next;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  task set_up();
    bring_up();
    env.set_latency(40, 120);
    for (int q = 0; q <= BACKGROUND_QUEUES; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
    corpus_next = 100;
  endtask

  // corpus jobs on every background queue, both directions and both modes
  task post_background(int count);
    byte unsigned page[];
    byte unsigned stream[];
    int kind;
    int q;
    tb_job job;
    for (int i = 0; i < count; i++) begin
      kind = corpus_page(corpus_next, PAGE_4K, page);
      corpus_next++;
      q = i % BACKGROUND_QUEUES;
      if (i % 2 == 1 && kind != CORPUS_ZERO && kind != CORPUS_SAME_FILLED) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        job = new_decompress(0, stream, page, 0);
      end else begin
        job = new_compress(0, page, int'(i % 2));
      end
      job.label = {name, " background"};
      env.host[0].post(q, job);
    end
    for (int k = 0; k < BACKGROUND_QUEUES; k++) begin
      env.host[0].ring(k);
    end
  endtask

  // the target job is posted while the background keeps every lane busy
  task run_under_traffic(tb_job target);
    bit [31:0] lanes;
    bit [7:0] seen;
    bit done;
    seen = '0;
    done = 0;
    fork
      while (!done) begin
        env.host[0].read_reg(REG_LANE_STATUS, lanes);
        seen |= lanes[7:0];
        repeat (32) @(negedge env.ctl[0].clk);
      end
    join_none
    post_background(16);
    repeat (300) @(negedge env.ctl[0].clk);
    env.host[0].submit(TARGET_QUEUE, target);
    post_background(2);
    env.host[0].wait_done(1_000_000);
    done = 1;
    repeat (40) @(negedge env.ctl[0].clk);
    if (seen != 8'hFF) begin
      tb_report::error($sformatf("%s: lanes 0x%02h never held a job", target.label, ~seen));
    end
  endtask

  // a corpus page that compresses, with fresh random bytes at one place
  function void marked_page(int kind, int at, int count, ref byte unsigned page[]);
    corpus_next = corpus_of_kind(kind, PAGE_4K, page, corpus_next) + 1;
    for (int i = 0; i < count; i++) begin
      page[at+i] = 8'($urandom);
    end
  endfunction

  static function bit [63:0] word64(const ref byte unsigned page[], input int at);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = page[at+i];
    end
    return value;
  endfunction

  function void must_fire(string what);
    if (!tb_inject_pkg::fired()) begin
      tb_inject_pkg::disarm();
      tb_report::error($sformatf("%s: the fault never reached a read", what));
    end else begin
      $display("[%0t] %s: fault landed in %s", $time, what, tb_inject_pkg::fired_path());
    end
  endfunction

  // every entry of the log, oldest first, popped
  task read_log(output bit [31:0] entries[$]);
    bit [31:0] status;
    bit [31:0] entry;
    entries.delete();
    env.host[0].read_reg(REG_LOG_STATUS, status);
    if (status[8]) begin
      tb_report::error("error log overflowed");
    end
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[0].read_reg(REG_LOG_DATA, entry);
      env.host[0].write_reg(REG_LOG_POP, 0);
      entries.push_back(entry);
    end
    env.host[0].check_reg(REG_LOG_STATUS, 0, 32'h11F);
  endtask

  // exactly one entry, of this event and lane, with reserved bits 0 and the
  // target's queue for a job error
  function void check_single_entry(const ref bit [31:0] entries[$], input bit [3:0] event_code,
                                   int lane, bit [7:0] detail, string what);
    if (entries.size() != 1) begin
      tb_report::error($sformatf("%s: log holds %0d entries, expected 1", what, entries.size()));
      foreach (entries[i]) begin
        $display("    entry 0x%08h", entries[i]);
      end
      return;
    end
    if (entries[0][3:0] != event_code || int'(entries[0][7:4]) != lane
        || entries[0][31:24] != detail || entries[0][23:17] != 0
        || (event_code == EVENT_JOB_ERROR && int'(entries[0][11:8]) != TARGET_QUEUE)) begin
      tb_report::error($sformatf(
                       "%s: log entry 0x%08h, expected event %0d lane %0d detail 0x%02h",
                       what,
                       entries[0],
                       event_code,
                       lane,
                       detail
                       ));
    end
  endfunction

  task check_counters(int corrected, int parity, string what);
    bit [31:0] value;
    env.host[0].read_reg(REG_CNT_ECC_CORR, value);
    if (value != 32'(corrected)) begin
      tb_report::error($sformatf("%s: CNT_ECC_CORR %0d, expected %0d", what, value, corrected));
    end
    env.host[0].read_reg(REG_CNT_PARITY, value);
    if (value != 32'(parity)) begin
      tb_report::error($sformatf("%s: CNT_PARITY %0d, expected %0d", what, value, parity));
    end
  endtask

  // events 1 and 2 leave ERR_STATUS alone, a job error sets it
  task check_err_status(bit expected, string what);
    bit [31:0] value;
    env.host[0].read_reg(REG_ERR_STATUS, value);
    if (value[0] != expected || env.ctl[0].irq_err !== expected) begin
      tb_report::error($sformatf(
                       "%s: ERR_STATUS %0d and o_irq_err %0b, expected %0d",
                       what,
                       value[0],
                       env.ctl[0].irq_err,
                       expected
                       ));
    end
    if (expected) begin
      env.host[0].write_reg(REG_ERR_STATUS, 1);
      repeat (2) @(negedge env.ctl[0].clk);
      if (env.ctl[0].irq_err !== 1'b0) begin
        tb_report::error($sformatf("%s: o_irq_err stays high after the clear", what));
      end
    end
  endtask

  // only the named lane in service; the jobs must all land on it
  task run_on_lane_alone(int lane, tb_job jobs[$]);
    bit [ 7:0] others;
    bit [31:0] lanes;
    others = ~(8'd1 << lane) & (lane < 4 ? 8'h0F : 8'hF0);
    env.host[0].write_reg(REG_LANE_CTRL, 32'(others));
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].wait_done(200_000);
    foreach (jobs[i]) begin
      env.host[0].post(TARGET_QUEUE, jobs[i]);
    end
    env.host[0].ring(TARGET_QUEUE);
    env.host[0].wait_done(400_000);
    env.host[0].read_reg(REG_LANE_STATUS, lanes);
    if ((lanes[15:8] & others) != others) begin
      tb_report::error($sformatf(
                       "LANE_STATUS 0x%04h: lanes 0x%02h not out of service", lanes[15:0], others));
    end
    env.host[0].write_reg(REG_LANE_CTRL, 0);
  endtask
endclass
