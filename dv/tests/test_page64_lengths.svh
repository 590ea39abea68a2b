class test_page64_lengths extends page64_stream_base;
  function new(tb_env env);
    super.new(env, "page64_lengths");
  endfunction

  // streams the decoder must take: one sequence of the given literal or match
  // length, the rest of the page as short sequences around it
  function void build_streams();
    byte unsigned out[$];
    byte unsigned literals[$];
    int literal_edges[2] = '{65294, 65295};
    int match_edges[2] = '{65298, 65299};

    foreach (literal_edges[i]) begin
      out.delete();
      random_literals(literals, literal_edges[i]);
      put_sequence(out, literals, 40000 + $urandom_range(20000, 0), 200);
      random_literals(literals, PAGE_64K - literal_edges[i] - 200);
      put_last(out, literals);
      add_stream(out, PAGE_64K, $sformatf("literal run %0d", literal_edges[i]));

      out.delete();
      random_literals(literals, 16);
      put_sequence(out, literals, 16, PAGE_64K - 16 - literal_edges[i]);
      random_literals(literals, literal_edges[i]);
      put_last(out, literals);
      add_stream(out, PAGE_64K, $sformatf("last literal run %0d", literal_edges[i]));
    end

    // offsets 1 and 16 after a short head, and a match that ends on N - 5
    foreach (match_edges[i]) begin
      for (int offset = 1; offset <= 16; offset += 15) begin
        out.delete();
        random_literals(literals, 16);
        put_sequence(out, literals, offset, match_edges[i]);
        random_literals(literals, PAGE_64K - 16 - match_edges[i]);
        put_last(out, literals);
        add_stream(out, PAGE_64K, $sformatf("match %0d offset %0d", match_edges[i], offset));
      end
      out.delete();
      random_literals(literals, PAGE_64K - 5 - match_edges[i]);
      put_sequence(out, literals, literals.size(), match_edges[i]);
      random_literals(literals, 5);
      put_last(out, literals);
      add_stream(out, PAGE_64K, $sformatf("match %0d to N - 5", match_edges[i]));
    end

    // the longest fields a 64 KB page allows
    out.delete();
    random_literals(literals, PAGE_64K);
    put_last(out, literals);
    add_stream(out, PAGE_64K, "literal run 65536");
    out.delete();
    random_literals(literals, 1);
    put_sequence(out, literals, 1, PAGE_64K - 6);
    random_literals(literals, 5);
    put_last(out, literals);
    add_stream(out, PAGE_64K, "match 65530");
  endfunction

  // A page whose model stream holds the wanted field, and the model's stream
  // decompressed beside it. kind: 0 first literal run, 1 last literal run,
  // 2 match length.
  function void add_page(int kind, int length, int word_mode);
    byte unsigned page[];
    byte unsigned stream[];
    int literal_lengths[$];
    int offsets[$];
    int match_lengths[$];
    int found;
    tb_job job;
    string label;
    label = $sformatf("%s %0d, %s mode", kind == 0 ? "literal run" : kind == 1 ?
                      "last literal run" : "match", length, word_mode ? "word" : "byte");

    // a random page holds a chance 4-byte match about once in 16, so draw again
    for (int attempt = 0; attempt < 8; attempt++) begin
      case (kind)
        0: periodic_page(PAGE_64K, length, 100, PAGE_64K, page);
        1: periodic_page(PAGE_64K, 16, 16, PAGE_64K - length, page);
        default: periodic_page(PAGE_64K, 16, 16, 16 + length, page);
      endcase
      void'(tb_ref::compress(page, word_mode[0], PAGE_64K, stream));
      sequences(stream, literal_lengths, offsets, match_lengths);
      case (kind)
        0: found = literal_lengths.size() > 0 ? literal_lengths[0] : -1;
        1: found = literal_lengths.size() > 0 ? literal_lengths[$] : -1;
        default: found = match_lengths.size() > 0 ? match_lengths[0] : -1;
      endcase
      if (found == length) begin
        break;
      end
    end
    if (found != length) begin
      tb_report::error($sformatf("%s: the model's stream has %0d instead", label, found));
    end
    job = new_compress(0, page, word_mode);
    job.label = {name, " ", label};
    jobs.push_back(job);
    job = decompress_job(0, stream, page, PAGE_64K);
    job.label = {name, " ", label, ", model stream"};
    jobs.push_back(job);
  endfunction

  // one 16-byte record with unequal halves, 4,096 times: position 16
  // matches position 0 up to the end limit
  function void add_record_page(int word_mode);
    byte unsigned page[];
    byte unsigned record[];
    byte unsigned stream[];
    int literal_lengths[$];
    int offsets[$];
    int match_lengths[$];
    tb_job job;
    random_page(16, record);
    record[8] = record[0] ^ 8'h01;
    page = new[PAGE_64K];
    foreach (page[i]) begin
      page[i] = record[i % 16];
    end
    void'(tb_ref::compress(page, word_mode[0], PAGE_64K, stream));
    sequences(stream, literal_lengths, offsets, match_lengths);
    if (largest(match_lengths) < 65299) begin
      tb_report::error($sformatf("record page: the model's longest match is %0d",
                                 largest(match_lengths)));
    end
    job = new_compress(0, page, word_mode);
    job.label = {name, " 16-byte record page"};
    jobs.push_back(job);
    job = decompress_job(0, stream, page, PAGE_64K);
    job.label = {name, " 16-byte record page, model stream"};
    jobs.push_back(job);
  endfunction

  virtual task run();
    // word mode takes whole words, so its edges are the multiples of 4 on
    // either side of the 255-byte count reaching 256
    int byte_literal_edges[2] = '{65294, 65295};
    int byte_match_edges[2] = '{65298, 65299};
    int word_literal_edges[2] = '{65292, 65296};
    int word_match_edges[2] = '{65296, 65300};

    watchdog_limit = 4_000_000;
    bring_up();
    env.set_latency(20, 120);
    env.set_backpressure(80, 80);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end

    build_streams();
    for (int kind = 0; kind < 2; kind++) begin
      foreach (byte_literal_edges[i]) begin
        add_page(kind, byte_literal_edges[i], 0);
        add_page(kind, word_literal_edges[i], 1);
      end
    end
    foreach (byte_match_edges[i]) begin
      add_page(2, byte_match_edges[i], 0);
      add_page(2, word_match_edges[i], 1);
    end
    add_record_page(0);
    add_record_page(1);

    run_jobs(0, jobs, 2, 3_000_000);
    check_done();
    figure($sformatf("%0d jobs of 64 KB pages at the 255-byte count edges", jobs.size()));
  endtask
endclass
