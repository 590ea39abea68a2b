class tb_test;
  tb_env env;
  string name;
  int seed;
  int feeders[2];

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  endfunction

  virtual task run();
  endtask

  // both instances out of reset, engine enabled on the ones asked for
  task bring_up(bit both = 0);
    env.reset_all();
    env.host[0].enable_engine();
    if (both) begin
      env.host[1].enable_engine();
    end
  endtask

  function void random_page(int size, ref byte unsigned page[]);
    page = new[size];
    foreach (page[i]) begin
      page[i] = 8'($urandom);
    end
  endfunction

  function int corpus_page(int index, int size, ref byte unsigned page[]);
    return tb_ref::corpus_page(seed, index, size, page);
  endfunction

  // first corpus page of a kind at or after index; returns its index. A 64 KB
  // page rarely has one kind in all 16 of its parts, so ask for 4 KB pages
  // and join them instead.
  function int corpus_of_kind(int kind, int size, ref byte unsigned page[], input int index = 0);
    for (int i = index; i < index + 4000; i++) begin
      if (tb_ref::corpus_page(seed, i, size, page) == kind) begin
        return i;
      end
    end
    tb_report::error($sformatf("corpus has no page of kind %0d", kind));
    return -1;
  endfunction

  // Buffers lie in the address space (PASID, or -1 untagged) of the queue the
  // job will be posted on. A source or destination I/O address may be given
  // (all ones: allocate), and its pages are then backed where unmapped. The
  // page size follows page.size(): 4,096, 16,384 or 65,536 bytes.
  function tb_job new_compress(int inst, const ref byte unsigned page[], input int word_mode,
                               int limit = -1, bit verify = 0, int offset = -1,
                               int space = -1, longint unsigned source_at = '1,
                               longint unsigned destination_at = '1);
    tb_job job;
    tb_host host;
    longint unsigned source;
    longint unsigned destination;
    host = env.host[inst];
    if (limit < 0) begin
      limit = page.size();
    end
    if (offset < 0) begin
      offset = $urandom_range(31, 0);
    end
    if (source_at != '1) begin
      source = source_at;
      host.back(space, source, 64'(page.size()));
    end else begin
      source = host.alloc_in(space, 64'(page.size()), 64'(page.size()));
    end
    env.iommu[inst].write_bytes(space, source, page);
    if (destination_at != '1) begin
      destination = destination_at;
      host.back(space, destination, 64'(limit));
    end else begin
      destination = host.alloc_in(space, 64'(limit + 64), 32) + 64'(offset);
    end
    env.iommu[inst].fill(space, destination, limit, CANARY);
    job = new();
    job.space = space;
    job.desc = tb_job::make_compress(source, destination, limit, word_mode != 0,
                                     page.size() == PAGE_16K, verify, host.next_tag(),
                                     page.size() == PAGE_64K);
    job.page = page;
    job.check_untouched = 1;
    job.label = name;
    return job;
  endfunction

  // page may be empty when the original is not known; page_64k (with
  // page_16k 0) asks for a 64 KB page
  function tb_job new_decompress(int inst, const ref byte unsigned stream[],
                                 const ref byte unsigned page[], input bit page_16k,
                                 bit stream_crc_valid = 1, int offset = -1,
                                 bit crcs_given = 0, int unsigned page_crc = 0,
                                 int unsigned stream_crc = 0, int space = -1,
                                 longint unsigned source_at = '1,
                                 longint unsigned destination_at = '1, bit page_64k = 0);
    tb_job job;
    tb_host host;
    longint unsigned source;
    longint unsigned destination;
    int page_size;
    host = env.host[inst];
    page_size = page_64k ? PAGE_64K : page_16k ? PAGE_16K : PAGE_4K;
    if (offset < 0) begin
      offset = $urandom_range(63, 0);
    end
    if (!crcs_given) begin
      page_crc = page.size() > 0 ? tb_ref::crc32(page) : 0;
      stream_crc = tb_ref::crc32(stream);
    end
    if (source_at != '1) begin
      source = source_at;
      host.back(space, source, 64'(stream.size()));
    end else begin
      source = host.alloc_in(space, 64'(stream.size() + 128), 64) + 64'(offset);
    end
    env.iommu[inst].write_bytes(space, source, stream);
    if (destination_at != '1) begin
      destination = destination_at;
      host.back(space, destination, 64'(page_size));
    end else begin
      destination = host.alloc_in(space, 64'(page_size), 64'(page_size));
    end
    job = new();
    job.space = space;
    job.desc = tb_job::make_decompress(source, stream.size(), destination, page_16k, page_crc,
                                       stream_crc_valid, stream_crc, host.next_tag(),
                                       page_64k);
    job.page = page;
    job.stream = stream;
    job.label = name;
    return job;
  endfunction

  // one feeder per queue keeps its ring full
  task run_jobs(int inst, tb_job jobs[$], int queues, longint unsigned limit_cycles);
    tb_job per_queue[NUM_QUEUES][$];
    foreach (jobs[i]) begin
      per_queue[i % queues].push_back(jobs[i]);
    end
    feeders[inst] = queues;
    for (int q = 0; q < queues; q++) begin
      fork
        automatic int k = q;
        begin
          feed(inst, k, per_queue[k]);
          feeders[inst]--;
        end
      join_none
    end
    while (feeders[inst] > 0) begin
      @(negedge env.ctl[inst].clk);
    end
    env.host[inst].wait_done(limit_cycles);
  endtask

  task feed(int inst, int q, tb_job jobs[$]);
    foreach (jobs[i]) begin
      env.host[inst].post(q, jobs[i]);
      if (i == jobs.size() - 1 || env.host[inst].in_flight[q] < 4 || i % 4 == 3) begin
        env.host[inst].ring(q);
      end
    end
  endtask

  // lz4 block writer for hand-built streams
  static function void put_length(ref byte unsigned stream[$], input int extra);
    while (extra >= 255) begin
      stream.push_back(8'd255);
      extra -= 255;
    end
    stream.push_back(8'(extra));
  endfunction

  static function void put_sequence(ref byte unsigned stream[$], const ref byte unsigned literals[$],
                                    input int offset, int match_length);
    int literal_nibble;
    int match_nibble;
    literal_nibble = literals.size() < 15 ? literals.size() : 15;
    match_nibble = match_length - 4 < 15 ? match_length - 4 : 15;
    stream.push_back(8'((literal_nibble << 4) | match_nibble));
    if (literal_nibble == 15) begin
      put_length(stream, literals.size() - 15);
    end
    foreach (literals[i]) begin
      stream.push_back(literals[i]);
    end
    stream.push_back(8'(offset));
    stream.push_back(8'(offset >> 8));
    if (match_nibble == 15) begin
      put_length(stream, match_length - 4 - 15);
    end
  endfunction

  static function void put_last(ref byte unsigned stream[$], const ref byte unsigned literals[$]);
    int literal_nibble;
    literal_nibble = literals.size() < 15 ? literals.size() : 15;
    stream.push_back(8'(literal_nibble << 4));
    if (literal_nibble == 15) begin
      put_length(stream, literals.size() - 15);
    end
    foreach (literals[i]) begin
      stream.push_back(literals[i]);
    end
  endfunction

  static function void random_literals(ref byte unsigned literals[$], input int count);
    literals.delete();
    repeat (count) begin
      literals.push_back(8'($urandom));
    end
  endfunction

  // literal and match lengths of a well-formed stream
  static function void parse(const ref byte unsigned stream[], ref int literal_lengths[$],
                             ref int match_lengths[$]);
    int position;
    int length;
    int token;
    literal_lengths.delete();
    match_lengths.delete();
    position = 0;
    while (position < stream.size()) begin
      token = int'(stream[position]);
      position++;
      length = token >> 4;
      if (length == 15) begin
        while (position < stream.size()) begin
          length += int'(stream[position]);
          position++;
          if (stream[position-1] != 255) begin
            break;
          end
        end
      end
      literal_lengths.push_back(length);
      position += length;
      if (position >= stream.size()) begin
        break;
      end
      position += 2;
      length = (token & 15) + 4;
      if ((token & 15) == 15) begin
        while (position < stream.size()) begin
          length += int'(stream[position]);
          position++;
          if (stream[position-1] != 255) begin
            break;
          end
        end
      end
      match_lengths.push_back(length);
    end
  endfunction

  static function void to_array(const ref byte unsigned stream[$], ref byte unsigned data[]);
    data = new[stream.size()];
    foreach (stream[i]) begin
      data[i] = stream[i];
    end
  endfunction

  function void figure(string text);
    tb_report::figure($sformatf("%s: %s", name, text));
  endfunction
endclass
