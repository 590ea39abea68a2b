class test_decode_causes extends tb_test;
  tb_job jobs[$];
  int causes[$];

  function new(tb_env env);
    super.new(env, "decode_causes");
  endfunction

  function void add(int page_size, const ref byte unsigned out[$], input int cause, string label);
    byte unsigned stream[];
    byte unsigned none[];
    tb_job job;
    to_array(out, stream);
    job = new_decompress(0, stream, none, page_size == PAGE_16K);
    job.label = {name, " ", label};
    jobs.push_back(job);
    causes.push_back(cause);
  endfunction

  // a valid tail, so that a check which passes by mistake meets more input
  static function void put_tail(ref byte unsigned out[$]);
    byte unsigned literals[$];
    random_literals(literals, 20);
    put_last(out, literals);
  endfunction

  // one stream for each rule of the decoder, at both page sizes
  function void build(int page_size);
    byte unsigned out[$];
    byte unsigned literals[$];

    // zero offset, also with a match-length extension behind it
    out.delete();
    random_literals(literals, 8);
    put_sequence(out, literals, 0, 10);
    put_tail(out);
    add(page_size, out, 1, "zero offset");
    out.delete();
    random_literals(literals, 3);
    put_sequence(out, literals, 0, 300);
    put_tail(out);
    add(page_size, out, 1, "zero offset, long match");

    // offset one past the output, in the first and in a later sequence
    out.delete();
    random_literals(literals, 8);
    put_sequence(out, literals, 9, 8);
    put_tail(out);
    add(page_size, out, 2, "offset before start");
    out.delete();
    random_literals(literals, 20);
    put_sequence(out, literals, 4, 10);
    random_literals(literals, 2);
    put_sequence(out, literals, 33, 6);
    put_tail(out);
    add(page_size, out, 2, "offset before start, second sequence");

    // output overrun by literals (checked before the input) and by a match
    out.delete();
    out.push_back(8'hF0);
    put_length(out, page_size + 1 - 15);
    repeat (40) out.push_back(8'($urandom));
    add(page_size, out, 3, "literals past the page");
    out.delete();
    random_literals(literals, 100);
    put_sequence(out, literals, 50, page_size - 100 - 5 + 1);
    put_tail(out);
    add(page_size, out, 3, "match past the end limit");

    // input overrun
    out.delete();
    out.push_back(8'hF0);
    put_length(out, 200 - 15);
    repeat (100) out.push_back(8'($urandom));
    add(page_size, out, 4, "literals past the input");

    // truncated inside the literal extension, before the offset and inside
    // the match extension
    out.delete();
    out.push_back(8'hF0);
    out.push_back(8'd255);
    out.push_back(8'd255);
    add(page_size, out, 5, "truncated literal length");
    out.delete();
    out.push_back(8'h14);
    out.push_back(8'($urandom));
    out.push_back(8'h01);
    add(page_size, out, 5, "truncated offset");
    out.delete();
    out.push_back(8'h1F);
    out.push_back(8'($urandom));
    out.push_back(8'h01);
    out.push_back(8'h00);
    out.push_back(8'd255);
    add(page_size, out, 5, "truncated match length");

    // end of block: short literal-only stream, stream ending after a match,
    // and a match starting past N - 12
    out.delete();
    random_literals(literals, 100);
    put_last(out, literals);
    add(page_size, out, 6, "page not filled");
    out.delete();
    random_literals(literals, 10);
    put_sequence(out, literals, 1, 100);
    add(page_size, out, 6, "stream ends after a match");
    out.delete();
    random_literals(literals, page_size - 11);
    put_sequence(out, literals, 1, 4);
    put_tail(out);
    add(page_size, out, 6, "match starts past N - 12");
  endfunction

  virtual task run();
    bring_up();
    env.set_latency(20, 100);
    env.set_backpressure(80, 80);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
    build(PAGE_4K);
    build(PAGE_16K);
    run_jobs(0, jobs, 2, 2_000_000);

    // the model must read the decoder rules as this test does
    figure($sformatf("%0d streams, one for each decoder rule at each page size", jobs.size()));
    foreach (jobs[i]) begin
      if (jobs[i].expected.status != ST_DECODE_ERR || int'(jobs[i].expected.detail) != causes[i]) begin
        tb_report::error($sformatf(
                         "%s: the model predicts status %0d detail %0d, the rules give cause %0d",
                         jobs[i].describe(),
                         jobs[i].expected.status,
                         jobs[i].expected.detail,
                         causes[i]
                         ));
      end
    end
  endtask
endclass
