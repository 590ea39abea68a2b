class test_page64_reset extends test_page64_base;
  localparam int COMPRESS_QUEUE = 0;
  localparam int DECOMPRESS_QUEUE = 1;

  typedef enum int {
    AT_FIRST_READ,
    AT_HALF_READ,
    AT_HALF_WRITTEN
  } point_e;

  function new(tb_env env);
    super.new(env, "page64_reset");
  endfunction

  static function string point_text(point_e point);
    case (point)
      AT_FIRST_READ: return "the first read of a 64 KB compression";
      AT_HALF_READ: return "half of a 64 KB compression read";
      default: return "half of a 64 KB decompression written";
    endcase
  endfunction

  // a 64 KB compression and a 64 KB decompression, each with 4 KB jobs behind it
  function void make_traffic(int inst, bit word_mode, ref tb_job compress[$],
                             ref tb_job decompress[$]);
    byte unsigned page[];
    byte unsigned stream[];
    compress.delete();
    decompress.delete();
    big_page(page);
    compress.push_back(compress_job(inst, page, word_mode));
    compress.push_back(small_compress(inst, !word_mode));
    compress.push_back(small_compress(inst, word_mode));
    big_page(page);
    void'(tb_ref::compress(page, !word_mode, PAGE_64K, stream));
    decompress.push_back(decompress_job(inst, stream, page));
    decompress.push_back(small_decompress(inst));
    foreach (compress[i]) begin
      void'(watch.add(inst, compress[i]));
    end
    foreach (decompress[i]) begin
      void'(watch.add(inst, decompress[i]));
    end
  endfunction

  task post_all(int inst, int q, tb_job jobs[$]);
    foreach (jobs[i]) begin
      env.host[inst].post(q, jobs[i]);
    end
    env.host[inst].ring(q);
  endtask

  task reset_at(point_e point, bit read_first, bit word_mode);
    tb_job compress[$];
    tb_job decompress[$];
    page64_track track;
    bit [31:0] data;
    bit error;
    bit reached;

    env.host[0].enable_engine();
    env.host[0].setup_queue(COMPRESS_QUEUE, 2, 2);
    env.host[0].setup_queue(DECOMPRESS_QUEUE, 2, 2);
    make_traffic(0, word_mode, compress, decompress);
    post_all(0, COMPRESS_QUEUE, compress);
    post_all(0, DECOMPRESS_QUEUE, decompress);

    case (point)
      AT_FIRST_READ: begin
        track = watch.of_job(compress[0]);
        wait_progress(track, 0, 1, 100_000, reached);
      end
      AT_HALF_READ: begin
        track = watch.of_job(compress[0]);
        wait_progress(track, 0, PAGE_BEATS / 2, 100_000, reached);
      end
      default: begin
        track = watch.of_job(decompress[0]);
        wait_progress(track, 1, PAGE_BEATS / 2, 100_000, reached);
      end
    endcase
    if (!reached) begin
      tb_report::error($sformatf("reset at %s: the job ended first", point_text(point)));
    end

    fork
      env.host[0].reset_pulse(3);
      if (read_first) begin
        env.apb[0].access_after_reset(0, REG_ID, '0, data, error);
      end else begin
        env.apb[0].access_after_reset(1, REG_WDOG_LIMIT, 32'h0008_0500, data, error);
      end
    join
    watch.forget(0);
    if (error || (read_first && data != 32'h544D_4345)) begin
      tb_report::error($sformatf("access in the first cycle after reset: PSLVERR %0d data 0x%08h",
                                 error, data));
    end
    if (!read_first) begin
      env.host[0].check_reg(REG_WDOG_LIMIT, 32'h0008_0500);
      env.host[0].write_reg(REG_WDOG_LIMIT, 0);
    end
    env.host[0].check_reg(REG_CTRL, 0);
    env.host[0].check_reg(REG_STATUS, 32'h3);
    env.host[0].check_reg(REG_LANE_STATUS, 0);
    env.host[0].check_reg(REG_LOG_STATUS, 0);
    env.host[0].check_reg(queue_reg(COMPRESS_QUEUE, Q_STATUS), 0);
    env.host[0].check_reg(queue_reg(DECOMPRESS_QUEUE, Q_SQ_HEAD), 0);
    env.host[0].check_reg(queue_reg(DECOMPRESS_QUEUE, Q_CQ_TAIL), 32'h1_0000);
    env.mem.clear_regions(0);
    figure($sformatf("reset at %s, %s in the first cycle after it", point_text(point),
                     read_first ? string'("ID read") : string'("WDOG_LIMIT write")));
  endtask

  virtual task run();
    tb_job other[$];
    tb_job compress[$];
    tb_job decompress[$];

    watchdog_limit = 6_000_000;
    set_up(20, 150, 1);

    // the other instance runs 64 KB jobs through every reset
    env.host[1].setup_queue(0, 3, 3);
    make_traffic(1, 1, compress, decompress);
    other = {compress, decompress};
    fork
      run_jobs(1, other, 1, 3_000_000);
    join_none

    reset_at(AT_HALF_READ, 1, 0);
    reset_at(AT_HALF_WRITTEN, 0, 1);
    reset_at(AT_FIRST_READ, 1, 1);

    // afterwards the same kinds of traffic run to the model's results
    env.host[0].enable_engine();
    env.host[0].setup_queue(COMPRESS_QUEUE, 2, 2);
    env.host[0].setup_queue(DECOMPRESS_QUEUE, 2, 2);
    make_traffic(0, 0, compress, decompress);
    post_all(0, COMPRESS_QUEUE, compress);
    post_all(0, DECOMPRESS_QUEUE, decompress);
    env.host[0].wait_done(1_000_000);
    env.host[1].wait_done(3_000_000);
  endtask
endclass
