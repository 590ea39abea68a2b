class test_ras_parity extends test_ras_base;
  localparam int ENTRY_POS_W = 16;
  localparam int ENTRY_WORD_W = 32;
  localparam int PARITY_BIT = ENTRY_POS_W + ENTRY_WORD_W;

  function new(tb_env env);
    super.new(env, "ras_parity");
  endfunction

  static function bit [31:0] word32(const ref byte unsigned page[], input int at);
    return {page[at+3], page[at+2], page[at+1], page[at]};
  endfunction

  static function bit [11:0] hash_at(const ref byte unsigned page[], input int at);
    bit [31:0] word;
    word = word32(page, at);
    return word[11:0] ^ word[23:12] ^ {word[31:24], 4'b0};
  endfunction

  // first position of the group that holds a position, and the positions of that group
  static function int group_of(int at, bit word_mode);
    return word_mode ? at - at % 16 : at - at % 4;
  endfunction

  static function int group_step(bit word_mode);
    return word_mode ? 4 : 1;
  endfunction

  // a position is looked up and inserted unless an earlier one of its group took its bank
  static function bit claimed(const ref byte unsigned page[], input int at, bit word_mode);
    int first;
    first = group_of(at, word_mode);
    if (first > PAGE_4K - 12) begin
      return 0;
    end
    for (int other = first; other < at; other += group_step(word_mode)) begin
      if (hash_at(page, other) % 4 == hash_at(page, at) % 4) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Plants one random word at c and at p, and checks by the table rules that
  // the lookup of p reads the entry that c wrote.
  function bit plant_pair(ref byte unsigned page[], input int c, int p, bit word_mode);
    bit [11:0] entry;
    for (int i = 0; i < 4; i++) begin
      page[c+i] = 8'($urandom);
      page[p+i] = page[c+i];
    end
    entry = hash_at(page, c);
    if (!claimed(page, c, word_mode) || !claimed(page, p, word_mode)) begin
      return 0;
    end
    for (int q = c + group_step(word_mode); q < p; q += group_step(word_mode)) begin
      if (hash_at(page, q) == entry && claimed(page, q, word_mode)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // says whether the fault cost the model's stream a match
  function void report_stream(tb_job job);
    byte unsigned written[];
    string verdict;
    if (!job.done || job.record.status != ST_SUCCESS) begin
      return;
    end
    env.mem.read_bytes(64'(job.desc.dst_addr), int'(job.record.out_size), written);
    verdict = written == job.expected_data ? "is the same" : "differs";
    $display("[%0t] %s: %0d bytes, the model's stream has %0d and %s", $time, job.label,
             written.size(), job.expected_data.size(), verdict);
  endfunction

  task run_one(int kind, bit word_mode, string label);
    byte unsigned page[];
    bit [31:0] entries[$];
    string parts[$];
    tb_inject_pkg::word_t mask;
    tb_inject_pkg::word_t value;
    tb_job target;
    int c;
    int p;
    int lane;
    bit found;

    // the pair sits in the middle of the page
    found = 0;
    for (int attempt = 0; attempt < 64 && !found; attempt++) begin
      corpus_next = corpus_of_kind(kind, PAGE_4K, page, corpus_next) + 1;
      c = 1800 + 4 * $urandom_range(32, 0);
      p = c + 256 + 4 * $urandom_range(32, 0);
      found = plant_pair(page, c, p, word_mode);
    end
    if (!found) begin
      tb_report::error($sformatf("%s: no page with a usable entry pair", label));
      return;
    end

    mask = '0;
    value = '0;
    mask[PARITY_BIT-1:0] = '1;
    value[PARITY_BIT-1:0] = {word32(page, c), ENTRY_POS_W'(c)};
    parts = '{"u_dut0.", "u_hash."};
    if (tb_inject_pkg::arm(parts, mask, value, tb_inject_pkg::word_t'(1) << PARITY_BIT) != 16) begin
      tb_report::error("expected 16 hash table banks to arm");
    end

    target = new_compress(0, page, int'(word_mode), tmc_model_pkg::MODEL_BOUND_4K);
    target.label = label;
    target.any_stream = 1;
    run_under_traffic(target);
    must_fire(label);
    report_stream(target);
    lane = tb_inject_pkg::fired_index("g_clane");
    check_counters(0, 1, label);
    read_log(entries);
    check_single_entry(entries, EVENT_PARITY, lane, 0, label);
    check_err_status(0, label);
    env.host[0].write_reg(REG_CNT_PARITY, 0);
  endtask

  virtual task run();
    set_up();
    run_one(CORPUS_HEAP_MIX, 0, "parity error in byte mode");
    run_one(CORPUS_POINTER_SCATTERED, 1, "parity error in word mode");
  endtask
endclass
