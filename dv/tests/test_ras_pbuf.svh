class test_ras_pbuf extends test_ras_base;
  // page line and 64-bit word that take the fault, mid-page
  localparam int LINE = 37;
  localparam int WORD = 5;

  function new(tb_env env);
    super.new(env, "ras_pbuf");
  endfunction

  // arms the page buffers of every compression lane for the word's data bits
  function void arm_word(const ref byte unsigned page[], input tb_inject_pkg::word_t flip);
    string parts[$];
    tb_inject_pkg::word_t mask;
    tb_inject_pkg::word_t value;
    mask = '0;
    value = '0;
    mask[ECC_CODE_W*WORD+:64] = '1;
    value[ECC_CODE_W*WORD+:64] = word64(page, 64 * LINE + 8 * WORD);
    parts = '{"u_dut0.", "u_pbuf."};
    if (tb_inject_pkg::arm(parts, mask, value, flip << (ECC_CODE_W * WORD)) != 8) begin
      tb_report::error("expected 8 page buffer banks to arm");
    end
  endfunction

  virtual task run();
    byte unsigned page[];
    bit [31:0] entries[$];
    tb_job target;
    tb_job jobs[$];
    int lane;

    set_up();

    // one flipped bit is corrected and the output is the model's
    marked_page(CORPUS_HEAP_MIX, 64 * LINE, 64, page);
    arm_word(page, tb_inject_pkg::word_t'(1) << 17);
    target = new_compress(0, page, 0);
    target.label = "single-bit page buffer error";
    run_under_traffic(target);
    must_fire(target.label);
    lane = tb_inject_pkg::fired_index("g_clane");
    check_counters(1, 0, target.label);
    read_log(entries);
    check_single_entry(entries, EVENT_CORRECTED, lane, 0, target.label);
    check_err_status(0, target.label);

    // two flipped bits in one word end the job
    marked_page(CORPUS_STRUCTURE, 64 * LINE, 64, page);
    arm_word(page, tb_inject_pkg::word_t'(3) << 40);
    target = new_compress(0, page, 1);
    target.label = "double-bit page buffer error";
    target.override_status = 1;
    target.forced_status = ST_ECC_ERR;
    target.forced_detail = 0;
    run_under_traffic(target);
    must_fire(target.label);
    lane = tb_inject_pkg::fired_index("g_clane");
    check_counters(1, 0, target.label);
    read_log(entries);
    check_single_entry(entries, EVENT_JOB_ERROR, lane, {4'(ST_ECC_ERR), 4'd0}, target.label);
    check_err_status(1, target.label);

    // the lane that failed runs the next jobs alone
    for (int i = 0; i < 4; i++) begin
      void'(corpus_page(corpus_next + i, PAGE_4K, page));
      jobs.push_back(new_compress(0, page, int'(i % 2)));
    end
    corpus_next += 4;
    if (lane >= 0) begin
      run_on_lane_alone(lane, jobs);
    end
    check_counters(1, 0, "after the double-bit error");
  endtask
endclass
