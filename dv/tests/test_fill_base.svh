// source reads of one compression job, as seen at the AXI port
class fill_track;
  tb_job job;
  int instance_id;
  longint unsigned base;
  int size;
  int id = -1;
  int bursts;
  int beats_asked;
  int beats;
  int error_beats;
  longint unsigned first_read;
  longint unsigned last_beat;
  int beats_at_stop = -1;
endclass

// Follows the source reads of the watched compression jobs. A job reads its
// page in 256-byte bursts in page order on one compression read ID, and the
// reads of two jobs on one ID never interleave. A 16 KB job starts only on a
// lane that has no read outstanding, and no other job reads on that ID until
// the last beat of the 16 KB job has returned.
class fill_watch extends tb_b_listener;
  fill_track by_page[longint unsigned];
  fill_track tracks[$];
  fill_track last_owner[2][16];
  fill_track read_owner[2][16][$];
  longint unsigned read_cycle[2][16][$];
  int started_16k;
  int started_16k_crowded;
  int most_busy_at_16k;
  int errors_seen;

  static function longint unsigned key(int instance_id, longint unsigned addr);
    return (64'(instance_id) << 48) | (addr >> 12);
  endfunction

  function void add(int instance_id, tb_job job);
    fill_track track;
    track = new();
    track.job = job;
    track.instance_id = instance_id;
    track.base = 64'(job.desc.src_addr);
    track.size = job.page_size();
    for (int page = 0; page < track.size / PAGE_4K; page++) begin
      by_page[key(instance_id, track.base + 64'(PAGE_4K * page))] = track;
    end
    tracks.push_back(track);
  endfunction

  function fill_track find(int instance_id, longint unsigned addr);
    longint unsigned name;
    name = key(instance_id, addr);
    return by_page.exists(name) ? by_page[name] : null;
  endfunction

  function fill_track of_job(tb_job job);
    foreach (tracks[i]) begin
      if (tracks[i].job == job) begin
        return tracks[i];
      end
    end
    return null;
  endfunction

  function bit outstanding(int instance_id, int id, fill_track except);
    foreach (tracks[i]) begin
      if (tracks[i].instance_id == instance_id && tracks[i].id == id && tracks[i] != except
          && tracks[i].beats < tracks[i].beats_asked) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void fail(fill_track track, string message);
    tb_report::error($sformatf("%s: %s", track.job.describe(), message));
  endfunction

  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
    fill_track track;
    int busy;
    track = find(instance_id, burst.addr);
    if (track == null) begin
      return;
    end
    if (burst.id < 1 || burst.id > NUM_CLANES) begin
      fail(track, $sformatf("source read on id %0d, not a compression lane", burst.id));
    end
    if (track.id < 0) begin
      track.id = burst.id;
      track.first_read = cycle;
      if (track.size == PAGE_16K) begin
        if (outstanding(instance_id, burst.id, track)) begin
          fail(track, $sformatf("16 KB page started on id %0d with another job's reads outstanding",
                                burst.id));
        end
        busy = 0;
        for (int id = 1; id <= NUM_CLANES; id++) begin
          busy += int'(id != burst.id && outstanding(instance_id, id, null));
        end
        started_16k++;
        started_16k_crowded += int'(busy == NUM_CLANES - 1);
        if (busy > most_busy_at_16k) begin
          most_busy_at_16k = busy;
        end
      end
    end else if (track.id != burst.id) begin
      fail(track, $sformatf("source read on id %0d after id %0d", burst.id, track.id));
    end
    if (track.bursts > 0 && last_owner[instance_id][burst.id] != track) begin
      fail(track, $sformatf("reads resumed on id %0d after another job's", burst.id));
    end
    if (burst.addr != track.base + 64'(BURST_BYTES * track.bursts)
        || burst.len != MAX_BURST_BEATS - 1) begin
      fail(track, $sformatf("burst %0d reads 0x%0h length %0d, expected 0x%0h length %0d",
                            track.bursts, burst.addr, burst.len + 1,
                            track.base + 64'(BURST_BYTES * track.bursts), MAX_BURST_BEATS));
    end
    track.bursts++;
    track.beats_asked += burst.len + 1;
    last_owner[instance_id][burst.id] = track;
    read_owner[instance_id][burst.id].push_back(track);
    read_cycle[instance_id][burst.id].push_back(cycle);
  endfunction

  virtual function void read_beat(int instance_id, int id, longint unsigned addr, int resp,
                                  bit last, longint unsigned cycle);
    fill_track track;
    track = find(instance_id, addr);
    if (track == null) begin
      return;
    end
    track.beats++;
    track.last_beat = cycle;
    if (resp != 0) begin
      track.error_beats++;
      errors_seen++;
    end
  endfunction

  // the job that read on the same ID just before this one
  function tb_job previous_on_lane(tb_job job);
    fill_track track;
    track = of_job(job);
    if (track == null || track.id < 0) begin
      return null;
    end
    for (int k = 1; k < read_owner[track.instance_id][track.id].size(); k++) begin
      if (read_owner[track.instance_id][track.id][k] == track) begin
        return read_owner[track.instance_id][track.id][k-1].job;
      end
    end
    return null;
  endfunction

  // a reset forgets the instance's jobs and their reads
  function void forget(int instance_id);
    fill_track kept[$];
    longint unsigned names[$];
    foreach (by_page[name]) begin
      if (by_page[name].instance_id == instance_id) begin
        names.push_back(name);
      end
    end
    foreach (names[i]) begin
      by_page.delete(names[i]);
    end
    foreach (tracks[i]) begin
      if (tracks[i].instance_id != instance_id) begin
        kept.push_back(tracks[i]);
      end
    end
    tracks = kept;
    for (int id = 0; id < 16; id++) begin
      last_owner[instance_id][id] = null;
      read_owner[instance_id][id].delete();
      read_cycle[instance_id][id].delete();
    end
  endfunction

  // marks the beats each open job had when its queue was stopped
  function void mark_stop(int instance_id, int queue_id);
    foreach (tracks[i]) begin
      if (tracks[i].instance_id == instance_id && tracks[i].job.queue_id == queue_id
          && !tracks[i].job.done) begin
        tracks[i].beats_at_stop = tracks[i].beats;
      end
    end
  endfunction

  // every record came after the last beat its job asked for, a whole page
  // was read for every result that needs one, and no other job read on the
  // lane of a 16 KB job while it loaded
  function void check();
    fill_track track;
    foreach (tracks[i]) begin
      track = tracks[i];
      if (!track.job.done) begin
        continue;
      end
      if (track.beats != track.beats_asked) begin
        fail(track, $sformatf("record with %0d of %0d read beats returned", track.beats,
                              track.beats_asked));
      end else if (track.beats > 0 && track.last_beat >= track.job.done_cycle) begin
        fail(track, $sformatf("record seen at cycle %0d before the last read beat at %0d",
                              track.job.done_cycle, track.last_beat));
      end
      if (track.job.record.status inside {ST_SUCCESS, ST_PATTERN, ST_INCOMPRESSIBLE}
          && track.beats != track.size / BEAT_BYTES) begin
        fail(track, $sformatf("status %0d after %0d of %0d page beats", track.job.record.status,
                              track.beats, track.size / BEAT_BYTES));
      end
      if (track.job.record.status == ST_RD_ERR && track.error_beats == 0) begin
        fail(track, "RD_ERR without an error beat");
      end
      if (track.error_beats > 0 && track.job.record.status != ST_RD_ERR
          && track.job.record.status != ST_ABORTED) begin
        fail(track, $sformatf("status %0d after an error beat", track.job.record.status));
      end
      if (track.beats_at_stop >= 0 && track.beats_at_stop < track.size / BEAT_BYTES
          && track.job.record.status != ST_ABORTED) begin
        fail(track, $sformatf("status %0d, but the abort came with %0d of %0d page beats read",
                              track.job.record.status, track.beats_at_stop,
                              track.size / BEAT_BYTES));
      end
      if (track.size == PAGE_16K && track.id > 0) begin
        for (int k = 0; k < read_owner[track.instance_id][track.id].size(); k++) begin
          if (read_owner[track.instance_id][track.id][k] != track
              && read_cycle[track.instance_id][track.id][k] >= track.first_read
              && read_cycle[track.instance_id][track.id][k] <= track.last_beat) begin
            fail(track, $sformatf("%s read on id %0d at cycle %0d while the 16 KB page loaded",
                                  read_owner[track.instance_id][track.id][k].job.describe(),
                                  track.id, read_cycle[track.instance_id][track.id][k]));
          end
        end
      end
    end
  endfunction
endclass

class test_fill_base extends tb_test;
  localparam int BIG_QUEUE = 3;
  localparam int OTHER_BIG_QUEUE = 4;
  localparam int BACKGROUND_QUEUES = 3;

  fill_watch watch;
  int corpus_next;
  bit background_on;
  int background_running;
  tb_job all_jobs[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  task set_up(int latency_low, int latency_high);
    watch = new();
    env.port[0].listeners.push_back(watch);
    env.port[1].listeners.push_back(watch);
    bring_up();
    env.set_latency(latency_low, latency_high);
    corpus_next = 1000;
  endtask

  static function string size_text(bit big);
    if (big) begin
      return "16 KB";
    end
    return "4 KB";
  endfunction

  // a corpus page that is not a pattern, compressed at the page size limit
  function tb_job page_job(int inst, bit big, bit word_mode, string label);
    byte unsigned page[];
    int kind;
    tb_job job;
    do begin
      kind = corpus_page(corpus_next, big ? PAGE_16K : PAGE_4K, page);
      corpus_next++;
    end while (kind == CORPUS_ZERO || kind == CORPUS_SAME_FILLED);
    job = new_compress(inst, page, word_mode);
    job.label = $sformatf("%s %s", name, label);
    watch.add(inst, job);
    all_jobs.push_back(job);
    return job;
  endfunction

  // 4 KB jobs in both modes on each background queue until told to stop
  task feed_background(int q);
    tb_job job;
    background_running++;
    while (background_on && !env.host[0].halted) begin
      job = page_job(0, 0, $urandom_range(1, 0), "background");
      env.host[0].post(q, job);
      env.host[0].ring(q);
      @(negedge env.ctl[0].clk);
    end
    background_running--;
  endtask

  task start_background();
    background_on = 1;
    for (int q = 0; q < BACKGROUND_QUEUES; q++) begin
      fork
        automatic int k = q;
        feed_background(k);
      join_none
    end
  endtask

  task stop_background();
    background_on = 0;
    while (background_running > 0) begin
      @(negedge env.ctl[0].clk);
    end
  endtask

  task set_up_queues();
    for (int q = 0; q < BACKGROUND_QUEUES; q++) begin
      env.host[0].setup_queue(q, 2, 2);
    end
    env.host[0].setup_queue(BIG_QUEUE, 3, 3);
    env.host[0].setup_queue(OTHER_BIG_QUEUE, 3, 3);
  endtask

  task wait_all_lanes(int limit_cycles = 20_000);
    bit [31:0] lanes;
    longint unsigned start;
    start = env.host[0].cycle();
    forever begin
      env.host[0].read_reg(REG_LANE_STATUS, lanes);
      if (lanes[3:0] == 4'hF) begin
        return;
      end
      if (env.host[0].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("compression lanes never all busy (0x%02h)", lanes[7:0]));
        return;
      end
      repeat (4) @(negedge env.ctl[0].clk);
    end
  endtask

  task read_sq_head(int q, output int head);
    bit [31:0] data;
    env.host[0].read_reg(queue_reg(q, Q_SQ_HEAD), data);
    head = int'(data[11:0]);
  endtask

  // The job's descriptor was accepted, its page is not read yet and every
  // compression lane holds a job, so a 16 KB page has to wait for a lane.
  // reached is 0 when the reads started first.
  task wait_accepted_idle(tb_job job, int limit_cycles, output bit reached);
    fill_track track;
    bit [31:0] lanes;
    int head;
    longint unsigned start;
    track = watch.of_job(job);
    start = env.host[0].cycle();
    reached = 0;
    forever begin
      read_sq_head(job.queue_id, head);
      if (track.bursts > 0) begin
        return;
      end
      if (head > job.sq_index) begin
        env.host[0].read_reg(REG_LANE_STATUS, lanes);
        reached = track.bursts == 0 && lanes[3:0] == 4'hF;
        return;
      end
      if (env.host[0].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("%s: never accepted", job.describe()));
        return;
      end
      repeat (2) @(negedge env.ctl[0].clk);
    end
  endtask

  // waits for at least beats of the job's page to return
  task wait_beats(tb_job job, int beats, int limit_cycles);
    fill_track track;
    longint unsigned start;
    track = watch.of_job(job);
    start = env.host[0].cycle();
    while (track.beats < beats && !job.done) begin
      @(negedge env.ctl[0].clk);
      if (env.host[0].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("%s: %0d of %0d beats after %0d cycles", job.describe(),
                                   track.beats, beats, limit_cycles));
        return;
      end
    end
  endtask

  task wait_first_read(tb_job job, int limit_cycles);
    fill_track track;
    longint unsigned start;
    track = watch.of_job(job);
    start = env.host[0].cycle();
    while (track.bursts == 0 && !job.done) begin
      @(negedge env.ctl[0].clk);
      if (env.host[0].cycle() - start > 64'(limit_cycles)) begin
        tb_report::error($sformatf("%s: no read after %0d cycles", job.describe(), limit_cycles));
        return;
      end
    end
  endtask

  // records exist exactly for the descriptors before SQ_HEAD; returns how
  // many were accepted
  task settle(int q, tb_job jobs[$], output int accepted);
    int head;
    read_sq_head(q, head);
    repeat (200) @(negedge env.ctl[0].clk);
    accepted = 0;
    foreach (jobs[i]) begin
      if (jobs[i].sq_index < head) begin
        accepted++;
        if (!jobs[i].done) begin
          tb_report::error($sformatf("%s: accepted but no record", jobs[i].describe()));
        end
      end else begin
        if (jobs[i].done) begin
          tb_report::error($sformatf("%s: record for a descriptor past SQ_HEAD %0d",
                                     jobs[i].describe(), head));
        end
        if (watch.of_job(jobs[i]) != null && watch.of_job(jobs[i]).bursts > 0) begin
          tb_report::error($sformatf("%s: page read for a descriptor past SQ_HEAD %0d",
                                     jobs[i].describe(), head));
        end
        env.host[0].discard(jobs[i]);
      end
    end
  endtask

  task wait_jobs(tb_job jobs[$], int limit_cycles);
    longint unsigned start;
    bit open;
    start = env.host[0].cycle();
    forever begin
      open = 0;
      foreach (jobs[i]) begin
        open |= !jobs[i].done;
      end
      if (!open) begin
        return;
      end
      if (env.host[0].cycle() - start > 64'(limit_cycles)) begin
        foreach (jobs[i]) begin
          if (!jobs[i].done) begin
            tb_report::error($sformatf("%s: no record after %0d cycles", jobs[i].describe(),
                                       limit_cycles));
          end
        end
        return;
      end
      repeat (8) @(negedge env.ctl[0].clk);
    end
  endtask

  // the queue is enabled again from slot 0
  task restart_queue(int q);
    env.host[0].stop_polling[q] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    env.host[0].enable_queue(q);
  endtask

  function void finish();
    watch.check();
    figure($sformatf("%0d jobs in %0d cycles, %0d 16 KB pages started, %0d of them with the three other compression lanes reading, %0d error beats, %0d read id switches inside a burst",
                     all_jobs.size(), env.host[0].cycle(), watch.started_16k,
                     watch.started_16k_crowded, watch.errors_seen, env.port[0].id_switches));
  endfunction
endclass
