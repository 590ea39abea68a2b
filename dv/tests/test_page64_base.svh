// reads and writes of one job, as seen at the AXI port
class page64_track;
  tb_job job;
  int instance_id;
  longint unsigned source;
  longint unsigned source_end;
  longint unsigned destination;
  longint unsigned destination_end;
  int read_id = -1;
  int read_bursts;
  int read_beats;
  longint unsigned first_read;
  longint unsigned last_read_beat;
  int write_id = -1;
  int write_bursts;
  int write_beats;
  longint unsigned first_write;
  longint unsigned last_answer;
  int verify_id = -1;
  int verify_bursts;
  longint unsigned first_verify_read;
endclass

// Charges every data burst to the job whose buffer holds it. Buffers never
// share a beat, so the beat-aligned ranges tell the jobs apart.
class page64_watch extends tb_b_listener;
  page64_track tracks[$];
  // descriptor reads on ID 0: cycle at which each SQ slot's data returned
  longint unsigned slot_returned[2][longint unsigned];

  function page64_track add(int instance_id, tb_job job);
    page64_track track;
    longint unsigned length;
    track = new();
    track.job = job;
    track.instance_id = instance_id;
    length = job.compress() ? 64'(job.page_size()) : 64'(job.length());
    track.source = 64'(job.desc.src_addr) & ~64'h1F;
    track.source_end = 64'(job.desc.src_addr) + length;
    length = job.compress() ? 64'(job.length()) : 64'(job.page_size());
    track.destination = 64'(job.desc.dst_addr) & ~64'h1F;
    track.destination_end = 64'(job.desc.dst_addr) + length;
    tracks.push_back(track);
    return track;
  endfunction

  function page64_track of_job(tb_job job);
    foreach (tracks[i]) begin
      if (tracks[i].job == job) begin
        return tracks[i];
      end
    end
    return null;
  endfunction

  function page64_track holding(int instance_id, longint unsigned addr, bit in_destination);
    foreach (tracks[i]) begin
      if (tracks[i].instance_id != instance_id) begin
        continue;
      end
      if (in_destination ? addr >= tracks[i].destination && addr < tracks[i].destination_end
                         : addr >= tracks[i].source && addr < tracks[i].source_end) begin
        return tracks[i];
      end
    end
    return null;
  endfunction

  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
    page64_track track;
    track = holding(instance_id, burst.addr, 0);
    if (track != null) begin
      if (track.read_bursts == 0) begin
        track.read_id = burst.id;
        track.first_read = cycle;
      end
      track.read_bursts++;
      return;
    end
    track = holding(instance_id, burst.addr, 1);
    if (track != null) begin
      if (track.verify_bursts == 0) begin
        track.verify_id = burst.id;
        track.first_verify_read = cycle;
      end
      track.verify_bursts++;
    end
  endfunction

  virtual function void read_beat(int instance_id, int id, longint unsigned addr, int resp,
                                  bit last, longint unsigned cycle);
    page64_track track;
    if (id == 0) begin
      slot_returned[instance_id][addr] = cycle;
      return;
    end
    track = holding(instance_id, addr, 0);
    if (track != null && id == track.read_id) begin
      track.read_beats++;
      track.last_read_beat = cycle;
    end
  endfunction

  virtual function void burst_written(int instance_id, tb_burst_t burst, longint unsigned cycle);
    page64_track track;
    track = holding(instance_id, burst.addr, 1);
    if (track == null) begin
      return;
    end
    if (track.write_bursts == 0) begin
      track.write_id = burst.id;
      track.first_write = cycle;
    end
    track.write_bursts++;
    track.write_beats += burst.len + 1;
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst,
                                       longint unsigned cycle);
    page64_track track;
    track = holding(instance_id, burst.addr, 1);
    if (track != null) begin
      track.last_answer = cycle;
    end
  endfunction

  // cycle at which the beat holding a descriptor returned, 0 if not yet
  function longint unsigned descriptor_returned(int instance_id, longint unsigned slot);
    longint unsigned beat;
    beat = slot & ~64'h1F;
    return slot_returned[instance_id].exists(beat) ? slot_returned[instance_id][beat] : 0;
  endfunction

  function void forget(int instance_id);
    page64_track kept[$];
    foreach (tracks[i]) begin
      if (tracks[i].instance_id != instance_id) begin
        kept.push_back(tracks[i]);
      end
    end
    tracks = kept;
    slot_returned[instance_id].delete();
  endfunction
