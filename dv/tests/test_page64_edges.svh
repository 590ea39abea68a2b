class test_page64_edges extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_edges");
  endfunction

  // a valid tail, so that a check which passes by mistake meets more input
  static function void put_tail(ref byte unsigned out[$]);
    byte unsigned literals[$];
    random_literals(literals, 20);
    put_last(out, literals);
  endfunction

  // one literal run of count bytes, to move the output past the old page sizes
  static function void put_run(ref byte unsigned out[$], input int count, int offset,
                               int match_length);
    byte unsigned literals[$];
    random_literals(literals, count);
    put_sequence(out, literals, offset, match_length);
  endfunction

  function void build_causes();
    byte unsigned out[$];
    byte unsigned literals[$];

    // zero offset past 32 KB, and with a match extension behind it
    out.delete();
    put_run(out, 40000, 0, 10);
    put_tail(out);
    add_broken(out, PAGE_64K, 1, "zero offset at 40000");
    out.delete();
    put_run(out, 65000, 0, 300);
    put_tail(out);
    add_broken(out, PAGE_64K, 1, "zero offset at 65000, long match");

    // offset one past the output, and offset 65,535, whose streams carry no
    // tail because a tail would take them past the bound
    out.delete();
    put_run(out, 40000, 40001, 8);
    put_tail(out);
    add_broken(out, PAGE_64K, 2, "offset 40001 at 40000");
    out.delete();
    put_run(out, 65534, 65535, 4);
    add_broken(out, PAGE_64K, 2, "offset 65535 at 65534");
    out.delete();
    put_run(out, 65535, 65535, 4);
    add_broken(out, PAGE_64K, 6, "offset 65535 at 65535, past N - 12");
    out.delete();
    put_run(out, 32768, 4, 10);
    put_run(out, 2, 32781, 6);
    put_tail(out);
    add_broken(out, PAGE_64K, 2, "offset 32781 at 32780");
    out.delete();
    put_run(out, 20000, 40000, 6);
    put_tail(out);
    add_broken(out, PAGE_64K, 2, "offset 40000 at 20000");

    // output overrun: literals one past the page, from the start and from
    // 40,000, and a match that ends at N - 4
    out.delete();
    out.push_back(8'hF0);
    put_length(out, PAGE_64K + 1 - 15);
    repeat (40) out.push_back(8'($urandom));
    add_broken(out, PAGE_64K, 3, "literals 65537");
    out.delete();
    put_run(out, 40000, 1000, 4);
    out.push_back(8'hF0);
    put_length(out, PAGE_64K - 40004 + 1 - 15);
    repeat (40) out.push_back(8'($urandom));
    add_broken(out, PAGE_64K, 3, "literals one past the page from 40004");
    out.delete();
    put_run(out, 65000, 30000, PAGE_64K - 4 - 65000);
    put_tail(out);
    add_broken(out, PAGE_64K, 3, "match to N - 4");

    // input overrun: the whole literal page stated one byte short, and cut
    // to 65,537 bytes, whose length has bit 16 set and little below it
    out.delete();
    random_literals(literals, PAGE_64K);
    put_last(out, literals);
    void'(out.pop_back());
    add_broken(out, PAGE_64K, 4, "literal page one byte short");
    while (out.size() > 65537) void'(out.pop_back());
    add_broken(out, PAGE_64K, 4, "literal page cut to 65537 bytes");

    // truncated past 64 KB of input: inside the offset, inside the match
    // length, inside a literal length
    out.delete();
    random_literals(literals, 65520);
    put_last(out, literals);
    out.push_back(8'h10);
    add_broken(out, PAGE_64K, 5, "truncated offset at 65779");
    out.delete();
    out.push_back(8'hFF);
    put_length(out, 65500 - 15);
    random_literals(literals, 65500);
    foreach (literals[i]) out.push_back(literals[i]);
    out.push_back(8'd100);
    out.push_back(8'd0);
    out.push_back(8'd255);
    out.push_back(8'd255);
    add_broken(out, PAGE_64K, 5, "truncated match length past 65536");
    out.delete();
    random_literals(literals, 65520);
    put_sequence(out, literals, 3000, 4);
    out.push_back(8'hF0);
    out.push_back(8'd255);
    add_broken(out, PAGE_64K, 5, "truncated literal length past 65536");

    // end of block: the page one byte short, a stream that ends after a
    // match past 32 KB, and a match at N - 11
    out.delete();
    random_literals(literals, PAGE_64K - 1);
    put_last(out, literals);
    add_broken(out, PAGE_64K, 6, "page one byte short");
    out.delete();
    put_run(out, 40000, 100, 100);
    add_broken(out, PAGE_64K, 6, "stream ends after a match at 40100");
    out.delete();
    put_run(out, PAGE_64K - 11, 100, 4);
    put_tail(out);
    add_broken(out, PAGE_64K, 6, "match at N - 11");

    // good streams on the same edges: the whole literal page, whose length
    // needs bit 16, and a match at N - 12 that ends on N - 5
    out.delete();
    random_literals(literals, PAGE_64K);
    put_last(out, literals);
    add_stream(out, PAGE_64K, "literal page of 65794 bytes");
    out.delete();
    put_run(out, PAGE_64K - 12, 65524, 7);
    random_literals(literals, 5);
    put_last(out, literals);
    add_stream(out, PAGE_64K, "match at N - 12 to N - 5");
  endfunction

  // a compression whose ending the rules give; the model must agree
  function void add_compress(const ref byte unsigned page[], input int word_mode, int limit,
                             status_e status, string label);
    byte unsigned stream[];
    tb_job job;
    int model_status;
    label = $sformatf("%s, %s mode, limit %0d", label, word_mode ? "word" : "byte", limit);
    model_status = tb_ref::compress(page, word_mode[0], limit, stream);
    if (model_status != int'(status)) begin
      tb_report::error($sformatf("%s: the model gives status %0d, the rules give %0d", label,
                                 model_status, status));
    end
    job = new_compress(0, page, word_mode, limit);
    job.label = {name, " ", label};
    jobs.push_back(job);
  endfunction

  // the model's size as the limit, one under and one over
  function void add_limits(const ref byte unsigned page[], input int word_mode, string label);
    byte unsigned stream[];
    int size;
    void'(tb_ref::compress(page, word_mode[0], BOUND_64K, stream));
    size = stream.size();
    add_compress(page, word_mode, size - 1, ST_INCOMPRESSIBLE, label);
    add_compress(page, word_mode, size, ST_SUCCESS, label);
    if (size < BOUND_64K) begin
      add_compress(page, word_mode, size + 1, ST_SUCCESS, label);
    end
  endfunction

  function void build_limits();
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    bit [63:0] word;

    for (int index = 3; index < 40; index++) begin
      void'(corpus_page(index, PAGE_64K, page));
      if (tb_ref::compress(page, 0, BOUND_64K, stream) == int'(ST_SUCCESS)
          && stream.size() < PAGE_64K / 2) begin
        break;
      end
    end
    add_limits(page, 0, "corpus page");
    add_limits(page, 1, "corpus page");
    random_page(PAGE_64K, page);
    add_limits(page, 0, "random page");
    add_compress(page, 1, BOUND_64K, ST_SUCCESS, "random page at the bound");

    // zero, same-filled, and same-filled but for the last byte
    page = new[PAGE_64K];
    add_compress(page, 0, PAGE_64K, ST_PATTERN, "zero page");
    add_compress(page, 1, 16, ST_PATTERN, "zero page");
    word = {$urandom, $urandom};
    foreach (page[i]) begin
      page[i] = word[8*(i%8)+:8];
    end
    add_compress(page, 0, BOUND_64K, ST_PATTERN, "same-filled page");
    add_compress(page, 1, 64, ST_PATTERN, "same-filled page");
    page[PAGE_64K - 1] ^= 8'h01;
    for (int mode = 0; mode < 2; mode++) begin
      add_compress(page, mode, PAGE_64K, ST_SUCCESS, "same-filled page but the last byte");
      void'(tb_ref::compress(page, mode[0], PAGE_64K, stream));
      job = decompress_job(0, stream, page, PAGE_64K);
      job.label = {name, " same-filled page but the last byte, model stream"};
      jobs.push_back(job);
    end
  endfunction

  virtual task run();
    watchdog_limit = 4_000_000;
    bring_up();
    env.set_latency(20, 120);
    env.set_backpressure(80, 80);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
    build_causes();
    build_limits();
    run_jobs(0, jobs, 2, 3_000_000);
    check_done();
    figure($sformatf("%0d jobs at the 64 KB edges", jobs.size()));
  endtask
endclass
