class test_corners extends tb_test;
  tb_job jobs[$];

  function new(tb_env env);
    super.new(env, "corners");
  endfunction

  // one sequence with the given lengths, then a match to N - 5 and five literals
  function void edge_stream(int literal_length, int match_length, int page_size,
                            ref byte unsigned stream[]);
    byte unsigned out[$];
    byte unsigned literals[$];
    int produced;
    random_literals(literals, literal_length);
    put_sequence(out, literals, 1 + $urandom_range(literal_length - 1, 0), match_length);
    produced = literal_length + match_length;
    random_literals(literals, 3);
    put_sequence(out, literals, 7, page_size - 5 - produced - 3);
    random_literals(literals, 5);
    put_last(out, literals);
    to_array(out, stream);
  endfunction

  // short literal runs and overlapping matches at every phase of a 16-byte copy
  function void overlap_stream(int page_size, int phase, ref byte unsigned stream[]);
    byte unsigned out[$];
    byte unsigned literals[$];
    int produced;
    int offset;
    int length;
    random_literals(literals, 16 + phase);
    put_sequence(out, literals, 1, 17 + 2 * phase);
    produced = 16 + phase + 17 + 2 * phase;
    for (int k = 0; ; k++) begin
      offset = 1 + k % 15;
      length = 4 + $urandom_range(44, 0);
      random_literals(literals, k % 3);
      if (offset > produced || produced + literals.size() + length > page_size - 5
          || produced + literals.size() > page_size - 12) begin
        break;
      end
      put_sequence(out, literals, offset, length);
      produced += literals.size() + length;
    end
    if (page_size - 12 >= produced && page_size - 5 - produced >= 4) begin
      literals.delete();
      put_sequence(out, literals, 1, page_size - 5 - produced);
      produced = page_size - 5;
    end
    random_literals(literals, page_size - produced);
    put_last(out, literals);
    to_array(out, stream);
  endfunction

  function void add_stream(const ref byte unsigned stream[], input int page_size);
    byte unsigned page[];
    int produced;
    produced = tb_ref::lz4_decompress(stream, page_size, page);
    if (produced != page_size) begin
      tb_report::error($sformatf("hand-built stream decodes to %0d bytes in the lz4 library",
                                 produced));
      return;
    end
    jobs.push_back(new_decompress(0, stream, page, page_size == PAGE_16K));
  endfunction

  // a page of period n gives one literal run of n, because backward extension
  // takes the match back to the start of the second period. A copy of the head
  // gives one match as long as the copy. The search ends when the model's
  // stream has the wanted length.
  function bit find_page(bit literal_edge, int target, ref byte unsigned page[]);
    byte unsigned stream[];
    byte unsigned head[];
    int literal_lengths[$];
    int match_lengths[$];
    for (int step = 0; step <= 24; step++) begin
      int guess;
      guess = step % 2 == 1 ? target + (step + 1) / 2 : target - step / 2;
      if (guess < 1) begin
        continue;
      end
      page = new[PAGE_4K];
      random_page(PAGE_4K, head);
      if (literal_edge) begin
        foreach (page[i]) begin
          page[i] = head[i % guess];
        end
      end else begin
        foreach (page[i]) begin
          page[i] = i < 512 + guess + 16 ? head[i] : 8'h00;
        end
        for (int i = 0; i < guess; i++) begin
          page[512 + i] = page[i];
        end
      end
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      parse(stream, literal_lengths, match_lengths);
      foreach (literal_lengths[i]) begin
        if (literal_edge && literal_lengths[i] == target) begin
          return 1;
        end
      end
      foreach (match_lengths[i]) begin
        if (!literal_edge && match_lengths[i] == target) begin
          return 1;
        end
      end
    end
    tb_report::error($sformatf("no page found whose stream has %s length %0d",
                               literal_edge ? "literal" : "match", target));
    return 0;
  endfunction

  virtual task run();
    byte unsigned stream[];
    byte unsigned page[];
    int literal_edges[4] = '{14, 15, 270, 271};
    int match_edges[4] = '{18, 19, 273, 274};
    int size;
    bit [63:0] word;

    bring_up();
    env.host[0].setup_queue(0, 5, 5);
    env.host[0].setup_queue(1, 5, 5);

    // length edges in the decoder
    foreach (literal_edges[i]) begin
      foreach (match_edges[j]) begin
        edge_stream(literal_edges[i], match_edges[j], PAGE_4K, stream);
        add_stream(stream, PAGE_4K);
      end
    end
    edge_stream(271, 274, PAGE_16K, stream);
    add_stream(stream, PAGE_16K);

    // overlapping copies at offsets 1 to 15, starting at every phase
    for (int phase = 0; phase < 16; phase++) begin
      overlap_stream(phase % 4 == 3 ? PAGE_16K : PAGE_4K, phase, stream);
      add_stream(stream, phase % 4 == 3 ? PAGE_16K : PAGE_4K);
    end

    // length edges in the encoder, in both modes
    foreach (literal_edges[i]) begin
      if (find_page(1, literal_edges[i], page)) begin
        jobs.push_back(new_compress(0, page, 0));
        jobs.push_back(new_compress(0, page, 1));
      end
    end
    foreach (match_edges[i]) begin
      if (find_page(0, match_edges[i], page)) begin
        jobs.push_back(new_compress(0, page, 0));
        jobs.push_back(new_compress(0, page, 1));
      end
    end

    // output on the limit, one under and one over
    void'(corpus_of_kind(CORPUS_STRUCTURE, PAGE_4K, page));
    for (int mode = 0; mode < 2; mode++) begin
      void'(tb_ref::compress(page, mode[0], PAGE_4K, stream));
      size = stream.size();
      jobs.push_back(new_compress(0, page, mode, size));
      jobs.push_back(new_compress(0, page, mode, size - 1));
      jobs.push_back(new_compress(0, page, mode, size + 1));
      jobs[jobs.size() - 3].label = "on the limit";
      jobs[jobs.size() - 2].label = "one over";
    end

    // zero, same-filled and nearly same-filled pages
    page = new[PAGE_4K];
    jobs.push_back(new_compress(0, page, 0));
    page = new[PAGE_16K];
    jobs.push_back(new_compress(0, page, 1));
    word = {$urandom, $urandom};
    for (int size_index = 0; size_index < 2; size_index++) begin
      page = new[size_index == 0 ? PAGE_4K : PAGE_16K];
      foreach (page[i]) begin
        page[i] = word[8*(i%8)+:8];
      end
      jobs.push_back(new_compress(0, page, size_index));
      page[page.size() - 1] ^= 8'h01;
      jobs.push_back(new_compress(0, page, size_index));
    end

    run_jobs(0, jobs, 2, 2_000_000);
    foreach (jobs[i]) begin
      if (jobs[i].done && jobs[i].label == "on the limit" && jobs[i].record.status != ST_SUCCESS) begin
        tb_report::error("output exactly on the limit was not a success");
      end
      if (jobs[i].done && jobs[i].label == "one over"
          && jobs[i].record.status != ST_INCOMPRESSIBLE) begin
        tb_report::error("output one byte over the limit was not incompressible");
      end
    end
  endtask
endclass