endclass

class test_page64_base extends tb_test;
  localparam int PAGE_BEATS = PAGE_64K / BEAT_BYTES;
  localparam bit [3:0] EVENT_CORRECTED = 4'd1;
  localparam bit [3:0] EVENT_JOB_ERROR = 4'd3;

  page64_watch watch;
  int corpus_next;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  task set_up(int latency_low, int latency_high, bit both = 0);
    watch = new();
    env.port[0].listeners.push_back(watch);
    env.port[1].listeners.push_back(watch);
    bring_up(both);
    env.set_latency(latency_low, latency_high);
    corpus_next = 2000;
  endtask

  function void big_page(ref byte unsigned page[]);
    void'(corpus_page(corpus_next, PAGE_64K, page));
    corpus_next++;
  endfunction

  function void small_page(ref byte unsigned page[]);
    int kind;
    do begin
      kind = corpus_page(corpus_next, PAGE_4K, page);
      corpus_next++;
    end while (kind == CORPUS_ZERO || kind == CORPUS_SAME_FILLED);
  endfunction

  // a 64 KB page whose model stream in the mode is at least lower bytes long
  function void big_page_streaming(bit word_mode, int lower, ref byte unsigned page[],
                                   ref byte unsigned stream[]);
    for (int tries = 0; tries < 20; tries++) begin
      big_page(page);
      void'(tb_ref::compress(page, word_mode, PAGE_64K, stream));
      if (stream.size() >= lower) begin
        return;
      end
    end
    tb_report::error($sformatf("no 64 KB page has a stream of %0d bytes or more", lower));
  endfunction

  function tb_job compress_job(int inst, const ref byte unsigned page[], input bit word_mode,
                               int limit = -1, bit verify = 0);
    return new_compress(inst, page, int'(word_mode), limit, verify);
  endfunction

  // the page size follows page.size()
  function tb_job decompress_job(int inst, const ref byte unsigned stream[],
                                 const ref byte unsigned page[]);
    return new_decompress(inst, stream, page, page.size() == PAGE_16K, 1, -1, 0, 0, 0, -1, '1,
                          '1, page.size() == PAGE_64K);
  endfunction

  function tb_job small_compress(int inst, bit word_mode);
    byte unsigned page[];
    small_page(page);
    return compress_job(inst, page, word_mode);
  endfunction

  function tb_job small_decompress(int inst);
    byte unsigned page[];
    byte unsigned stream[];
    small_page(page);
    void'(tb_ref::compress(page, 0, PAGE_4K, stream));
    return decompress_job(inst, stream, page);
  endfunction

  function void force_result(tb_job job, status_e status, int detail);
    job.override_status = 1;
    job.forced_status = status;
    job.forced_detail = detail;
  endfunction

  // only the lane given keeps its kind in service (0 to 3 compression, 4 to 7
  // decompression); -1 puts every lane back
  task only_lane(int inst, int lane);
    bit [7:0] others;
    bit [31:0] lanes;
    if (lane < 0) begin
      env.host[inst].write_reg(REG_LANE_CTRL, 0);
      return;
    end
    others = ~(8'd1 << lane) & (lane < 4 ? 8'h0F : 8'hF0);
    env.host[inst].write_reg(REG_LANE_CTRL, 32'(others));
    for (int tries = 0; tries < 10_000; tries++) begin
      env.host[inst].read_reg(REG_LANE_STATUS, lanes);
      if ((lanes[15:8] & others) == others) begin
        return;
      end
      repeat (8) @(negedge env.ctl[inst].clk);
    end
    tb_report::error($sformatf("lanes 0x%02h never left service (LANE_STATUS 0x%04h)", others,
                               lanes[15:0]));
  endtask

  task wait_lanes(int inst, bit [7:0] mask, int limit_cycles);
    bit [31:0] lanes;
    longint unsigned start;
    start = env.host[inst].cycle();
    forever begin
      env.host[inst].read_reg(REG_LANE_STATUS, lanes);
      if ((lanes[7:0] & mask) == mask) begin
        return;
      end
      if (env.host[inst].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("lanes 0x%02h never all held a job (LANE_STATUS 0x%02h)", mask,
                                   lanes[7:0]));
        return;
      end
      repeat (4) @(negedge env.ctl[inst].clk);
    end
  endtask

  // waits until the job has read or written beats of its page; reached is 0
  // when it ended first
  task wait_progress(page64_track track, bit writes, int beats, int limit_cycles,
                     output bit reached);
    longint unsigned start;
    start = env.host[track.instance_id].cycle();
    reached = 0;
    forever begin
      if ((writes ? track.write_beats : track.read_beats) >= beats) begin
        reached = !track.job.done;
        return;
      end
      if (track.job.done) begin
        return;
      end
      if (env.host[track.instance_id].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("%s: %0d of %0d %s beats after %0d cycles",
                                   track.job.describe(),
                                   writes ? track.write_beats : track.read_beats, beats,
                                   writes ? "write" : "read", limit_cycles));
        return;
      end
      @(negedge env.ctl[track.instance_id].clk);
    end
  endtask

  task wait_job(tb_job job, int limit_cycles);
    longint unsigned start;
    start = env.host[job.instance_id].cycle();
    while (!job.done) begin
      if (env.host[job.instance_id].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("%s: no record after %0d cycles", job.describe(),
                                   limit_cycles));
        return;
      end
      repeat (4) @(negedge env.ctl[job.instance_id].clk);
    end
  endtask

  // the queue is enabled again from slot 0
  task restart_queue(int inst, int q);
    env.host[inst].stop_polling[q] = 1;
    repeat (20) @(negedge env.ctl[inst].clk);
    env.host[inst].enable_queue(q);
  endtask

  // every entry of the log, oldest first, popped, and ERR_STATUS cleared
  task take_log(int inst, output bit [31:0] entries[$]);
    bit [31:0] status;
    bit [31:0] entry;
    entries.delete();
    env.host[inst].read_reg(REG_LOG_STATUS, status);
    if (status[8]) begin
      tb_report::error("error log overflowed");
      env.host[inst].write_reg(REG_LOG_STATUS, 32'h100);
    end
    for (int i = 0; i < int'(status[4:0]); i++) begin
      env.host[inst].read_reg(REG_LOG_DATA, entry);
      env.host[inst].write_reg(REG_LOG_POP, 0);
      entries.push_back(entry);
    end
    env.host[inst].write_reg(REG_ERR_STATUS, 1);
  endtask

  // exactly one entry, of this event, lane and queue
  function void check_entry(const ref bit [31:0] entries[$], input bit [3:0] event_code,
                            int lane, int q, bit [7:0] detail, string what);
    if (entries.size() != 1) begin
      tb_report::error($sformatf("%s: log holds %0d entries, expected 1", what, entries.size()));
      foreach (entries[i]) begin
        $display("    entry 0x%08h", entries[i]);
      end
      return;
    end
    if (entries[0][3:0] != event_code || int'(entries[0][7:4]) != lane
        || entries[0][31:24] != detail
        || (event_code == EVENT_JOB_ERROR && int'(entries[0][11:8]) != q)) begin
      tb_report::error($sformatf("%s: log entry 0x%08h, expected event %0d lane %0d queue %0d detail 0x%02h",
                                 what, entries[0], event_code, lane, q, detail));
    end
  endfunction

  static function bit [63:0] word64(const ref byte unsigned page[], input int at);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = page[at+i];
    end
    return value;
  endfunction

  static function int size_of(cpl_t record);
    return int'({record.out_size_hi, record.out_size});
  endfunction
endclass
