class test_axi_idle extends tb_test;
  localparam int KINDS = 4;
  localparam int QUIET_CYCLES = 16;

  tb_host host;
  bit polling_status;

  // open transactions after the last three edges, newest first
  int open_kind[3][KINDS];
  int open_total[3];
  int quiet;
  // A request waiting to be issued clears AXI_IDLE before the port shows it,
  // so a clear read after a quiet spell fails only if no request follows soon.
  localparam int ISSUE_CYCLES = 4;
  int quiet_clear_wait;
  bit [31:0] quiet_clear_data;
  int quiet_clear_cycles;
  longint unsigned last_busy_cycle;
  bit waiting_for_set;

  int status_reads;
  int clear_alone[KINDS];
  int set_reads;
  int set_delay_max;

  function new(tb_env env);
    super.new(env, "axi_idle");
  endfunction

  static function string kind_name(int kind);
    case (kind)
      0: return "descriptor read";
      1: return "data read";
      2: return "data write";
      default: return "record write";
    endcase
  endfunction

  // The port samples each handshake before the edge that takes it, so after
  // its sample its counts already hold for the coming edge.
  function void snapshot();
    tb_axi_port port;
    port = env.port[0];
    for (int age = 2; age > 0; age--) begin
      open_kind[age] = open_kind[age-1];
      open_total[age] = open_total[age-1];
    end
    open_kind[0][0] = port.rd_out_id[0];
    open_kind[0][1] = port.rd_out_total - port.rd_out_id[0];
    open_kind[0][2] = port.wr_out_total - port.wr_out_id[0];
    open_kind[0][3] = port.wr_out_id[0];
    open_total[0] = port.rd_out_total + port.wr_out_total + port.early_beats.size();
  endfunction

  function string open_text(int age);
    return $sformatf("%0d descriptor reads, %0d data reads, %0d data writes, %0d record writes",
                     open_kind[age][0], open_kind[age][1], open_kind[age][2], open_kind[age][3]);
  endfunction

  // A read may give the state of its setup edge or of the edge before it,
  // so a transaction counts as outstanding when it is open after both.
  function void check_status(bit [31:0] data);
    bit outstanding;
    int alone;
    status_reads++;
    outstanding = open_total[1] > 0 && open_total[2] > 0;
    if (data[1] && outstanding) begin
      tb_report::error($sformatf("STATUS 0x%08h reads AXI_IDLE with %s outstanding", data,
                                 open_text(1)));
    end
    if (data[0] && outstanding) begin
      tb_report::error($sformatf("STATUS 0x%08h reads IDLE with %s outstanding", data,
                                 open_text(1)));
    end
    if (!data[1] && quiet >= QUIET_CYCLES && quiet_clear_wait == 0) begin
      quiet_clear_wait = ISSUE_CYCLES;
      quiet_clear_data = data;
      quiet_clear_cycles = quiet;
    end
    if (data[1]) begin
      set_reads++;
      if (waiting_for_set && polling_status) begin
        waiting_for_set = 0;
        if (int'(host.cycle() - last_busy_cycle) > set_delay_max) begin
          set_delay_max = int'(host.cycle() - last_busy_cycle);
        end
      end
    end
    if (!data[1] && outstanding) begin
      alone = -1;
      for (int kind = 0; kind < KINDS; kind++) begin
        if (open_kind[1][kind] > 0 && open_kind[2][kind] > 0) begin
          alone = alone == -1 ? kind : -2;
        end else if (open_kind[1][kind] > 0 || open_kind[2][kind] > 0) begin
          alone = -2;
        end
      end
      if (alone >= 0) begin
        clear_alone[alone]++;
      end
    end
  endfunction

  task monitor();
    virtual tb_ctl_if ctl;
    virtual tb_axi_if axi;
    ctl = env.ctl[0];
    axi = env.port[0].vif;
    forever begin
      @(negedge ctl.clk);
      #(SAMPLE_DELAY * 1.5);
      if (ctl.rst_n !== 1'b1) begin
        open_kind = '{default: '{default: 0}};
        open_total = '{default: 0};
        quiet = 0;
        quiet_clear_wait = 0;
        continue;
      end
      snapshot();
      if (open_total[0] == 0 && axi.arvalid !== 1'b1 && axi.awvalid !== 1'b1
          && axi.wvalid !== 1'b1) begin
        quiet++;
        if (quiet_clear_wait > 0) begin
          quiet_clear_wait--;
          if (quiet_clear_wait == 0) begin
            tb_report::error($sformatf("STATUS 0x%08h: AXI_IDLE clear after %0d cycles with no transaction outstanding or requested, and none within %0d cycles",
                                       quiet_clear_data, quiet_clear_cycles, ISSUE_CYCLES));
          end
        end
      end else begin
        quiet = 0;
        quiet_clear_wait = 0;
        last_busy_cycle = host.cycle();
        waiting_for_set = 1;
      end
      if (ctl.psel === 1'b1 && ctl.penable === 1'b1 && ctl.pready === 1'b1 && ctl.pwrite === 1'b0
          && ctl.paddr == REG_STATUS) begin
        check_status(ctl.prdata);
      end
    end
  endtask

  task poll_status();
    bit [31:0] data;
    while (polling_status) begin
      host.read_reg(REG_STATUS, data);

      // leave the bus free for a cycle or two, or other users never get it
      repeat ($urandom_range(2, 1)) @(negedge env.ctl[0].clk);
    end
  endtask

  task start_polling();
    polling_status = 1;
    fork
      poll_status();
    join_none
  endtask

  task stop_polling();
    polling_status = 0;
    repeat (8) @(negedge env.ctl[0].clk);
    waiting_for_set = 0;
  endtask

  task wait_port_idle(longint unsigned limit);
    longint unsigned start;
    start = host.cycle();
    while (!env.port[0].idle()) begin
      @(negedge env.ctl[0].clk);
      if (host.cycle() - start > limit) begin
        tb_report::error($sformatf("port still busy after %0d cycles", limit));
        break;
      end
    end
  endtask

  task expect_axi_idle(string when);
    bit [31:0] data;
    wait_port_idle(20_000);
    repeat (QUIET_CYCLES + 4) @(negedge env.ctl[0].clk);
    host.read_reg(REG_STATUS, data);
    if (!data[1]) begin
      tb_report::error($sformatf("STATUS 0x%08h %s: AXI_IDLE clear", data, when));
    end
  endtask

  // one job at a time with slow memory, so that each kind of transaction is
  // at some point the only one open
  task slow_phases();
    byte unsigned page[];
    byte unsigned stream[];
    byte unsigned zero[];
    env.set_latency(400, 400);
    zero = new[PAGE_4K];
    void'(corpus_of_kind(CORPUS_STACK, PAGE_4K, page));
    void'(tb_ref::compress(page, 0, PAGE_4K, stream));
    start_polling();
    host.submit(0, new_compress(0, page, 0));
    host.wait_done(50_000);
    host.submit(0, new_decompress(0, stream, page, 0));
    host.wait_done(50_000);
    host.submit(1, new_compress(0, zero, 1));
    host.wait_done(50_000);

    // record and data write responses held for a while
    env.port[0].b_hold = 16'hFFFF;
    host.submit(1, new_compress(0, page, 1));
    repeat (4000) @(negedge env.ctl[0].clk);
    env.port[0].b_hold = '0;
    host.wait_done(50_000);
    stop_polling();
    expect_axi_idle("after the slow jobs");
    for (int kind = 0; kind < KINDS; kind++) begin
      if (clear_alone[kind] == 0) begin
        tb_report::error($sformatf("no STATUS read saw AXI_IDLE clear with only a %s outstanding",
                                   kind_name(kind)));
      end
    end
  endtask

  // mixed traffic with backpressure and interleaving, sampled throughout
  task busy_traffic();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    env.set_latency(20, 300);
    env.set_backpressure(70, 80);
    for (int i = 0; i < 12; i++) begin
      void'(corpus_page(60 + i, i % 4 == 3 ? PAGE_16K : PAGE_4K, page));
      if (i % 3 == 1) begin
        void'(tb_ref::compress(page, 0, page.size(), stream));
        jobs.push_back(new_decompress(0, stream, page, page.size() == PAGE_16K));
      end else begin
        jobs.push_back(new_compress(0, page, i % 2, -1, i % 5 == 0));
      end
    end
    start_polling();
    run_jobs(0, jobs, 2, 500_000);
    stop_polling();
    env.set_backpressure(100, 100);
    expect_axi_idle("after mixed traffic");
  endtask

  // Software disables every queue, waits for AXI_IDLE and resets the
  // instance; traffic after the reset must be correct.
  task reset_when_idle();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    bit [31:0] status;
    bit [31:0] data;
    bit error;
    longint unsigned start;
    env.set_latency(100, 400);
    for (int i = 0; i < 16; i++) begin
      void'(corpus_page(90 + i, PAGE_4K, page));
      if (i % 2 == 1) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        jobs.push_back(new_decompress(0, stream, page, 0));
      end else begin
        jobs.push_back(new_compress(0, page, i % 4 == 0));
      end
    end
    foreach (jobs[i]) begin
      host.post(i % 2, jobs[i]);
    end
    host.ring(0);
    host.ring(1);
    start_polling();
    repeat (1500) @(negedge env.ctl[0].clk);
    host.write_reg(queue_reg(0, Q_CTRL), 0);
    host.write_reg(queue_reg(1, Q_CTRL), 0);
    for (int q = 0; q < 2; q++) begin
      host.wait_queue_bits(q, QS_ENABLED | QS_BUSY | QS_DRAINED, QS_DRAINED, 100_000, status);
    end
    stop_polling();

    // poll AXI_IDLE as software does
    start = host.cycle();
    do begin
      host.read_reg(REG_STATUS, data);
    end while (!data[1] && host.cycle() - start < 20_000);
    if (!data[1]) begin
      tb_report::error("AXI_IDLE never set after both queues drained");
    end
    if (!env.port[0].idle()) begin
      tb_report::error($sformatf("reset taken with %s open at the port", open_text(0)));
    end

    // records of the accepted jobs, then the rest are left unaccepted
    repeat (100) @(negedge env.ctl[0].clk);
    for (int q = 0; q < 2; q++) begin
      host.read_reg(queue_reg(q, Q_SQ_HEAD), data);
      while (host.posted[q].size() > 0) begin
        if (host.posted[q][0].sq_index < int'(data[11:0])) begin
          tb_report::error($sformatf("%s: accepted but no record after the drain",
                                     host.posted[q][0].describe()));
        end
        host.discard(host.posted[q][0]);
      end
    end
    fork
      host.reset_pulse(5);
      env.apb[0].access_after_reset(0, REG_STATUS, '0, data, error);
    join
    if (error || data != 32'h3) begin
      tb_report::error($sformatf("STATUS read in the first cycle after reset: PSLVERR %0d data 0x%08h",
                                 error, data));
    end

    // traffic after the reset
    jobs.delete();
    host.enable_engine();
    host.setup_queue(0, 4, 4);
    host.setup_queue(1, 4, 4);
    env.set_latency(20, 200);
    for (int i = 0; i < 12; i++) begin
      void'(corpus_page(120 + i, PAGE_4K, page));
      if (i % 3 == 2) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        jobs.push_back(new_decompress(0, stream, page, 0));
      end else begin
        jobs.push_back(new_compress(0, page, i % 2, -1, i == 4));
      end
    end
    start_polling();
    run_jobs(0, jobs, 2, 500_000);
    stop_polling();
    expect_axi_idle("after the traffic that follows the reset");
  endtask

  virtual task run();
    host = env.host[0];
    bring_up();
    host.check_reg(REG_STATUS, 32'h3);
    fork
      monitor();
    join_none
    host.setup_queue(0, 4, 4);
    host.setup_queue(1, 4, 4);
    slow_phases();
    busy_traffic();
    reset_when_idle();
    if (status_reads < 1000) begin
      tb_report::error($sformatf("only %0d STATUS reads were checked", status_reads));
    end
    figure($sformatf("%0d STATUS reads checked, %0d with AXI_IDLE set; clear with only one kind open: %0d descriptor reads, %0d data reads, %0d data writes, %0d record writes; set at most %0d cycles after the last response",
                     status_reads, set_reads, clear_alone[0], clear_alone[1], clear_alone[2],
                     clear_alone[3], set_delay_max));
  endtask
endclass
