class test_parse_bounds extends test_parse_pairs;
  int edge_literals[16] = '{0, 1, 14, 15, 16, 17, 31, 32, 33, 269, 270, 271, 272, 524, 525, 526};
  int edge_lasts[20] = '{5, 6, 7, 8, 14, 15, 16, 17, 31, 32, 33, 269, 270, 271, 272, 524, 525, 526,
                         40, 255};

  function new(tb_env env);
    super.new(env, "parse_bounds");
  endfunction

  function void add_prefix();
    begin_page(PAGE_4K);
    add_sequence(8, 4);
    repeat ($urandom_range(3, 0)) begin
      add_sequence($urandom_range(40, 0), match_lengths[$urandom_range(16, 0)]);
    end
  endfunction

  // sequences up to where the closing match and last literals take over
  function void fill_page(int last, bit need_close);
    int literal_length;
    int match_length;
    begin_page(PAGE_4K);
    add_sequence(8, 4);
    for (int tries = 0; tries < 20;) begin
      literal_length = $urandom_range(7, 0) == 0 ? long_literals[$urandom_range(6, 0)]
                                                  : $urandom_range(40, 0);
      match_length = match_lengths[$urandom_range(18, 0)];
      if (fits(literal_length, match_length, last, need_close)) begin
        add_sequence(literal_length, match_length);
      end else begin
        tries++;
      end
    end
  endfunction

  // one sequence cut short after keep bytes of its own
  function void add_cut(int literal_length, int match_length, int keep, int cause, string what);
    int mark;
    add_prefix();
    mark = out.size();
    add_sequence(literal_length, match_length);
    cut(mark + keep);
    add_corrupt(cause, $sformatf("%s, literal run %0d match %0d", what, literal_length,
                                 match_length));
  endfunction

  virtual task run();
    byte unsigned literals[$];
    int literal_length;
    int head;
    int room;
    int last;
    longint unsigned start;

    start_queues();
    start = env.host[0].cycle();

    // input ends inside the last sequence
    foreach (edge_literals[i]) begin
      literal_length = edge_literals[i];
      head = 1 + extension_bytes(literal_length);
      if (literal_length >= 15) begin
        add_cut(literal_length, 8, 1, 5, "literal extension missing");
      end
      if (literal_length >= 270) begin
        add_cut(literal_length, 8, 2, 5, "literal extension ends in 255");
      end
      if (literal_length > 0) begin
        add_cut(literal_length, match_lengths[i%19], head + literal_length - 1, 4,
                "literal run one byte past the input");
      end
      add_cut(literal_length, match_lengths[(i+5)%19], head + literal_length, 6,
              "input ends before the offset");
      add_cut(literal_length, match_lengths[(i+11)%19], head + literal_length + 1, 5,
              "input ends inside the offset");
      add_cut(literal_length, i % 2 == 0 ? 19 : 273, head + literal_length + 2, 5,
              "match extension missing");
      add_cut(literal_length, 274, head + literal_length + 3, 5, "match extension ends in 255");
    end

    foreach (edge_lasts[i]) begin
      last = edge_lasts[i];

      // last literal run one byte past the page, and one byte past the input
      fill_page(last, 0);
      room = page_size - last - decoded.size();
      if (room > 0) begin
        add_sequence(0, room);
      end
      random_literals(literals, last + 1);
      put_last(out, literals);
      add_corrupt(3, $sformatf("last literal run %0d, one byte past the page", last + 1));

      fill_page(last, 0);
      end_page(last);
      cut(out.size() - 1);
      add_corrupt(4, $sformatf("last literal run %0d, one byte past the input", last));

      // closing match one byte past the page, with nothing behind it
      fill_page(last, 1);
      add_sequence(0, page_size - decoded.size() + 1);
      add_corrupt(3, $sformatf("closing match one byte past the page, last %0d", last));
    end

    // closing match one byte past N - 5, then four literals
    for (int k = 0; k < 4; k++) begin
      fill_page(5, 1);
      add_sequence(0, page_size - 4 - decoded.size());
      random_literals(literals, 4);
      put_last(out, literals);
      add_corrupt(3, "closing match ends at N - 4");
    end

    run_jobs(0, jobs, 2, 4_000_000);
    check_model();
    figure($sformatf("%0d broken streams, each with its cause from the rules, %0d cycles",
                     jobs.size(), env.host[0].cycle() - start));
  endtask
endclass
