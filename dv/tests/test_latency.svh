class record_clock extends tb_b_listener;
  longint unsigned last_record_b;

  virtual function void write_done(int instance_id, int id, longint unsigned addr, int resp,
                                   longint unsigned cycle);
    if (instance_id == 0 && id == 0) begin
      last_record_b = cycle;
    end
  endfunction
endclass

// xorshift32 with its own state, so that the built pages are the same in
// every simulator
class page_random;
  int unsigned state;

  function new(int unsigned seed);
    state = seed;
    state ^= state >> 16;
    state *= 32'h85eb_ca6b;
    state ^= state >> 13;
    state *= 32'hc2b2_ae35;
    state ^= state >> 16;
    if (state == 0) begin
      state = 1;
    end
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + next() % (high - low + 1);
  endfunction
endclass

class test_latency extends tb_test;
  // the queue bound to a PASID, translation without walks
  bit pasid_queues;

  // half size, as the built pages must compress
  localparam int HALF_LOW = 2028;
  localparam int HALF_HIGH = 2068;
  localparam int A_PAGES = 2;
  localparam int A_NEW = 17;
  localparam int A_COPY = 31;
  localparam int A_DISTANCE = 300;
  localparam int DRAWS_PER_PAGE = 40;
  localparam int D_RECORD = 20;
  localparam int E_WORDS = 16;

  record_clock clock;

  function new(tb_env env, string name = "latency");
    super.new(env, name);
  endfunction

  // The two rows draw different pages, because their corpus pages are the same.
  function int unsigned page_seed(int group, int number);
    return 32'(seed) * 32'h9e37_79b9 + 32'(pasid_queues) * 32'h0100_0000
           + 32'(group) * 32'h0001_0000 + 32'(number);
  endfunction

  // 17 new bytes, then 31 bytes that repeat the page 300 bytes back
  function void build_page_a(int number, ref byte unsigned page[]);
    page_random random;
    int position;
    random = new(page_seed(0, number));
    page = new[PAGE_4K];
    position = 0;
    while (position < PAGE_4K) begin
      for (int i = 0; i < A_NEW && position < PAGE_4K; i++) begin
        page[position] = 8'(random.next());
        position++;
      end
      for (int i = 0; i < A_COPY && position < PAGE_4K; i++) begin
        page[position] = position >= A_DISTANCE ? page[position - A_DISTANCE] : 8'(random.next());
        position++;
      end
    end
  endfunction

  // Runs of new bytes or of a copy from a random earlier position, byte by
  // byte, so a copy may overlap itself. The copy shares bring the mean stream
  // size near 2 KB for each run length range.
  function void build_page_b(int shape, int draw, ref byte unsigned page[]);
    page_random random;
    int position;
    int length;
    int source;
    int low;
    int high;
    int copy_percent;
    random = new(page_seed(1 + shape, draw));
    low = shape == 0 ? 8 : 6;
    high = shape == 0 ? 40 : 24;
    copy_percent = shape == 0 ? 68 : 83;
    page = new[PAGE_4K];
    position = 0;
    while (position < PAGE_4K) begin
      length = int'(random.range(low, high));
      if (position > 0 && random.range(0, 99) < copy_percent) begin
        source = int'(random.range(0, position - 1));
        for (int i = 0; i < length && position < PAGE_4K; i++) begin
          page[position] = page[source + i];
          position++;
        end
      end else begin
        for (int i = 0; i < length && position < PAGE_4K; i++) begin
          page[position] = 8'(random.next());
          position++;
        end
      end
    end
  endfunction

  // records of one random tag and random bytes from the page start, zeros
  // after the last record
  function void build_records(page_random random, int tag_length, int random_length, int records,
                              ref byte unsigned page[]);
    byte unsigned tag[];
    int position;
    tag = new[tag_length];
    foreach (tag[i]) begin
      tag[i] = 8'(random.next());
    end
    page = new[PAGE_4K];
    position = 0;
    for (int record = 0; record < records; record++) begin
      for (int i = 0; i < tag_length && position < PAGE_4K; i++) begin
        page[position] = tag[i];
        position++;
      end
      for (int i = 0; i < random_length && position < PAGE_4K; i++) begin
        page[position] = 8'(random.next());
        position++;
      end
    end
  endfunction

  // random words, then copies of words drawn from them up to length bytes,
  // zeros after
  function void build_words(page_random random, int word_length, int words, int length,
                            ref byte unsigned page[]);
    int position;
    int word;
    page = new[PAGE_4K];
    for (position = 0; position < word_length * words; position++) begin
      page[position] = 8'(random.next());
    end
    while (position < length && position < PAGE_4K) begin
      word = int'(random.range(0, words - 1));
      for (int i = 0; i < word_length && position < length && position < PAGE_4K; i++) begin
        page[position] = page[word_length * word + i];
        position++;
      end
    end
  endfunction

  // D pages of 20-byte records with a 4-byte tag (kind 0) or a 5-byte tag
  // (kind 1), E pages of 4-byte words (kind 2)
  function string build_page_de(int kind, int draw, ref byte unsigned page[]);
    page_random random;
    int records;
    int length;
    random = new(page_seed(3 + kind, draw));
    if (kind < 2) begin
      records = kind == 0 ? 101 : int'(random.range(106, 107));
      build_records(random, 4 + kind, D_RECORD - 4 - kind, records, page);
      return $sformatf("page D tag %0d, draw %0d, %0d records", 4 + kind, draw, records);
    end
    length = 4 * int'(random.range(700, 715));
    build_words(random, 4, E_WORDS, length, page);
    return $sformatf("page E, draw %0d, %0d bytes of words", draw, length);
  endfunction

  // doorbell to the record's write response
  task time_job(const ref byte unsigned stream[], const ref byte unsigned page[],
                output int latency);
    tb_job job;
    longint unsigned start;
    job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, pasid_queues ? 'h155 : -1);
    env.host[0].post(0, job);
    repeat (20) @(negedge env.ctl[0].clk);
    start = env.host[0].cycle();
    env.host[0].ring(0);
    env.host[0].wait_done(100_000);
    latency = int'(clock.last_record_b - start);
    if (!job.done || job.record.status != ST_SUCCESS) begin
      tb_report::error($sformatf("%s did not end SUCCESS", job.describe()));
    end
  endtask

  task prepare();
    clock = new();
    env.port[0].listeners.push_back(clock);
    bring_up();
    env.set_latency(80, 80);
    if (pasid_queues) begin
      env.host[0].setup_queue_pasid(0, 'h155, 1);
    end
    env.host[0].setup_queue(0, 3, 3);
    env.host[0].poll_interval = 1;
  endtask

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    bit used[CORPUS_KINDS];
    int kind;
    int measured;
    int worst;
    int latency;
    int b_pages;
    int b_found;
    int b_measured;
    int draw;
    int worst_a;
    int worst_b;
    int worst_all;
    int shape_pages;
    int de_pages;
    int found;
    int worst_d;
    int worst_e;
    int d_measured;
    int e_measured;
    string label;

    if (!$value$plusargs("PAGES=%d", b_pages)) begin
      b_pages = 8;
    end
    if (!$value$plusargs("DE_PAGES=%d", de_pages)) begin
      de_pages = 2;
    end

    prepare();

    // pages whose byte-mode stream is within 10% of 2 KB, one per kind
    for (int index = 0; index < 3000 && measured < 6; index++) begin
      kind = corpus_page(index, PAGE_4K, page);
      if (kind < 0 || kind >= CORPUS_KINDS || used[kind]) begin
        continue;
      end
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() < 1843 || stream.size() > 2253) begin
        continue;
      end
      used[kind] = 1;
      time_job(stream, page, latency);
      measured++;
      if (latency > worst) begin
        worst = latency;
      end
      figure($sformatf("page %0d kind %0d, %0d bytes compressed: %0d cycles", index, kind,
                       stream.size(), latency));
    end
    figure($sformatf("worst of %0d pages: %0d cycles (target at most 700)", measured, worst));
    if (measured < 3) begin
      tb_report::error($sformatf("only %0d half-size pages found", measured));
    end

    // built pages of long literal and match runs
    for (int number = 0; number < A_PAGES; number++) begin
      build_page_a(number, page);
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
        tb_report::error($sformatf("page A %0d compressed to %0d bytes, outside %0d to %0d",
                                   number, stream.size(), HALF_LOW, HALF_HIGH));
      end
      time_job(stream, page, latency);
      if (latency > worst_a) begin
        worst_a = latency;
      end
      figure($sformatf("page A %0d, %0d bytes compressed: %0d cycles", number, stream.size(),
                       latency));
    end

    // half of the B pages from each run length range, drawn until the stream
    // is half size
    for (int shape = 0; shape < 2; shape++) begin
      shape_pages = shape == 0 ? (b_pages + 1) / 2 : b_pages / 2;
      b_found = 0;
      for (draw = 0; draw < DRAWS_PER_PAGE * shape_pages && b_found < shape_pages; draw++) begin
        build_page_b(shape, draw, page);
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          continue;
        end
        time_job(stream, page, latency);
        b_found++;
        b_measured++;
        if (latency > worst_b) begin
          worst_b = latency;
        end
        figure($sformatf("page B runs %0d to %0d, draw %0d, %0d bytes compressed: %0d cycles",
                         shape == 0 ? 8 : 6, shape == 0 ? 40 : 24, draw, stream.size(),
                         latency));
      end
      if (b_found < shape_pages) begin
        tb_report::error($sformatf("only %0d of %0d B pages of runs %0d to %0d found in %0d draws",
                                   b_found, shape_pages, shape == 0 ? 8 : 6,
                                   shape == 0 ? 40 : 24, draw));
      end
    end

    // D pages of each tag and E pages, drawn until the stream is half size
    for (int page_kind = 0; page_kind < 3; page_kind++) begin
      found = 0;
      for (draw = 0; draw < DRAWS_PER_PAGE * de_pages && found < de_pages; draw++) begin
        label = build_page_de(page_kind, draw, page);
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        if (stream.size() < HALF_LOW || stream.size() > HALF_HIGH) begin
          continue;
        end
        time_job(stream, page, latency);
        found++;
        if (page_kind < 2) begin
          d_measured++;
          if (latency > worst_d) begin
            worst_d = latency;
          end
        end else begin
          e_measured++;
          if (latency > worst_e) begin
            worst_e = latency;
          end
        end
        figure($sformatf("%s, %0d bytes compressed: %0d cycles", label, stream.size(), latency));
      end
      if (found < de_pages) begin
        if (page_kind < 2) begin
          label = $sformatf("D tag %0d", 4 + page_kind);
        end else begin
          label = "E";
        end
        tb_report::error($sformatf("only %0d of %0d %s pages found in %0d draws", found, de_pages,
                                   label, draw));
      end
    end

    worst_all = worst;
    if (worst_a > worst_all) begin
      worst_all = worst_a;
    end
    if (worst_b > worst_all) begin
      worst_all = worst_b;
    end
    if (worst_d > worst_all) begin
      worst_all = worst_d;
    end
    if (worst_e > worst_all) begin
      worst_all = worst_e;
    end
    figure($sformatf("worst of %0d A pages: %0d cycles", A_PAGES, worst_a));
    figure($sformatf("worst of %0d B pages: %0d cycles", b_measured, worst_b));
    figure($sformatf("worst of %0d D pages: %0d cycles", d_measured, worst_d));
    figure($sformatf("worst of %0d E pages: %0d cycles", e_measured, worst_e));
    figure($sformatf("worst of all %0d pages: %0d cycles (target at most 700)",
                     measured + A_PAGES + b_measured + d_measured + e_measured, worst_all));
    if (worst_all > 700) begin
      tb_report::error($sformatf("decompression latency %0d cycles exceeds 700", worst_all));
    end
  endtask
endclass

class test_pasid_latency extends test_latency;
  function new(tb_env env);
    super.new(env, "pasid_latency");
    pasid_queues = 1;
  endfunction
endclass
