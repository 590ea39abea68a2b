class test_axi_err extends tb_test;
  tb_job jobs[$];

  function new(tb_env env);
    super.new(env, "axi_err");
  endfunction

  function void force_result(tb_job job, status_e status, int detail, string label);
    job.override_status = 1;
    job.forced_status = status;
    job.forced_detail = detail;
    job.label = label;
  endfunction

  task run_one(tb_job job);
    jobs.push_back(job);
    env.host[0].submit(0, job);
    env.host[0].wait_done(300_000);
    env.mem.clear_errors();
  endtask

  // every job error leaves one log entry with its status and detail
  task check_log(int expected_entries);
    bit [31:0] status;
    bit [31:0] entry;
    int found[256];
    int wanted[256];
    env.host[0].read_reg(REG_LOG_STATUS, status);
    if (int'(status[4:0]) < expected_entries) begin
      tb_report::error($sformatf("log holds %0d entries, expected at least %0d", status[4:0],
                                 expected_entries));
    end
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[0].read_reg(REG_LOG_DATA, entry);
      env.host[0].write_reg(REG_LOG_POP, 0);
      if (entry[3:0] == 4'd3) begin
        found[entry[31:24]]++;
        if (entry[11:8] != 0) begin
          tb_report::error($sformatf("log entry 0x%08h names queue %0d", entry, entry[11:8]));
        end
      end
    end
    foreach (jobs[i]) begin
      if (jobs[i].override_status) begin
        wanted[{4'(jobs[i].forced_status), 4'(jobs[i].forced_detail)}]++;
      end
    end
    foreach (wanted[code]) begin
      if (found[code] != wanted[code]) begin
        tb_report::error($sformatf("log has %0d job entries with detail 0x%02h, expected %0d",
                                   found[code], code, wanted[code]));
      end
    end
    env.host[0].check_reg(REG_LOG_STATUS, 0, 32'h1F);
    env.host[0].check_reg(REG_ERR_STATUS, 1);
    if (env.ctl[0].irq_err !== 1'b1) begin
      tb_report::error("o_irq_err low with an error pending");
    end
    env.host[0].write_reg(REG_ERR_STATUS, 1);
    env.host[0].check_reg(REG_ERR_STATUS, 0);
    repeat (2) @(negedge env.ctl[0].clk);
    if (env.ctl[0].irq_err !== 1'b0) begin
      tb_report::error("o_irq_err stays high after the clear");
    end
  endtask

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    longint unsigned base;
    int size;

    bring_up();
    env.host[0].setup_queue(0, 3, 3);
    void'(corpus_of_kind(CORPUS_STACK, PAGE_4K, page));
    void'(tb_ref::compress(page, 0, PAGE_4K, stream));

    // SLVERR on a source beat in the middle of the page
    job = new_compress(0, page, 0);
    base = 64'(job.desc.src_addr);
    void'(env.mem.add_error(0, 0, base + 64'h800, base + 64'h820, 2));
    force_result(job, ST_RD_ERR, 2, "slverr on a page read");
    run_one(job);

    // DECERR on the first beat
    job = new_compress(0, page, 1);
    base = 64'(job.desc.src_addr);
    void'(env.mem.add_error(0, 0, base, base + 64'h20, 3));
    force_result(job, ST_RD_ERR, 3, "decerr on the first page beat");
    run_one(job);

    // SLVERR on the last beat of a compressed stream
    job = new_decompress(0, stream, page, 0);
    base = 64'(job.desc.src_addr) + 64'(stream.size() - 1);
    void'(env.mem.add_error(0, 0, base, base + 1, 2));
    force_result(job, ST_RD_ERR, 2, "slverr on the last stream beat");
    run_one(job);

    // SLVERR on the page's last write beat
    job = new_decompress(0, stream, page, 0);
    base = 64'(job.desc.dst_addr) + 64'(PAGE_4K - 32);
    void'(env.mem.add_error(0, 1, base, base + 64'h20, 2));
    force_result(job, ST_WR_ERR, 2, "slverr on the page's last write beat");
    run_one(job);

    // DECERR on the last write beat of a compressed output
    job = new_compress(0, page, 0);
    size = stream.size();
    base = 64'(job.desc.dst_addr) + 64'(size - 1);
    void'(env.mem.add_error(0, 1, base, base + 1, 3));
    force_result(job, ST_WR_ERR, 3, "decerr on the last output beat");
    run_one(job);

    // a 16 KB page read fails late
    page = new[PAGE_16K];
    void'(corpus_page(77, PAGE_16K, page));
    job = new_compress(0, page, 0);
    base = 64'(job.desc.src_addr) + 64'h3FE0;
    void'(env.mem.add_error(0, 0, base, base + 64'h20, 2));
    force_result(job, ST_RD_ERR, 2, "slverr on the last 16 KB page beat");
    run_one(job);

    check_log(6);

    // every lane still works
    void'(corpus_of_kind(CORPUS_STACK, PAGE_4K, page));
    for (int i = 0; i < 8; i++) begin
      job = i % 2 == 0 ? new_compress(0, page, int'(i % 4 == 0)) : new_decompress(0, stream, page, 0);
      jobs.push_back(job);
      env.host[0].post(0, job);
    end
    env.host[0].ring(0);
    env.host[0].wait_done(300_000);
  endtask
endclass
