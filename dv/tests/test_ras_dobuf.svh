class test_ras_dobuf extends test_ras_base;
  // a random line of the page is copied once by a far match, word 0 first
  localparam int SOURCE_LINE = 21;
  localparam int COPY_AT = 2560;
  localparam int LINE_BYTES = 64;

  function new(tb_env env);
    super.new(env, "ras_dobuf");
  endfunction

  // literals everywhere but one 64-byte match with an offset above the window
  function void far_match_page(ref byte unsigned page[], ref byte unsigned stream[]);
    byte unsigned literals[$];
    byte unsigned bytes[$];
    int source;
    source = LINE_BYTES * SOURCE_LINE;
    corpus_next = corpus_of_kind(CORPUS_STRING, PAGE_4K, page, corpus_next) + 1;
    for (int i = 0; i < LINE_BYTES; i++) begin
      page[source+i]  = 8'($urandom);
      page[COPY_AT+i] = page[source+i];
    end
    for (int i = 0; i < COPY_AT; i++) begin
      literals.push_back(page[i]);
    end
    put_sequence(bytes, literals, COPY_AT - source, LINE_BYTES);
    literals.delete();
    for (int i = COPY_AT + LINE_BYTES; i < PAGE_4K; i++) begin
      literals.push_back(page[i]);
    end
    put_last(bytes, literals);
    to_array(bytes, stream);
  endfunction

  // arms the history banks of every decompression lane for word 0 of the line
  function void arm_line(const ref byte unsigned page[], input tb_inject_pkg::word_t flip);
    string parts[$];
    tb_inject_pkg::word_t mask;
    tb_inject_pkg::word_t value;
    mask = '0;
    value = '0;
    mask[63:0] = '1;
    value[63:0] = word64(page, LINE_BYTES * SOURCE_LINE);
    parts = '{"u_dut0.", "u_dobuf."};
    // each lane's copy A bank is eight one-row RAMs and its copy B bank one
    if (tb_inject_pkg::arm(parts, mask, value, flip) != 72) begin
      tb_report::error("expected 72 history RAMs to arm");
    end
  endfunction

  function tb_job far_job(const ref byte unsigned page[], const ref byte unsigned stream[],
                          input string label);
    byte unsigned decoded[];
    tb_job job;
    if (tb_ref::lz4_decompress(stream, PAGE_4K, decoded) != PAGE_4K || decoded != page) begin
      tb_report::error($sformatf(
                       "%s: the lz4 library does not decode the built stream to the page", label));
    end
    job = new_decompress(0, stream, page, 0);
    job.label = label;
    return job;
  endfunction

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    bit [31:0] entries[$];
    tb_job target;
    tb_job jobs[$];
    int lane;

    set_up();

    // one flipped bit is corrected and the page is whole
    far_match_page(page, stream);
    arm_line(page, tb_inject_pkg::word_t'(1) << 9);
    target = far_job(page, stream, "single-bit history error");
    run_under_traffic(target);
    must_fire(target.label);
    lane = 4 + tb_inject_pkg::fired_index("g_dlane");
    check_counters(1, 0, target.label);
    read_log(entries);
    check_single_entry(entries, EVENT_CORRECTED, lane, 0, target.label);
    check_err_status(0, target.label);

    // two flipped bits in one word end the job
    far_match_page(page, stream);
    arm_line(page, tb_inject_pkg::word_t'(5) << 60);
    target = far_job(page, stream, "double-bit history error");
    target.override_status = 1;
    target.forced_status = ST_ECC_ERR;
    target.forced_detail = 0;
    run_under_traffic(target);
    must_fire(target.label);
    lane = 4 + tb_inject_pkg::fired_index("g_dlane");
    check_counters(1, 0, target.label);
    read_log(entries);
    check_single_entry(entries, EVENT_JOB_ERROR, lane, {4'(ST_ECC_ERR), 4'd0}, target.label);
    check_err_status(1, target.label);

    // the lane that failed decodes the next pages alone, one of them the same
    far_match_page(page, stream);
    jobs.push_back(far_job(page, stream, "far match after the error"));
    for (int i = 0; i < 3; i++) begin
      void'(corpus_page(corpus_next + i, PAGE_4K, page));
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      jobs.push_back(new_decompress(0, stream, page, 0));
    end
    corpus_next += 3;
    if (lane >= 4) begin
      run_on_lane_alone(lane, jobs);
    end
    check_counters(1, 0, "after the double-bit error");
  endtask
endclass
