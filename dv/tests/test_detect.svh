class test_detect extends tb_test;
  localparam int POOL = 64;
  localparam int QUEUES = 4;
  localparam int SLOTS = 64;
  localparam int ALL_PAGES = 20_000;

  byte unsigned streams[POOL][];
  int unsigned page_crc[POOL];
  int unsigned stream_crc[POOL];
  // buffers are reused by SQ index to keep the memory small
  longint unsigned source_slot[2][QUEUES][SLOTS];
  longint unsigned page_slot[2][QUEUES][SLOTS];
  tb_job slot_job[2][QUEUES][SLOTS];
  int caught[4][4];
  int tried[4];
  string misses[$];
  int first;
  int total;
  int done_count;

  function new(tb_env env);
    super.new(env, "detect");
  endfunction

  function void build_pool();
    byte unsigned page[];
    byte unsigned stream[];
    int count;
    for (int index = 0; count < POOL && index < 4000; index++) begin
      void'(corpus_page(index, PAGE_4K, page));
      if (tb_ref::compress(page, 0, PAGE_4K, stream) != int'(ST_SUCCESS)) begin
        continue;
      end
      streams[count] = stream;
      page_crc[count] = tb_ref::crc32(page);
      stream_crc[count] = tb_ref::crc32(stream);
      count++;
    end
  endfunction

  function void classify(tb_job job, int kind, int number);
    int by;
    case (job.record.status)
      ST_DECODE_ERR: by = 1;
      ST_STREAM_CRC_ERR: by = 2;
      ST_CRC_ERR: by = 3;
      ST_SUCCESS: by = 0;
      default: begin
        tb_report::error($sformatf("corrupted page %0d ended with status %0d", number,
                                   job.record.status));
        by = 0;
      end
    endcase
    caught[kind][by]++;
    if (by == 0) begin
      misses.push_back($sformatf("page %0d, corruption kind %0d, length %0d", number, kind,
                                 job.desc.length));
    end
  endfunction

  task feed_queue(int inst, int q, int first, int count);
    byte unsigned corrupted[];
    tb_job job;
    int kinds[SLOTS];
    int numbers[SLOTS];
    int slot;
    int original;
    int other;
    int kind;
    for (int n = first; n < first + count; n++) begin
      original = n % POOL;
      other = (7 * n + 3) % POOL;
      kind = tb_ref::corrupt(seed * 1_000_003 + n, streams[original], streams[other], BOUND_4K,
                             corrupted);
      if (kind < 0 || corrupted.size() == 0) begin
        tb_report::error($sformatf("corruption of page %0d failed", n));
        continue;
      end
      slot = env.host[inst].sq_tail[q];
      while (slot_job[inst][q][slot] != null && !slot_job[inst][q][slot].done) begin
        @(negedge env.ctl[inst].clk);
      end
      if (slot_job[inst][q][slot] != null) begin
        classify(slot_job[inst][q][slot], kinds[slot], numbers[slot]);
        done_count++;
      end
      env.mem.write_bytes(source_slot[inst][q][slot], corrupted);
      job = new();
      job.desc = tb_job::make_decompress(source_slot[inst][q][slot], corrupted.size(),
                                         page_slot[inst][q][slot], 0, page_crc[original], 1,
                                         stream_crc[original], env.host[inst].next_tag());
      job.stream = corrupted;
      job.label = name;
      slot_job[inst][q][slot] = job;
      kinds[slot] = kind;
      numbers[slot] = n;
      tried[kind]++;
      env.host[inst].post(q, job);
      if (n % 4 == 3 || n == first + count - 1) begin
        env.host[inst].ring(q);
      end
    end
    env.host[inst].wait_done(2_000_000);
    for (slot = 0; slot < SLOTS; slot++) begin
      if (slot_job[inst][q][slot] != null && slot_job[inst][q][slot].done) begin
        classify(slot_job[inst][q][slot], kinds[slot], numbers[slot]);
        done_count++;
        slot_job[inst][q][slot] = null;
      end
    end
  endtask

  // A run given +FIRST is one part of the 20,000 pages, and the rate is
  // checked on the sum of the parts (dv/detect_total.py).
  virtual task run();
    int per_queue;
    int flagged;
    int part;
    real rate;
    string names[4] = '{"one bit flip", "several bit flips", "truncation", "splice"};
    part = $value$plusargs("FIRST=%d", first);
    if (!part) begin
      first = 0;
    end
    if (!$value$plusargs("PAGES=%d", total)) begin
      total = ALL_PAGES - first;
    end
    build_pool();
    watchdog_limit = 60_000_000;
    bring_up(1);
    env.set_latency(80, 80);
    env.sb.keep_finished = 0;
    for (int inst = 0; inst < 2; inst++) begin
      env.host[inst].poll_interval = 16;
      for (int q = 0; q < QUEUES; q++) begin
        env.host[inst].setup_queue(q, 6, 6);
        for (int slot = 0; slot < SLOTS; slot++) begin
          source_slot[inst][q][slot] = env.host[inst].alloc(64'(BOUND_4K + 64), 64) + 64'(slot % 29);
          page_slot[inst][q][slot] = env.host[inst].alloc(64'(PAGE_4K), 64'(PAGE_4K));
        end
      end
    end

    // each queue takes its own run of page numbers
    per_queue = (total + 2 * QUEUES - 1) / (2 * QUEUES);
    feeders[0] = 2 * QUEUES;
    for (int inst = 0; inst < 2; inst++) begin
      for (int q = 0; q < QUEUES; q++) begin
        fork
          automatic int i = inst;
          automatic int k = q;
          automatic int offset = (inst * QUEUES + q) * per_queue;
          automatic int count = offset >= total ? 0 :
              (total - offset < per_queue ? total - offset : per_queue);
          begin
            feed_queue(i, k, first + offset, count);
            feeders[0]--;
          end
        join_none
      end
    end
    while (feeders[0] > 0) begin
      @(negedge env.ctl[0].clk);
    end

    figure($sformatf("pages %0d to %0d", first, first + total - 1));
    foreach (tried[kind]) begin
      figure($sformatf("%s: %0d pages, parser %0d, stream CRC %0d, page CRC %0d, missed %0d",
                       names[kind], tried[kind], caught[kind][1], caught[kind][2],
                       caught[kind][3], caught[kind][0]));
      flagged += caught[kind][1] + caught[kind][2] + caught[kind][3];
    end
    rate = done_count == 0 ? 0.0 : real'(flagged) / real'(done_count);
    figure($sformatf("%0d of %0d corrupted pages flagged, %0.3f%% (target at least 99.9%%)",
                     flagged, done_count, 100.0 * rate));
    foreach (misses[i]) begin
      figure($sformatf("missed: %s", misses[i]));
    end
    if (done_count != total) begin
      tb_report::error($sformatf("%0d records for %0d corrupted pages", done_count, total));
    end
    if (!part && rate < 0.999) begin
      tb_report::error("detection below 99.9%");
    end
  endtask
endclass
