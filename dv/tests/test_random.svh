class test_random extends tb_test;
  localparam int KINDS = 6;
  localparam int KIND_COMPRESS = 0;
  localparam int KIND_PATTERN = 1;
  localparam int KIND_DECOMPRESS = 2;
  localparam int KIND_BAD_CRC = 3;
  localparam int KIND_CORRUPT = 4;
  localparam int KIND_DESC_ERR = 5;

  int jobs_per_instance;
  int made[KINDS];
  int limits_on_size;
  int limits_under_size;
  int read_errors;
  int write_errors;
  byte unsigned last_stream[];
  tb_record_meter meters[2];
  int irq_count[2][NUM_QUEUES];
  int irq_time[2][NUM_QUEUES];
  bit holding;
  int holds;
  // +PAGE64: half of the large pages are 64 KB
  bit page64;
  int pages_64k;

  function new(tb_env env);
    super.new(env, "random");
    page64 = $test$plusargs("PAGE64");
  endfunction

  function void expect_failure(tb_job job, status_e status, int detail, string what);
    job.override_status = 1;
    job.forced_status = status;
    job.forced_detail = detail;
    job.label = $sformatf("%s, %s", name, what);
  endfunction

  function void pattern_page(int size, ref byte unsigned page[]);
    bit [63:0] word;
    word = $urandom_range(2, 0) == 0 ? 64'h0 : {$urandom, $urandom};
    page = new[size];
    foreach (page[i]) begin
      page[i] = word[8*(i%8)+:8];
    end
  endfunction

  // draws nothing more unless 64 KB pages are on, so the other rows keep their jobs
  function int size_of(bit big);
    if (!big) begin
      return PAGE_4K;
    end
    if (page64 && $urandom_range(1, 0) == 0) begin
      pages_64k++;
      return PAGE_64K;
    end
    return PAGE_16K;
  endfunction

  function int page_of(int size, ref byte unsigned page[]);
    return corpus_page($urandom_range(3999, 0), size, page);
  endfunction

  // limits at, under and around the model's output size
  function int pick_limit(const ref byte unsigned page[], bit word_mode);
    byte unsigned stream[];
    int bound;
    int size;
    int choice;
    int limit;
    bound = bound_of(page.size());
    void'(tb_ref::compress(page, word_mode, page.size(), stream));
    size = stream.size();
    choice = $urandom_range(99, 0);
    if (choice < 30) begin
      limit = page.size();
    end else if (choice < 40) begin
      limit = bound;
    end else if (choice < 65) begin
      limit = size;
      limits_on_size++;
    end else if (choice < 80) begin
      limit = size - 1;
      limits_under_size++;
    end else begin
      limit = $urandom_range(page.size(), page.size() / 8);
    end
    if (limit < 1) begin
      limit = 1;
    end
    return limit > bound ? bound : limit;
  endfunction

  function tb_job compress_job(int inst, bit pattern);
    byte unsigned page[];
    bit big;
    bit word_mode;
    int size;
    big = $urandom_range(4, 0) == 0;
    word_mode = $urandom_range(1, 0);
    size = size_of(big);
    if (pattern) begin
      pattern_page(size, page);
    end else begin
      void'(page_of(size, page));
    end
    return new_compress(
        inst, page, word_mode, pick_limit(page, word_mode), $urandom_range(3, 0) == 0
    );
  endfunction

  // a model stream in either mode or one from the lz4 library
  function bit make_stream(int size, ref byte unsigned page[], ref byte unsigned stream[]);
    int choice;
    if ($urandom_range(9, 0) == 0) begin
      pattern_page(size, page);
    end else begin
      void'(page_of(size, page));
    end
    choice = $urandom_range(2, 0);
    if (choice == 2) begin
      void'(tb_ref::lz4_compress(page, stream));
    end else begin
      void'(tb_ref::compress(page, choice[0], page.size(), stream));
    end
    return stream.size() > 0 && stream.size() <= bound_of(size);
  endfunction

  function tb_job decompress_job(int inst, int kind);
    byte unsigned page[];
    byte unsigned stream[];
    byte unsigned corrupted[];
    bit big;
    bit bad_stream;
    tb_job job;
    int size;
    big = kind != KIND_CORRUPT && $urandom_range(4, 0) == 0;
    size = size_of(big);
    if (!make_stream(size, page, stream)) begin
      return compress_job(inst, 0);
    end
    case (kind)
      KIND_BAD_CRC: begin
        bad_stream = $urandom_range(1, 0);
        job = new_decompress(
            inst,
            stream,
            page,
            size == PAGE_16K,
            1,
            -1,
            1,
            tb_ref::crc32(
                page
            ) ^ (bad_stream ? 32'h0 : 32'h1),
            tb_ref::crc32(
                stream) ^ (bad_stream ? 32'h8000_0000 : 32'h0),
            -1,
            '1,
            '1,
            size == PAGE_64K
        );
      end
      KIND_CORRUPT: begin
        if (last_stream.size() == 0) begin
          last_stream = stream;
        end
        if (tb_ref::corrupt(
                $urandom, stream, last_stream, BOUND_4K, corrupted
            ) < 0 || corrupted.size() == 0) begin
          tb_report::error("the model could not corrupt a stream");
          corrupted = stream;
        end
        job = new_decompress(
            inst,
            corrupted,
            page,
            0,
            $urandom_range(
                1, 0
            ),
            -1,
            1,
            tb_ref::crc32(
                page
            ),
            tb_ref::crc32(
                stream)
        );
      end
      default: begin
        job = new_decompress(inst, stream, page, size == PAGE_16K, $urandom_range(1, 0), -1, 0, 0,
                             0, -1, '1, '1, size == PAGE_64K);
      end
    endcase
    last_stream = stream;
    return job;
  endfunction

  // A reserved bit, or a flag rule of the 64 KB mode, so the descriptor is
  // refused without memory access. Bit 48 is drawn with bits 63:49 as
  // before, and is a length bit only under page 64K.
  function tb_job refused_job(int inst);
    tb_job job;
    job = compress_job(inst, 0);
    case ($urandom_range(
        page64 ? 4 : 2, 0
    ))
      0: job.desc.rsvd_op = 4'(1 << $urandom_range(3, 0));
      1: {job.desc.rsvd_len, job.desc.length_hi} = 16'(1 << $urandom_range(15, 0));
      2: job.desc.opcode = 4'(3 + $urandom_range(12, 0));
      3: begin
        job.desc.page_64k = 1'b0;
        job.desc.length_hi = 1'b1;
      end
      default: begin
        job.desc.page_16k = 1'b1;
        job.desc.page_64k = 1'b1;
      end
    endcase
    return job;
  endfunction

  // error responses only where the job must use the beat, so the result is known
  function void inject(int inst, tb_job job);
    cpl_t want;
    byte unsigned data[];
    longint unsigned addr;
    int resp;
    bit on_write;
    if ($urandom_range(99, 0) >= 12 || tb_ref::desc_check(job.desc) != 0) begin
      return;
    end
    if (job.compress()) begin
      void'(tb_ref::predict(job.desc, job.page, want, data));
    end else begin
      void'(tb_ref::predict(job.desc, job.stream, want, data));
    end
    resp = $urandom_range(3, 2);
    on_write = $urandom_range(1, 0);
    if (on_write && want.status != ST_SUCCESS) begin
      on_write = 0;
    end
    if (!job.compress() && !(want.status inside {ST_SUCCESS, ST_STREAM_CRC_ERR, ST_CRC_ERR})) begin
      return;
    end
    if (on_write) begin
      if (job.compress()) begin
        addr = 64'(job.desc.dst_addr) + 64'($urandom_range(record_size(want) - 1, 0));
      end else begin
        addr = 64'(job.desc.dst_addr) + 64'($urandom_range(job.page_size() - 1, 0));
      end
      void'(env.mem.add_error(inst, 1, addr, addr + 1, resp));
      expect_failure(job, ST_WR_ERR, resp, resp == 2 ? "slverr on a write" : "decerr on a write");
      write_errors++;
    end else begin
      if (job.compress()) begin
        addr = 64'(job.desc.src_addr) + 64'($urandom_range(job.page_size() - 1, 0));
      end else begin
        addr = 64'(job.desc.src_addr) + 64'($urandom_range(job.length() - 1, 0));
      end
      void'(env.mem.add_error(inst, 0, addr, addr + 1, resp));
      expect_failure(job, ST_RD_ERR, resp, resp == 2 ? "slverr on a read" : "decerr on a read");
      read_errors++;
    end
  endfunction

  function tb_job random_job(int inst);
    int choice;
    int kind;
    tb_job job;
    choice = $urandom_range(99, 0);
    kind = choice < 40 ? KIND_COMPRESS : choice < 50 ? KIND_PATTERN : choice < 84 ? KIND_DECOMPRESS
         : choice < 88 ? KIND_BAD_CRC : choice < 96 ? KIND_CORRUPT : KIND_DESC_ERR;
    case (kind)
      KIND_COMPRESS: job = compress_job(inst, 0);
      KIND_PATTERN: job = compress_job(inst, 1);
      KIND_DESC_ERR: job = refused_job(inst);
      default: job = decompress_job(inst, kind);
    endcase
    made[kind]++;
    inject(inst, job);
    return job;
  endfunction

  function int total_bursts(int inst);
    int total;
    total = 0;
    foreach (meters[inst].bursts[q]) begin
      total += meters[inst].bursts[q];
    end
    return total;
  endfunction

  task configure(int inst);
    int low;
    int high;
    int count;
    int interval;
    low = $urandom_range(120, 1);
    high = low + $urandom_range(240, 0);
    env.port[inst].set_latency(low, high);
    env.port[inst].set_backpressure($urandom_range(100, 50), $urandom_range(100, 50));
    env.port[inst].interleave = $urandom_range(3, 0) != 0;
    // short intervals put records of one burst in the cycle of a time raise
    for (int q = 0; q < NUM_QUEUES; q++) begin
      count = $urandom_range(2, 0) == 0 ? 0 : $urandom_range(6, 1);
      case ($urandom_range(3, 0))
        0: interval = 0;
        1: interval = $urandom_range(8, 1);
        2: interval = $urandom_range(400, 9);
        default: interval = $urandom_range(4000, 401);
      endcase
      env.irq[inst].configure(q, count, interval);
      env.host[inst].setup_queue(q, $urandom_range(5, 2), $urandom_range(5, 2), $urandom_range(8, 0
                                 ), count, interval);
      irq_count[inst][q] = count;
      irq_time[inst][q] = interval;
    end
    figure($sformatf(
           "instance %0d: latency %0d to %0d, ready %0d%%, valid %0d%%, interleave %0d",
           inst,
           low,
           high,
           env.port[inst].aw_ready_pct,
           env.port[inst].r_valid_pct,
           env.port[inst].interleave
           ));
  endtask

  // Record responses are held now and then, so that records of one queue wait
  // together and leave in bursts, one a cycle, across the interrupt intervals.
  task hold_records(int inst);
    int gap;
    int span;
    while (holding) begin
      gap = $urandom_range(3_000, 300);
      span = $urandom_range(2_000, 30);
      for (int i = 0; i < gap && holding; i++) begin
        @(negedge env.ctl[inst].clk);
      end
      if (!holding) begin
        break;
      end
      env.port[inst].b_hold[0] = 1;
      holds++;
      repeat (span) @(negedge env.ctl[inst].clk);
      env.port[inst].b_hold[0] = 0;
    end
  endtask

  // The host takes a record by its phase bit a few cycles before the engine
  // publishes it and raises, so the interrupt check waits for CQ_TAIL and then
  // for the longest time interval and the latest raise the sink allows.
  task wait_published();
    bit [31:0] tail;
    int longest;
    for (int inst = 0; inst < 2; inst++) begin
      while (env.port[inst].b_hold[0]) begin
        @(negedge env.ctl[inst].clk);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        forever begin
          env.host[inst].read_reg(queue_reg(q, Q_CQ_TAIL), tail);
          if (int'(tail[11:0]) == env.host[inst].cq_head[q]) begin
            break;
          end
          repeat (8) @(negedge env.ctl[inst].clk);
        end
      end
    end
    longest = 0;
    foreach (irq_time[inst, q]) begin
      if (irq_time[inst][q] > longest) begin
        longest = irq_time[inst][q];
      end
    end
    repeat (longest + 16) @(negedge env.ctl[0].clk);
  endtask

  virtual task run();
    tb_job jobs[2][$];
    longint unsigned start;
    if (!$value$plusargs("PAGES=%d", jobs_per_instance)) begin
      jobs_per_instance = 120;
    end
    watchdog_limit = 40_000_000;
    bring_up(1);
    for (int inst = 0; inst < 2; inst++) begin
      meters[inst] = new(inst, env.host[inst]);
      env.port[inst].listeners.push_back(meters[inst]);
      configure(inst);
      for (int i = 0; i < jobs_per_instance; i++) begin
        jobs[inst].push_back(random_job(inst));
      end
    end

    start = env.host[0].cycle();
    holding = 1;
    fork
      hold_records(0);
      hold_records(1);
    join_none
    fork
      run_jobs(0, jobs[0], NUM_QUEUES, 20_000_000);
      run_jobs(1, jobs[1], NUM_QUEUES, 20_000_000);
    join
    holding = 0;
    env.mem.clear_errors();

    figure($sformatf(
           "%0d jobs in %0d cycles: %0d compress, %0d pattern, %0d decompress, %0d bad CRC, %0d corrupt, %0d refused",
           2 * jobs_per_instance,
           env.host[0].cycle() - start,
           made[KIND_COMPRESS],
           made[KIND_PATTERN],
           made[KIND_DECOMPRESS],
           made[KIND_BAD_CRC],
           made[KIND_CORRUPT],
           made[KIND_DESC_ERR]
           ));
    figure($sformatf(
           "limits on the output size %0d, one under %0d; read errors %0d, write errors %0d",
           limits_on_size,
           limits_under_size,
           read_errors,
           write_errors
           ));
    figure($sformatf(
           "record bursts: %0d and %0d records in %0d and %0d bursts, largest %0d records",
           meters[0].total_written(),
           meters[1].total_written(),
           total_bursts(
               0
           ),
           total_bursts(
               1
           ),
           meters[0].largest_burst > meters[1].largest_burst ?
                     meters[0].largest_burst : meters[1].largest_burst
           ));
    figure($sformatf(
           "records: success %0d, pattern %0d, incompressible %0d, desc %0d, rd %0d, wr %0d, decode %0d, stream crc %0d, crc %0d",
           env.sb.by_status[ST_SUCCESS],
           env.sb.by_status[ST_PATTERN],
           env.sb.by_status[ST_INCOMPRESSIBLE],
           env.sb.by_status[ST_DESC_ERR],
           env.sb.by_status[ST_RD_ERR],
           env.sb.by_status[ST_WR_ERR],
           env.sb.by_status[ST_DECODE_ERR],
           env.sb.by_status[ST_STREAM_CRC_ERR],
           env.sb.by_status[ST_CRC_ERR]
           ));
    if (page64) begin
      figure($sformatf("64 KB pages drawn: %0d", pages_64k));
    end
    wait_published();
    check_interrupts();
  endtask

  // The sink checks every raise. Here every queue whose records reached its
  // count, or that had a record and a time threshold, must have raised.
  function void check_interrupts();
    int queues[4];
    int raises;
    int hidden;
    int records[2][NUM_QUEUES];
    bit due;
    foreach (env.sb.finished[i]) begin
      records[env.sb.finished[i].instance_id][env.sb.finished[i].queue_id]++;
    end
    for (int inst = 0; inst < 2; inst++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queues[int'(irq_count[inst][q] != 0)+2*int'(irq_time[inst][q] != 0)]++;
        raises += env.irq[inst].raises[q];
        hidden += env.irq[inst].hidden[q];
        due = (irq_count[inst][q] != 0 && records[inst][q] >= irq_count[inst][q])
            || (irq_time[inst][q] != 0 && records[inst][q] > 0);
        if (due && env.irq[inst].raises[q] == 0) begin
          tb_report::error($sformatf("irq%0d q %0d (count %0d, time %0d) never raised in %0d records",
                                     inst, q, irq_count[inst][q], irq_time[inst][q],
                                     records[inst][q]));
        end
      end
    end
    figure($sformatf(
           "coalescing: %0d queues off, %0d by count, %0d by time, %0d by both; %0d record holds; %0d interrupts, %0d hidden while pending, %0d records opening and %0d closing an interval at a time raise",
           queues[0],
           queues[1],
           queues[2],
           queues[3],
           holds,
           raises,
           hidden,
           env.irq[0].time_opens + env.irq[1].time_opens,
           env.irq[0].time_closes + env.irq[1].time_closes
           ));
  endfunction
endclass
