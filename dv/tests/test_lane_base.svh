// last source read beat and last destination burst of each compression job,
// so that a test can tell how close together its jobs ended
class lane_end_meter extends tb_b_listener;
  tb_job jobs[$];
  longint unsigned ends[$];
  int read_ids[$];
  int by_page[longint unsigned];

  function void watch(tb_job job);
    for (int page = 0; page < job.page_size() / PAGE_4K; page++) begin
      by_page[(64'(job.desc.src_addr) >> 12) + 64'(page)] = jobs.size();
    end
    jobs.push_back(job);
    ends.push_back(0);
    read_ids.push_back(-1);
  endfunction

  virtual function void read_beat(int instance_id, int id, longint unsigned addr, int resp,
                                  bit last, longint unsigned cycle);
    longint unsigned key;
    int index;
    key = addr >> 12;
    if (instance_id != 0 || !by_page.exists(key)) begin
      return;
    end
    index = by_page[key];
    if (addr >= 64'(jobs[index].desc.src_addr)
        && addr < 64'(jobs[index].desc.src_addr) + 64'(jobs[index].page_size())) begin
      ends[index] = cycle > ends[index] ? cycle : ends[index];
      read_ids[index] = id;
    end
  endfunction

  virtual function void burst_written(int instance_id, tb_burst_t burst, longint unsigned cycle);
    longint unsigned first;
    longint unsigned last;
    if (instance_id != 0) begin
      return;
    end
    foreach (jobs[i]) begin
      first = 64'(jobs[i].desc.dst_addr);
      last = first + 64'(jobs[i].desc.length) - 1;
      if (burst.addr <= last && burst.addr + 64'(BEAT_BYTES * (burst.len + 1)) > first) begin
        ends[i] = cycle > ends[i] ? cycle : ends[i];
        return;
      end
    end
  endfunction

  // pairs of jobs that ended at most spread cycles apart, on different and on
  // the same read ID
  function void close_pairs(int spread, output int across, output int same);
    longint unsigned gap;
    across = 0;
    same = 0;
    foreach (jobs[i]) begin
      for (int k = i + 1; k < jobs.size(); k++) begin
        if (ends[i] == 0 || ends[k] == 0) begin
          continue;
        end
        gap = ends[i] > ends[k] ? ends[i] - ends[k] : ends[k] - ends[i];
        if (gap <= 64'(spread)) begin
          if (read_ids[i] == read_ids[k]) begin
            same++;
          end else begin
            across++;
          end
        end
      end
    end
  endfunction
endclass

class test_lane_base extends tb_test;
  localparam byte unsigned GUARD = 8'h5A;
  localparam int GUARD_AFTER = 32;
  localparam int END_SPREAD = 4;

  typedef enum int {
    KIND_PLAIN,
    KIND_ON_LIMIT,
    KIND_UNDER_LIMIT,
    KIND_SMALL_LIMIT,
    KIND_RANDOM,
    KIND_ZERO,
    KIND_SAME_FILLED,
    KIND_RD_ERR,
    KIND_WR_ERR_LAST,
    KIND_WR_ERR_MID,
    KIND_DECOMPRESS,
    KIND_COUNT
  } kind_e;

  lane_end_meter meter;
  bit holding;
  bit tiny_pages;
  int holds;
  int offsets[$];
  tb_job checked[$];

  function new(tb_env env, string name);
    super.new(env, name);
    meter = new();
    env.port[0].listeners.push_back(meter);
  endfunction

  function void force_result(tb_job job, status_e status, int detail, string what);
    job.override_status = 1;
    job.forced_status = status;
    job.forced_detail = detail;
    job.label = $sformatf("%s, %s", name, what);
  endfunction

  // A corpus page that the model compresses within the page size, or one
  // pattern word with one byte changed. The latter gives a stream of one or
  // two beats, so that many lanes hold a single waiting burst at once.
  function void compressible_page(int size, bit word_mode, ref byte unsigned page[],
                                  ref byte unsigned stream[]);
    int kind;
    int position;
    if (tiny_pages || $urandom_range(2, 0) == 0) begin
      filled_page(size, $urandom_range(1, 0) ? 64'h0 : {$urandom, $urandom}, page);
      position = $urandom_range(1, 0) ? size - 1 : $urandom_range(size - 1, 0);
      page[position] = page[position] ^ 8'(1 << $urandom_range(7, 0));
      if (tb_ref::compress(page, word_mode, size, stream) == int'(ST_SUCCESS)) begin
        return;
      end
    end
    for (int tries = 0; tries < 200; tries++) begin
      kind = corpus_page($urandom_range(3999, 0), size, page);
      if (kind inside {CORPUS_ZERO, CORPUS_SAME_FILLED, CORPUS_RANDOM}) begin
        continue;
      end
      if (tb_ref::compress(page, word_mode, size, stream) == int'(ST_SUCCESS)) begin
        return;
      end
    end
    tb_report::error("no compressible corpus page found");
  endfunction

  function void filled_page(int size, bit [63:0] word, ref byte unsigned page[]);
    page = new[size];
    foreach (page[i]) begin
      page[i] = word[8*(i%8)+:8];
    end
  endfunction

  // the destination sits at a byte offset, with guard bytes on both sides
  function tb_job compress_at(const ref byte unsigned page[], input bit word_mode, int limit);
    tb_job job;
    int offset;
    offset = $urandom_range(31, 1);
    job = new_compress(0, page, word_mode, limit, 0, offset);
    env.mem.fill(64'(job.desc.dst_addr) - 64'(offset), offset, GUARD);
    env.mem.fill(64'(job.desc.dst_addr) + 64'(limit), GUARD_AFTER, GUARD);
    offsets.push_back(offset);
    checked.push_back(job);
    meter.watch(job);
    return job;
  endfunction

  function tb_job make_job(kind_e kind, bit big);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    longint unsigned addr;
    int size;
    int resp;
    bit word_mode;
    size = big ? PAGE_16K : PAGE_4K;
    word_mode = $urandom_range(1, 0);
    resp = $urandom_range(3, 2);
    case (kind)
      KIND_PLAIN: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, $urandom_range(1, 0) ? size : bound_of(size));
      end
      KIND_ON_LIMIT: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, stream.size());
      end
      KIND_UNDER_LIMIT: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, stream.size() - 1);
      end
      KIND_SMALL_LIMIT: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, $urandom_range(stream.size() / 2, 1));
      end
      KIND_RANDOM: begin
        random_page(size, page);
        job = compress_at(page, word_mode, size);
      end
      KIND_ZERO: begin
        filled_page(size, 64'h0, page);
        job = compress_at(page, word_mode, $urandom_range(1, 0) ? $urandom_range(8, 1) : size);
      end
      KIND_SAME_FILLED: begin
        filled_page(size, {$urandom, $urandom}, page);
        job = compress_at(page, word_mode, $urandom_range(1, 0) ? $urandom_range(8, 1) : size);
      end
      KIND_RD_ERR: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, size);
        addr = 64'(job.desc.src_addr) + 64'($urandom_range(1, 0) ? size - 1
                                                                 : $urandom_range(size - 1, 0));
        void'(env.mem.add_error(0, 0, addr, addr + 1, resp));
        force_result(job, status_e'(ST_RD_ERR), resp, "read error");
      end
      KIND_WR_ERR_LAST: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, $urandom_range(1, 0) ? stream.size() : size);
        addr = 64'(job.desc.dst_addr) + 64'(stream.size() - 1);
        void'(env.mem.add_error(0, 1, addr, addr + 1, resp));
        force_result(job, status_e'(ST_WR_ERR), resp, "write error on the last beat");
      end
      KIND_WR_ERR_MID: begin
        compressible_page(size, word_mode, page, stream);
        job = compress_at(page, word_mode, size);
        addr = 64'(job.desc.dst_addr) + 64'($urandom_range(stream.size() - 1, 0));
        void'(env.mem.add_error(0, 1, addr, addr + 1, resp));
        force_result(job, status_e'(ST_WR_ERR), resp, "write error");
      end
      default: begin
        compressible_page(size, word_mode, page, stream);
        job = new_decompress(0, stream, page, big);
      end
    endcase
    return job;
  endfunction

  // every ending once per group of jobs, in a random order
  function void add_mixed(ref tb_job jobs[$], input int count, bit with_16k = 1);
    kind_e kinds[$];
    while (count > 0) begin
      kinds.delete();
      for (int k = 0; k < KIND_COUNT; k++) begin
        kinds.push_back(kind_e'(k));
      end
      kinds.shuffle();
      foreach (kinds[i]) begin
        if (count == 0) begin
          break;
        end
        jobs.push_back(make_job(kinds[i], with_16k && kinds[i] inside {KIND_PLAIN, KIND_ON_LIMIT,
                                                                       KIND_ZERO}
                                                  && $urandom_range(5, 0) == 0));
        count--;
      end
    end
  endfunction

  // Write address and data are shut for long spans, alone or together, so
  // that packed beats wait in the lanes and leave in bursts on release.
  task hold_writes();
    int span;
    while (holding) begin
      env.port[0].aw_ready_pct = 100;
      env.port[0].w_ready_pct = 100;
      span = $urandom_range(300, 10);
      for (int i = 0; i < span && holding; i++) begin
        @(negedge env.ctl[0].clk);
      end
      shut_writes();
      span = $urandom_range(1_500, 100);
      for (int i = 0; i < span && holding; i++) begin
        @(negedge env.ctl[0].clk);
      end
    end
  endtask

  function void shut_writes();
    case ($urandom_range(3, 0))
      0: begin
        env.port[0].aw_ready_pct = 0;
        env.port[0].w_ready_pct = 0;
      end
      1: env.port[0].w_ready_pct = 0;
      2: env.port[0].aw_ready_pct = 0;
      default: begin
        env.port[0].aw_ready_pct = 20;
        env.port[0].w_ready_pct = 20;
      end
    endcase
    holds++;
  endfunction

  // Jobs start together, two for each compression lane, with the write
  // channels shut, so that every lane holds a finished page when they open.
  // Pages of one beat of output stay shut long enough for every lane to
  // finish encoding, and their bursts then leave within a few cycles.
  task run_wave(tb_job jobs[$], int queues, longint unsigned limit_cycles);
    shut_writes();
    foreach (jobs[i]) begin
      env.host[0].post(i % queues, jobs[i]);
    end
    for (int q = 0; q < queues; q++) begin
      env.host[0].ring(q);
    end
    repeat (tiny_pages ? $urandom_range(3_500, 2_500) : $urandom_range(3_000, 200)) begin
      @(negedge env.ctl[0].clk);
    end
    start_holds();
    env.host[0].wait_done(limit_cycles);
    stop_holds();
  endtask

  task start_holds();
    holding = 1;
    fork
      hold_writes();
    join_none
  endtask

  task stop_holds();
    holding = 0;
    repeat (2) @(negedge env.ctl[0].clk);
    env.port[0].aw_ready_pct = 100;
    env.port[0].w_ready_pct = 100;
  endtask

  // nothing past a successful stream, and nothing outside the destination
  function void check_destinations();
    byte unsigned data[];
    longint unsigned destination;
    int limit;
    foreach (checked[i]) begin
      if (!checked[i].done) begin
        continue;
      end
      destination = 64'(checked[i].desc.dst_addr);
      limit = int'(checked[i].desc.length);
      env.mem.read_bytes(destination - 64'(offsets[i]), offsets[i], data);
      foreach (data[k]) begin
        if (data[k] != GUARD) begin
          tb_report::error($sformatf("%s: byte %0d before the destination written",
                                     checked[i].describe(), offsets[i] - k));
          break;
        end
      end
      env.mem.read_bytes(destination + 64'(limit), GUARD_AFTER, data);
      foreach (data[k]) begin
        if (data[k] != GUARD) begin
          tb_report::error($sformatf("%s: byte %0d past the limit written",
                                     checked[i].describe(), k));
          break;
        end
      end
      if (checked[i].record.status == ST_SUCCESS) begin
        env.mem.read_bytes(destination + 64'(checked[i].record.out_size),
                           limit - int'(checked[i].record.out_size), data);
        foreach (data[k]) begin
          if (data[k] != CANARY) begin
            tb_report::error($sformatf("%s: byte %0d past the stream of %0d bytes written",
                                       checked[i].describe(), checked[i].record.out_size + k,
                                       checked[i].record.out_size));
            break;
          end
        end
      end
    end
  endfunction

  // A job's last read beat or last write burst stands in for its done
  // report, which the ports do not show.
  function void report_ends(string phase, bit required);
    int across;
    int same;
    int across_wide;
    int same_wide;
    meter.close_pairs(END_SPREAD, across, same);
    meter.close_pairs(4 * END_SPREAD, across_wide, same_wide);
    figure($sformatf("%s: job pairs ending within %0d cycles: %0d on different read IDs, %0d on one; within %0d: %0d and %0d",
                     phase, END_SPREAD, across, same, 4 * END_SPREAD, across_wide, same_wide));
    if (required && across == 0) begin
      tb_report::error($sformatf("%s: no two jobs of different lanes ended within %0d cycles", phase,
                                 END_SPREAD));
    end
  endfunction

  function void clear_meter();
    meter.jobs.delete();
    meter.ends.delete();
    meter.read_ids.delete();
    meter.by_page.delete();
  endfunction

  // every ending named must have been seen
  function void require_statuses(status_e statuses[$], int unsigned earlier[16]);
    foreach (statuses[i]) begin
      if (env.sb.by_status[statuses[i]] == earlier[statuses[i]]) begin
        tb_report::error($sformatf("no record with status %0d", statuses[i]));
      end
    end
  endfunction
endclass
