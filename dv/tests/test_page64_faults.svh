class test_page64_faults extends test_page64_base;
  localparam int FAULT_QUEUE = 0;
  localparam int FOLLOW_QUEUE = 1;
  // byte mode scans at most 4 bytes a cycle and the copy engine writes at most
  // 16, so these limits expire well inside a 64 KB page
  localparam int COMPRESS_WDOG = 6_000;
  localparam int DECOMPRESS_WDOG = 2_000;

  typedef enum int {
    ABORT,
    READ_ERROR,
    WRITE_ERROR,
    WATCHDOG
  } fault_e;

  int cases;

  function new(tb_env env);
    super.new(env, "page64_faults");
  endfunction

  static function string fault_text(fault_e fault);
    case (fault)
      ABORT: return "abort";
      READ_ERROR: return "read SLVERR";
      WRITE_ERROR: return "write SLVERR";
      default: return "watchdog";
    endcase
  endfunction

  // No burst crosses a 256-byte boundary and a buffer is read or written in
  // order, so the first burst that meets the block is the model's burst there.
  static function longint unsigned first_burst_in(longint unsigned buffer,
                                                  longint unsigned block);
    return tb_ref::burst_address(buffer, int'((block >> 8) - (buffer >> 8)));
  endfunction

  // the job of the case, with its error rule on one 256-byte block
  function tb_job fault_job(fault_e fault, bit decompress, bit word_mode);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    longint unsigned base;
    longint unsigned at;
    big_page_streaming(word_mode, 2048, page, stream);
    job = decompress ? decompress_job(0, stream, page) : compress_job(0, page, word_mode);
    case (fault)
      READ_ERROR: begin
        base = 64'(job.desc.src_addr);
        at = decompress ? (base + 64'(stream.size() / 2)) & ~64'hFF : base + 64'h8000;
        void'(env.mem.add_error(0, 0, at, at + 256, 2));
        force_result(job, ST_RD_ERR, 2);
        job.forced_fault_addr = first_burst_in(base, at);
      end
      WRITE_ERROR: begin
        base = 64'(job.desc.dst_addr);
        at = decompress ? base + 64'h8000 : (base + 64'(stream.size() / 2)) & ~64'hFF;
        void'(env.mem.add_error(0, 1, at, at + 256, 2));
        force_result(job, ST_WR_ERR, 2);
        job.forced_fault_addr = first_burst_in(base, at);
      end
      WATCHDOG: force_result(job, ST_TIMEOUT, 0);
      default: force_result(job, ST_ABORTED, 0);
    endcase
    job.label = $sformatf("%s, %s in a 64 KB %s", name, fault_text(fault),
                          decompress ? "decompression" : "compression");
    return job;
  endfunction

  task run_case(fault_e fault, bit decompress, int lane);
    tb_job job;
    tb_job jobs[$];
    page64_track track;
    bit [31:0] status;
    bit [31:0] entries[$];
    bit word_mode;
    bit reached;
    byte unsigned page[];
    byte unsigned stream[];

    only_lane(0, lane);
    word_mode = fault != WATCHDOG && cases % 2 == 1;
    cases++;
    job = fault_job(fault, decompress, word_mode);
    track = watch.add(0, job);
    if (fault == WATCHDOG) begin
      env.host[0].write_reg(REG_WDOG_LIMIT, decompress ? DECOMPRESS_WDOG : COMPRESS_WDOG);
    end
    env.host[0].submit(FAULT_QUEUE, job);

    // half the page read (compression) or written (decompression), then abort
    if (fault == ABORT) begin
      wait_progress(track, decompress, PAGE_BEATS / 2, 200_000, reached);
      if (!reached) begin
        tb_report::error($sformatf("%s: ended before the middle of its page", job.label));
      end
      env.host[0].write_reg(queue_reg(FAULT_QUEUE, Q_CTRL), 32'h4);
      env.host[0].wait_queue_bits(FAULT_QUEUE, QS_ABORT_DONE | QS_ENABLED | QS_BUSY,
                                  QS_ABORT_DONE, 200_000, status);
    end
    wait_job(job, 400_000);
    env.mem.clear_errors();
    env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    if (fault == ABORT) begin
      restart_queue(0, FAULT_QUEUE);
    end

    // a time-out must come in mid-page, after output was written
    if (fault == WATCHDOG && (track.write_beats == 0
        || track.write_beats >= (decompress ? PAGE_BEATS : int'(job.expected_data.size()) / 32))) begin
      tb_report::error($sformatf("%s: %0d write beats before the time-out", job.label,
                                 track.write_beats));
    end
    if (track.read_id >= 0 && track.read_id != lane + 1) begin
      tb_report::error($sformatf("%s: read on id %0d with lane %0d alone in service", job.label,
                                 track.read_id, lane));
    end
    take_log(0, entries);
    check_entry(entries, EVENT_JOB_ERROR, lane, FAULT_QUEUE,
                {4'(job.forced_status), 4'(job.forced_detail)}, job.label);
    figure($sformatf("%s on lane %0d: %0d read and %0d write beats, record %0d cycles after the doorbell",
                     job.label, lane, track.read_beats, track.write_beats,
                     job.done_cycle - job.doorbell_cycle));

    // the lane runs a 64 KB job and 4 KB jobs of its kind to the model's results
    if (decompress) begin
      big_page(page);
      void'(tb_ref::compress(page, 1, PAGE_64K, stream));
      jobs.push_back(decompress_job(0, stream, page));
      jobs.push_back(small_decompress(0));
      jobs.push_back(small_decompress(0));
    end else begin
      big_page(page);
      jobs.push_back(compress_job(0, page, 1));
      jobs.push_back(small_compress(0, 0));
      jobs.push_back(small_compress(0, 1));
    end
    foreach (jobs[i]) begin
      jobs[i].label = $sformatf("%s, after the %s on lane %0d", name, fault_text(fault), lane);
      env.host[0].post(FOLLOW_QUEUE, jobs[i]);
    end
    env.host[0].ring(FOLLOW_QUEUE);
    env.host[0].wait_done(400_000);
    only_lane(0, -1);
  endtask

  virtual task run();
    watchdog_limit = 4_000_000;
    set_up(80, 80);
    env.host[0].setup_queue(FAULT_QUEUE, 2, 2);
    env.host[0].setup_queue(FOLLOW_QUEUE, 3, 3);
    run_case(ABORT, 0, 0);
    run_case(READ_ERROR, 0, 1);
    run_case(WRITE_ERROR, 0, 2);
    run_case(WATCHDOG, 0, 3);
    run_case(ABORT, 1, 4);
    run_case(READ_ERROR, 1, 5);
    run_case(WRITE_ERROR, 1, 6);
    run_case(WATCHDOG, 1, 7);
  endtask
endclass
