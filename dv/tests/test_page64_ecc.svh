class test_page64_ecc extends test_page64_base;
  localparam int TARGET_QUEUE = 0;
  localparam int FOLLOW_QUEUE = 1;
  localparam int LINE_BYTES = 64;
  localparam int WORD = 5;
  localparam int LINE_16K = PAGE_16K / LINE_BYTES;
  localparam int PAGE_LINES = PAGE_64K / LINE_BYTES;
  // the far match is at least this many lines long and ends clear of the last literals
  localparam int FAR_LINES = 64;
  localparam int LAST_COPY_LINE = PAGE_LINES - 4;

  // history: one far match copies a line at or above 16 KB, which only copy A
  // holds; the seed picks both lines
  int source_at;
  int copy_at;

  function new(tb_env env);
    super.new(env, "page64_ecc");
  endfunction

  function void random_bytes(ref byte unsigned page[], input int at, int count);
    for (int i = 0; i < count; i++) begin
      page[at+i] = 8'($urandom);
    end
  endfunction

  function void arm(string part, tb_inject_pkg::word_t mask, tb_inject_pkg::word_t value,
                     tb_inject_pkg::word_t flip);
    string parts[$];
    int armed;
    parts = '{"u_dut0.", part};
    armed = tb_inject_pkg::arm(parts, mask, value, flip);
    if (armed == 0) begin
      tb_report::error($sformatf("no RAM hook under %s to arm", part));
    end
  endfunction

  function void must_fire(string what);
    if (!tb_inject_pkg::fired()) begin
      tb_inject_pkg::disarm();
      tb_report::error($sformatf("%s: the fault never reached a read", what));
    end else begin
      $display("[%0t] %s: fault landed in %s", $time, what, tb_inject_pkg::fired_path());
    end
  endfunction

  task check_counter(int corrected, string what);
    bit [31:0] value;
    env.host[0].read_reg(REG_CNT_ECC_CORR, value);
    if (value != 32'(corrected)) begin
      tb_report::error($sformatf("%s: CNT_ECC_CORR %0d, expected %0d", what, value, corrected));
    end
    env.host[0].write_reg(REG_CNT_ECC_CORR, 0);
  endtask

  // a line at or above 16 KB in the bank of the line's parity
  function int pick_line(int bank, int last);
    return LINE_16K + bank + 2 * $urandom_range((last - LINE_16K - bank) / 2, 0);
  endfunction

  // a 64 KB corpus page with a random line, armed in the page buffers
  function tb_job page_buffer_job(tb_inject_pkg::word_t flip, bit word_mode, output string where);
    byte unsigned page[];
    tb_inject_pkg::word_t mask;
    tb_inject_pkg::word_t value;
    int line;
    line = pick_line($urandom_range(1, 0), PAGE_LINES - 1);
    where = $sformatf("page buffer line %0d (byte %0d, %s bank)", line, LINE_BYTES * line,
                      line % 2 ? "odd" : "even");
    big_page(page);
    random_bytes(page, LINE_BYTES * line, LINE_BYTES);
    mask = '0;
    value = '0;
    mask[ECC_CODE_W*WORD+:64] = '1;
    value[ECC_CODE_W*WORD+:64] = word64(page, LINE_BYTES * line + 8 * WORD);
    arm("u_pbuf.", mask, value, flip << (ECC_CODE_W * WORD));
    return compress_job(0, page, word_mode);
  endfunction

  function string place_far_match();
    int source_line;
    int copy_line;
    source_line = pick_line($urandom_range(1, 0), LAST_COPY_LINE - FAR_LINES);
    copy_line = $urandom_range(LAST_COPY_LINE, source_line + FAR_LINES);
    source_at = LINE_BYTES * source_line;
    copy_at = LINE_BYTES * copy_line;
    return $sformatf("copy A line %0d (byte %0d, %s bank), copied to byte %0d at offset %0d",
                     source_line, source_at, source_line % 2 ? "odd" : "even", copy_at,
                     copy_at - source_at);
  endfunction

  // Literals and offset-64 repeats everywhere, so that the only read of older
  // history is one 64-byte match from source_at to copy_at.
  function void far_match_page(ref byte unsigned page[], ref byte unsigned stream[]);
    byte unsigned literals[$];
    byte unsigned bytes[$];
    byte unsigned decoded[];
    int filled;

    page = new[PAGE_64K];
    random_bytes(page, 0, LINE_BYTES);
    for (int i = LINE_BYTES; i < source_at; i++) begin
      page[i] = page[i-LINE_BYTES];
    end
    for (int i = 0; i < LINE_BYTES; i++) begin
      literals.push_back(page[i]);
    end
    put_sequence(bytes, literals, LINE_BYTES, source_at - LINE_BYTES);

    random_bytes(page, source_at, 2 * LINE_BYTES);
    for (int i = source_at + 2 * LINE_BYTES; i < copy_at; i++) begin
      page[i] = page[i-LINE_BYTES];
    end
    literals.delete();
    for (int i = source_at; i < source_at + 2 * LINE_BYTES; i++) begin
      literals.push_back(page[i]);
    end
    put_sequence(bytes, literals, LINE_BYTES, copy_at - source_at - 2 * LINE_BYTES);

    for (int i = 0; i < LINE_BYTES; i++) begin
      page[copy_at+i] = page[source_at+i];
    end
    literals.delete();
    put_sequence(bytes, literals, copy_at - source_at, LINE_BYTES);

    filled = copy_at + 2 * LINE_BYTES;
    random_bytes(page, copy_at + LINE_BYTES, LINE_BYTES);
    for (int i = filled; i < PAGE_64K - MFLIMIT; i++) begin
      page[i] = page[i-LINE_BYTES];
    end
    for (int i = copy_at + LINE_BYTES; i < filled; i++) begin
      literals.push_back(page[i]);
    end
    put_sequence(bytes, literals, LINE_BYTES, PAGE_64K - MFLIMIT - filled);

    random_bytes(page, PAGE_64K - MFLIMIT, MFLIMIT);
    literals.delete();
    for (int i = PAGE_64K - MFLIMIT; i < PAGE_64K; i++) begin
      literals.push_back(page[i]);
    end
    put_last(bytes, literals);
    to_array(bytes, stream);

    if (tb_ref::lz4_decompress(stream, PAGE_64K, decoded) != PAGE_64K || decoded != page) begin
      tb_report::error("the lz4 library does not decode the far-match stream to its page");
    end
  endfunction

  function tb_job history_job(tb_inject_pkg::word_t flip, output string where);
    byte unsigned page[];
    byte unsigned stream[];
    tb_inject_pkg::word_t mask;
    tb_inject_pkg::word_t value;
    where = place_far_match();
    far_match_page(page, stream);
    mask = '0;
    value = '0;
    mask[63:0] = '1;
    value[63:0] = word64(page, source_at);
    arm("u_dobuf.", mask, value, flip);
    return decompress_job(0, stream, page);
  endfunction

  // the lane that took the fault runs a 64 KB and a 4 KB job of its kind alone
  task follow_up(int lane, bit decompress, string what);
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    if (lane < 0) begin
      return;
    end
    only_lane(0, lane);
    if (decompress) begin
      far_match_page(page, stream);
      jobs.push_back(decompress_job(0, stream, page));
      big_page(page);
      void'(tb_ref::compress(page, 0, PAGE_64K, stream));
      jobs.push_back(decompress_job(0, stream, page));
      jobs.push_back(small_decompress(0));
    end else begin
      big_page(page);
      jobs.push_back(compress_job(0, page, 1));
      jobs.push_back(small_compress(0, 0));
      jobs.push_back(small_compress(0, 1));
    end
    foreach (jobs[i]) begin
      jobs[i].label = $sformatf("%s, after the %s on lane %0d", name, what, lane);
      env.host[0].post(FOLLOW_QUEUE, jobs[i]);
    end
    env.host[0].ring(FOLLOW_QUEUE);
    env.host[0].wait_done(400_000);
    only_lane(0, -1);
  endtask

  // one flipped bit is corrected and counted, two end the job ECC_ERR
  task run_case(bit decompress, bit double_bit);
    tb_job job;
    bit [31:0] entries[$];
    bit [31:0] status;
    string what;
    string where;
    int lane;
    what = $sformatf("%s error in a 64 KB %s", double_bit ? "double-bit" : "single-bit",
                     decompress ? "history above 16 KB" : "page buffer");
    if (decompress) begin
      job = history_job(double_bit ? tb_inject_pkg::word_t'(5) << 60
                                   : tb_inject_pkg::word_t'(1) << 9, where);
    end else begin
      job = page_buffer_job(double_bit ? tb_inject_pkg::word_t'(3) << 40
                                       : tb_inject_pkg::word_t'(1) << 17, double_bit, where);
    end
    what = $sformatf("%s, %s", what, where);
    job.label = $sformatf("%s, %s", name, what);
    if (double_bit) begin
      force_result(job, ST_ECC_ERR, 0);
    end
    void'(watch.add(0, job));
    env.host[0].submit(TARGET_QUEUE, job);
    env.host[0].wait_done(400_000);
    must_fire(what);
    lane = decompress ? 4 + tb_inject_pkg::fired_index("g_dlane")
                      : tb_inject_pkg::fired_index("g_clane");
    check_counter(double_bit ? 0 : 1, what);

    // a job error raises ERR_STATUS and o_irq_err, a corrected one neither
    env.host[0].read_reg(REG_ERR_STATUS, status);
    if (status[0] != double_bit || env.ctl[0].irq_err !== double_bit) begin
      tb_report::error($sformatf("%s: ERR_STATUS %0d and o_irq_err %0b, expected %0d", what,
                                 status[0], env.ctl[0].irq_err, double_bit));
    end
    take_log(0, entries);
    repeat (2) @(negedge env.ctl[0].clk);
    if (env.ctl[0].irq_err !== 1'b0) begin
      tb_report::error($sformatf("%s: o_irq_err stays high after ERR_STATUS is cleared", what));
    end
    if (double_bit) begin
      check_entry(entries, EVENT_JOB_ERROR, lane, TARGET_QUEUE, {4'(ST_ECC_ERR), 4'd0}, what);
    end else begin
      check_entry(entries, EVENT_CORRECTED, lane, TARGET_QUEUE, 8'd0, what);
    end
    follow_up(lane < 0 || (decompress && lane < 4) ? -1 : lane, decompress, what);
  endtask

  virtual task run();
    watchdog_limit = 4_000_000;
    set_up(40, 120);
    env.host[0].setup_queue(TARGET_QUEUE, 2, 2);
    env.host[0].setup_queue(FOLLOW_QUEUE, 3, 3);
    run_case(0, 1);
    run_case(0, 0);
    run_case(1, 1);
    run_case(1, 0);
  endtask
endclass
