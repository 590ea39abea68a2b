typedef struct {
  longint unsigned low;
  longint unsigned high;
} phys_range_t;

// bursts that reached memory, by physical address, and requests by space
class space_monitor extends tb_b_listener;
  int instance_id;
  tb_burst_t written[$];
  int reads[int];
  int writes[int];

  function new(int instance_id);
    this.instance_id = instance_id;
  endfunction

  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
    if (instance_id == this.instance_id) begin
      reads[burst.space]++;
    end
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst,
                                       longint unsigned cycle);
    if (instance_id == this.instance_id) begin
      writes[burst.space]++;
      if (burst.resp == 0) begin
        written.push_back(burst);
      end
    end
  endfunction
endclass

class test_pasid_spaces extends tb_test;
  localparam int PASID_A = 'h00011;
  localparam int PASID_B = 'hF00A2;
  localparam int UNTAGGED_PRIV_PASID = 'h00033;
  localparam int QUEUE_UNTAGGED = 0;
  localparam int QUEUE_A = 1;
  localparam int QUEUE_B = 2;
  localparam int QUEUE_PRIV = 3;

  tb_host host;
  space_monitor monitor;
  phys_range_t allowed[$];
  tb_job jobs[$];

  function new(tb_env env);
    super.new(env, "pasid_spaces");
  endfunction

  function void allow(int space, longint unsigned iova, longint unsigned length);
    phys_range_t range;
    longint unsigned chunk;
    while (length > 0) begin
      chunk = 64'h1000 - (iova & 64'hFFF);
      chunk = chunk < length ? chunk : length;
      range.low = host.phys_of(space, iova);
      range.high = range.low + chunk;
      allowed.push_back(range);
      iova += chunk;
      length -= chunk;
    end
  endfunction

  function bit is_allowed(longint unsigned phys);
    foreach (allowed[i]) begin
      if (phys >= allowed[i].low && phys < allowed[i].high) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // one job of a kind in a space; kind 0 byte and 1 word compression, 2
  // decompression, 3 compression with verify
  function tb_job make_job(int kind, int space, int page_index, longint unsigned iova);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;

    // Every job must end SUCCESS to show where its bytes land, so a page the
    // model reports as a pattern or as incompressible in the job's mode is
    // passed over for a later page of the seed's corpus.
    void'(corpus_page(page_index, PAGE_4K, page));
    while (tb_ref::compress(page, kind == 1, PAGE_4K, stream) != int'(ST_SUCCESS)) begin
      page_index += 64;
      void'(corpus_page(page_index, PAGE_4K, page));
    end

    if (kind == 2) begin
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (iova == '1) begin
        job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, space);
      end else begin
        job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, space, iova + 64'hFC5,
                             iova + 64'h8000);
      end
    end else if (iova == '1) begin
      job = new_compress(0, page, kind == 1, -1, kind == 3, -1, space);
    end else begin
      job = new_compress(0, page, kind == 1, -1, kind == 3, -1, space, iova,
                         iova + 64'h8F13);
    end
    job.label = $sformatf("%s kind %0d space %0d", name, kind, space);
    return job;
  endfunction

  virtual task run();
    longint unsigned iova;
    int queue_of[4];
    int space_of[4];
    tb_job job;
    int index;
    int stray;

    host = env.host[0];
    monitor = new(0);
    env.port[0].listeners.push_back(monitor);
    bring_up();
    env.set_latency(60, 140);
    env.iommu[0].set_walk_latency(30);

    // two PASIDs, plain untagged, and untagged privileged with a PASID that
    // must not reach the port while ENABLE is 0
    host.setup_queue_pasid(QUEUE_A, PASID_A, 0);
    host.setup_queue_pasid(QUEUE_B, PASID_B, 1);
    host.setup_queue_pasid(QUEUE_PRIV, UNTAGGED_PRIV_PASID, 1, 0);
    host.check_reg(queue_reg(QUEUE_A, Q_PASID), 32'h8000_0000 | PASID_A);
    host.check_reg(queue_reg(QUEUE_B, Q_PASID), 32'hC000_0000 | PASID_B);
    host.check_reg(queue_reg(QUEUE_PRIV, Q_PASID), 32'h4000_0000 | UNTAGGED_PRIV_PASID);
    host.setup_queue(QUEUE_UNTAGGED, 4, 4);
    host.setup_queue(QUEUE_A, 4, 4);
    host.setup_queue(QUEUE_B, 4, 4);
    host.setup_queue(QUEUE_PRIV, 4, 4);
    if (host.sq_base[QUEUE_A] != host.sq_base[QUEUE_B]
        || host.phys_of(PASID_A, host.sq_base[QUEUE_A])
           == host.phys_of(PASID_B, host.sq_base[QUEUE_B])) begin
      tb_report::error("the rings of the two PASID queues do not share I/O addresses");
    end
    queue_of = '{QUEUE_A, QUEUE_B, QUEUE_UNTAGGED, QUEUE_PRIV};
    space_of = '{PASID_A, PASID_B, -1, -1};

    // the two PASID jobs of a kind use the same I/O addresses and different pages
    for (int kind = 0; kind < 4; kind++) begin
      iova = tb_host::SPACE_BASE + 64'h0100_0000 + 64'(kind) * 64'h0001_0000;
      for (int user = 0; user < 4; user++) begin
        index = 400 + 4 * kind + user;
        job = make_job(kind, space_of[user], index, user < 2 ? iova : '1);
        jobs.push_back(job);
        host.post(queue_of[user], job);
      end
    end
    foreach (jobs[i]) begin
      if (jobs[i].queue_id == QUEUE_B && jobs[i].desc.src_addr != jobs[i - 1].desc.src_addr) begin
        tb_report::error("the PASID jobs of one kind do not share I/O addresses");
      end
      if (jobs[i].compress()) begin
        allow(jobs[i].space, 64'(jobs[i].desc.dst_addr), 64'(jobs[i].desc.length));
      end else begin
        allow(jobs[i].space, 64'(jobs[i].desc.dst_addr), 64'(jobs[i].page_size()));
      end
    end
    foreach (queue_of[i]) begin
      allow(host.queue_space[queue_of[i]], host.cq_base[queue_of[i]],
            64'(16 * host.cq_entries[queue_of[i]]));
      host.ring(queue_of[i]);
    end
    host.wait_done(400_000);

    // every byte written lies in a destination or ring of its own space
    foreach (monitor.written[i]) begin
      for (int beat = 0; beat <= monitor.written[i].len; beat++) begin
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (monitor.written[i].strb[beat][lane]
              && !is_allowed(monitor.written[i].phys + 64'(BEAT_BYTES * beat + lane))) begin
            stray++;
          end
        end
      end
    end
    if (stray > 0) begin
      tb_report::error($sformatf("%0d bytes written outside the destinations and rings", stray));
    end
    foreach (jobs[i]) begin
      if (jobs[i].done && jobs[i].record.status != ST_SUCCESS) begin
        tb_report::error($sformatf("%s: status %0d", jobs[i].describe(), jobs[i].record.status));
      end
    end
    figure($sformatf("%0d jobs in four spaces, %0d bursts written, %0d stray bytes",
                     jobs.size(), monitor.written.size(), stray));
    figure($sformatf("reads untagged %0d, PASID A %0d, PASID B %0d; writes %0d, %0d, %0d",
                     monitor.reads[-1], monitor.reads[PASID_A], monitor.reads[PASID_B],
                     monitor.writes[-1], monitor.writes[PASID_A], monitor.writes[PASID_B]));
    figure($sformatf("translations: %0d walks, %0d hits, %0d faults", env.iommu[0].walks,
                     env.iommu[0].hits, env.iommu[0].faults));
    if (monitor.reads[PASID_A] == 0 || monitor.reads[PASID_B] == 0 || monitor.reads[-1] == 0) begin
      tb_report::error("a space saw no reads");
    end
    if (env.iommu[0].faults != 0) begin
      tb_report::error("a burst faulted with every page mapped");
    end
  endtask
endclass
