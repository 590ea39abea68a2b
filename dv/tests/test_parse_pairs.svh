class test_parse_pairs extends tb_test;
  tb_job jobs[$];
  int causes[$];
  int built;

  // stream and page of the writer
  byte unsigned out[$];
  byte unsigned decoded[$];
  int page_size;

  int long_literals[7] = '{269, 270, 271, 272, 524, 525, 526};
  int match_lengths[19] = '{4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 273, 274};

  function new(tb_env env, string name = "parse_pairs");
    super.new(env, name);
  endfunction

  function void begin_page(int size);
    out.delete();
    decoded.delete();
    page_size = size;
  endfunction

  function int pick_offset(int produced);
    int limit;
    limit = produced < 65535 ? produced : 65535;
    case ($urandom_range(2, 0))
      0: return $urandom_range(limit < 16 ? limit : 16, 1);
      1: return $urandom_range(limit < 40 ? limit : 40, 1);
      default: return $urandom_range(limit, 1);
    endcase
  endfunction

  // the match is copied byte by byte, so overlapping offsets repeat the history
  function void add_sequence(int literal_length, int match_length);
    byte unsigned literals[$];
    int offset;
    int start;
    random_literals(literals, literal_length);
    foreach (literals[i]) begin
      decoded.push_back(literals[i]);
    end
    offset = pick_offset(decoded.size());
    put_sequence(out, literals, offset, match_length);
    start = decoded.size() - offset;
    for (int i = 0; i < match_length; i++) begin
      decoded.push_back(decoded[start+i]);
    end
  endfunction

  // Room is left for a closing match of at least 4 bytes that starts at or
  // before N - 12, unless the sequence ends exactly where the last literals
  // begin. need_close forbids that exact fit.
  function bit fits(int literal_length, int match_length, int last, bit need_close = 0);
    int room;
    room = page_size - last - (decoded.size() + literal_length + match_length);
    if (decoded.size() + literal_length > page_size - 12) begin
      return 0;
    end
    if (room == 0 && !need_close) begin
      return 1;
    end
    return room >= (last < 8 ? 12 - last : 4);
  endfunction

  // closing match to N - last, then the literal-only last sequence
  function void end_page(int last);
    byte unsigned literals[$];
    int room;
    room = page_size - last - decoded.size();
    if (room > 0) begin
      add_sequence(0, room);
    end
    random_literals(literals, last);
    put_last(out, literals);
    foreach (literals[i]) begin
      decoded.push_back(literals[i]);
    end
  endfunction

  function void cut(int length);
    while (out.size() > length) begin
      void'(out.pop_back());
    end
  endfunction

  function int extension_bytes(int length);
    return length < 15 ? 0 : (length - 15) / 255 + 1;
  endfunction

  // Start offsets and stream ends take turns stepping through the 32 byte
  // lanes of a beat, so both meet every lane once 64 jobs are built.
  function int source_offset(int length);
    int lane;
    lane = (built / 2) % 32;
    built++;
    if (built % 2 == 0) begin
      lane = ((lane - length) % 32 + 32) % 32;
    end
    return lane + 32 * $urandom_range(1, 0);
  endfunction

  // a good page, checked against the writer by the lz4 library first
  function void add_page(string label);
    byte unsigned stream[];
    byte unsigned page[];
    byte unsigned lz4_page[];
    int produced;
    to_array(out, stream);
    to_array(decoded, page);
    produced = tb_ref::lz4_decompress(stream, page_size, lz4_page);
    if (page.size() != page_size || produced != page_size || lz4_page != page) begin
      tb_report::error($sformatf("%s: writer made %0d bytes, the lz4 library decodes %0d%s",
                                 label, page.size(), produced,
                                 produced == page_size ? " that differ" : ""));
      return;
    end
    jobs.push_back(new_decompress(0, stream, page, page_size == PAGE_16K, 1,
                                  source_offset(stream.size())));
    jobs[$].label = {name, " ", label};
    causes.push_back(0);
  endfunction

  // a broken stream, which the lz4 library must refuse as well
  function void add_corrupt(int cause, string label);
    byte unsigned stream[];
    byte unsigned none[];
    byte unsigned lz4_page[];
    to_array(out, stream);
    if (tb_ref::lz4_decompress(stream, page_size, lz4_page) == page_size) begin
      tb_report::error($sformatf("%s: the lz4 library accepts the broken stream", label));
    end
    jobs.push_back(new_decompress(0, stream, none, page_size == PAGE_16K, 1,
                                  source_offset(stream.size())));
    jobs[$].label = {name, " ", label};
    causes.push_back(cause);
  endfunction

  // An Euler circuit of the complete graph on the literal lengths, loops
  // included, places every ordered pair side by side exactly once.
  function void pair_walk(ref int walk[$]);
    int lengths[$];
    int successors[64][$];
    int used[64];
    int stack[$];
    int node;
    for (int length = 0; length <= 40; length++) begin
      lengths.push_back(length);
    end
    foreach (long_literals[i]) begin
      lengths.push_back(long_literals[i]);
    end
    foreach (lengths[from]) begin
      foreach (lengths[to]) begin
        successors[from].push_back(to);
      end
      used[from] = 0;
    end

    walk.delete();
    stack.push_back(0);
    while (stack.size() > 0) begin
      node = stack[$];
      if (used[node] < successors[node].size()) begin
        stack.push_back(successors[node][used[node]]);
        used[node]++;
      end else begin
        walk.push_front(lengths[node]);
        void'(stack.pop_back());
      end
    end
  endfunction

  // the model must read the decoder rules as this test does
  function void check_model();
    foreach (jobs[i]) begin
      if ((causes[i] == 0 && jobs[i].expected.status != ST_SUCCESS)
          || (causes[i] != 0 && (jobs[i].expected.status != ST_DECODE_ERR
                                 || int'(jobs[i].expected.detail) != causes[i]))) begin
        tb_report::error($sformatf("%s: the model predicts status %0d detail %0d, the rules give cause %0d",
                                   jobs[i].describe(), jobs[i].expected.status,
                                   jobs[i].expected.detail, causes[i]));
      end
      if (!jobs[i].done) begin
        tb_report::error($sformatf("%s: no record", jobs[i].describe()));
      end
    end
  endfunction

  task start_queues();
    bring_up();
    env.set_latency(20, 120);
    env.set_backpressure(75, 75);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end
  endtask

  virtual task run();
    int walk[$];
    int last_lengths[$];
    int index;
    int placed;
    int pages;
    int sequences;
    longint unsigned start;

    start_queues();
    start = env.host[0].cycle();
    for (int length = 5; length <= 40; length++) begin
      last_lengths.push_back(length);
    end
    foreach (long_literals[i]) begin
      last_lengths.push_back(long_literals[i]);
    end
    pair_walk(walk);
    if (walk.size() != (41 + $size(long_literals)) ** 2 + 1) begin
      tb_report::error($sformatf("the walk has %0d runs, not one for each pair", walk.size()));
    end

    // The walk runs twice with the match lengths shifted, first with a slow
    // memory that starves the parser and then with one that keeps it fed. A
    // page that cannot take the next run starts again from the run before it,
    // after an 8-literal lead that gives the first offsets some history.
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        env.set_latency(1, 4);
        env.set_backpressure(100, 100);
      end
      jobs.delete();
      causes.delete();
      index = 0;
      while (index < walk.size()) begin
        int last;
        last = last_lengths[pages%last_lengths.size()];
        begin_page(PAGE_4K);
        add_sequence(8, 4);
        if (index > 0) begin
          add_sequence(walk[index-1], match_lengths[(index-1+7*pass)%19]);
        end
        placed = 0;
        while (index < walk.size() && fits(walk[index], match_lengths[(index+7*pass)%19], last)) begin
          add_sequence(walk[index], match_lengths[(index+7*pass)%19]);
          index++;
          placed++;
        end
        if (placed == 0) begin
          tb_report::error($sformatf("literal run %0d fits on no page", walk[index]));
          break;
        end
        sequences += placed;
        end_page(last);
        add_page($sformatf("pass %0d page %0d last %0d", pass, pages, last));
        pages++;
      end
      run_jobs(0, jobs, 2, 4_000_000);
      check_model();
    end

    figure($sformatf("%0d literal runs in a walk of %0d, on %0d pages, %0d cycles", sequences,
                     walk.size(), pages, env.host[0].cycle() - start));
  endtask
endclass
