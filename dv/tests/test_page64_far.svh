class test_page64_far extends page64_stream_base;
  // margin for the stream's head and tail in the timing compare
  localparam int TIMING_SLACK = 32;

  int library_offsets[$];
  // match lengths shared by the bank streams, so that streams with the same
  // start hold the same sequences and differ only in their offsets
  int bank_lengths[$];
  int bank_counts[$];
  longint unsigned bank_cycles[$];

  function new(tb_env env);
    super.new(env, "page64_far");
  endfunction

  // Random blocks near the page start are copied near its end, with zero
  // runs between them. The library inserts few positions inside a run, so
  // the hash entries of the early blocks survive and it takes the far
  // matches. A copy can start no later than N - 12, so the largest offset
  // in a 64 KB page is 65,524.
  function void add_library_page(int copies, int last_start);
    byte unsigned page[];
    byte unsigned block[];
    byte unsigned stream[];
    int literal_lengths[$];
    int offsets[$];
    int match_lengths[$];
    int length;
    int source;
    int target;
    tb_job job;
    page = new[PAGE_64K];
    for (int k = 0; k < copies; k++) begin
      length = k == 0 ? 7 : 24 + 8 * k;
      source = 64 * k;
      target = k == 0 ? last_start : last_start - 512 * k;
      block = new[length];
      foreach (block[i]) begin
        block[i] = 8'($urandom_range(255, 1));
        page[source + i] = block[i];
        page[target + i] = block[i];
      end
    end
    if (tb_ref::lz4_compress(page, stream) <= 0) begin
      tb_report::error("the lz4 library did not compress a far-copy page");
      return;
    end
    sequences(stream, literal_lengths, offsets, match_lengths);
    library_offsets.push_back(largest(offsets));
    job = decompress_job(0, stream, page, PAGE_64K);
    job.label = $sformatf("%s library far copies to %0d", name, last_start);
    jobs.push_back(job);
  endfunction

  // Short sequences whose matches read copy A's same bank in one cycle. Each
  // has one literal and a 4-byte to 7-byte match, so no extension byte, and
  // the parser takes two of them a cycle. Each source starts in the first
  // 49 bytes of a 64-byte line at or above 16 KB with the line parity given,
  // so that even a 16-byte read stays in that line, and both far reads of a
  // cycle need the same bank of copy A. mode 0: even lines,
  // 1: odd lines, 2: even then odd, 3: one at or above 16 KB and one below,
  // 4: both below 16 KB, 5: sources across the 16 KB line, 6: sources that
  // span two lines, 7: sources in the top 512 bytes of the page.
  function int far_source(int mode, int index, int position, int length);
    int lines;
    int line;
    int parity;
    int low;
    int start;
    lines = (position - 320) / 64;
    parity = mode == 1 ? 1 : mode == 2 ? index % 2 : 0;
    low = mode == 7 ? 65024 / 64 : 256;
    if (mode == 4 || (mode == 3 && index % 2 == 1)) begin
      line = $urandom_range(254, 2);
    end else begin
      line = $urandom_range(lines, low);
    end
    if (line % 2 != parity) begin
      line = line > low ? line - 1 : line + 1;
    end
    case (mode)
      5: start = 16384 - $urandom_range(length - 1, 1);
      6: start = 64 * line + 64 - $urandom_range(length - 1, 1);
      default: start = 64 * line + $urandom_range(48, 0);
    endcase
    return start;
  endfunction

  function void add_bank_stream(int mode);
    byte unsigned out[$];
    byte unsigned literals[$];
    int position;
    int length;
    int source;
    int count;
    string names[8] = '{"even lines", "odd lines", "even then odd", "one below 16 KB",
                         "both below 16 KB", "across 16 KB", "two lines each",
                         "top of the page"};

    // history to 24 KB, or to 320 bytes past the top rows of the banks
    random_literals(literals, mode == 7 ? 65024 + 320 : 24576);
    put_sequence(out, literals, 1000, 4);
    position = literals.size() + 4;
    while (position + 1 + 7 <= PAGE_64K - 16) begin
      if (count == bank_lengths.size()) begin
        bank_lengths.push_back(4 + $urandom_range(3, 0));
      end
      length = bank_lengths[count];
      source = far_source(mode, count, position + 1, length);
      random_literals(literals, 1);
      put_sequence(out, literals, position + 1 - source, length);
      position += 1 + length;
      count++;
    end
    random_literals(literals, PAGE_64K - position);
    put_last(out, literals);
    bank_counts.push_back(count);
    add_stream(out, PAGE_64K, $sformatf("far matches, %s (%0d)", names[mode], count));
  endfunction

  // Against the stream with both reads below 16 KB (mode 4), a stream whose
  // every far read reaches copy A (modes 0, 1, 2, 5 and 6) must take longer,
  // by at most one cycle for each pair of its far matches, and the stream with
  // one read of a pair above 16 KB (mode 3) swaps copies and keeps the timing.
  function void check_bank_timing();
    int copy_a_modes[5] = '{0, 1, 2, 5, 6};
    int mode;
    int pairs;
    longint signed added;
    for (int m = 0; m < 7; m++) begin
      if (bank_counts[m] != bank_counts[4]) begin
        tb_report::error($sformatf("%s: %0d sequences against %0d in the stream below 16 KB",
                                   jobs[m].label, bank_counts[m], bank_counts[4]));
        return;
      end
    end
    foreach (copy_a_modes[i]) begin
      mode = copy_a_modes[i];
      pairs = (bank_counts[mode] + 1) / 2;
      added = longint'(bank_cycles[mode]) - longint'(bank_cycles[4]);
      if (added <= 0 || added > longint'(pairs + TIMING_SLACK)) begin
        tb_report::error($sformatf("%s: %0d cycles more than both reads below 16 KB, expected 1 to %0d (%0d pairs of far reads in copy A and %0d of slack)",
                                   jobs[mode].label, added, pairs + TIMING_SLACK, pairs,
                                   TIMING_SLACK));
      end
    end
    added = longint'(bank_cycles[3]) - longint'(bank_cycles[4]);
    if (added > TIMING_SLACK || added < -TIMING_SLACK) begin
      tb_report::error($sformatf("%s: %0d cycles more than both reads below 16 KB, expected at most %0d either way",
                                 jobs[3].label, added, TIMING_SLACK));
    end
  endfunction

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    int literal_lengths[$];
    int offsets[$];
    int match_lengths[$];
    tb_job job;
    longint unsigned start;

    watchdog_limit = 4_000_000;
    bring_up();
    env.set_latency(80, 80);
    env.host[0].setup_queue(0, 5, 5);
    env.host[0].setup_queue(1, 5, 5);

    // library streams with the largest offsets a page can hold
    add_library_page(1, PAGE_64K - 12);
    add_library_page(4, PAGE_64K - 12);
    add_library_page(6, PAGE_64K - 40);
    for (int i = 0; i < 4; i++) begin
      void'(corpus_page(i, PAGE_64K, page));
      if (tb_ref::lz4_compress(page, stream) <= 0) begin
        continue;
      end
      sequences(stream, literal_lengths, offsets, match_lengths);
      library_offsets.push_back(largest(offsets));
      job = decompress_job(0, stream, page, PAGE_64K);
      job.label = $sformatf("%s library corpus page %0d", name, i);
      jobs.push_back(job);
    end
    figure($sformatf("largest offsets in the library streams: %p", library_offsets));
    if (largest(library_offsets) != PAGE_64K - 12) begin
      tb_report::error($sformatf("no library stream reaches offset %0d", PAGE_64K - 12));
    end
    run_jobs(0, jobs, 2, 2_000_000);
    check_done();

    // far matches on copy A's banks, one page at a time so that the cycles show the stalls
    jobs.delete();
    for (int mode = 0; mode < 8; mode++) begin
      add_bank_stream(mode);
    end
    foreach (jobs[i]) begin
      start = env.host[0].cycle();
      env.host[0].submit(0, jobs[i]);
      env.host[0].wait_done(400_000);
      bank_cycles.push_back(jobs[i].done_cycle - start);
      figure($sformatf("%s: %0d cycles from the doorbell to the record",
                       jobs[i].label, jobs[i].done_cycle - start));
    end
    check_done();
    check_bank_timing();
  endtask
endclass
