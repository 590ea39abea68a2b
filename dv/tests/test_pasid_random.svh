class test_pasid_random extends tb_test;
  localparam int FEED_QUEUES = 7;
  localparam int ABORT_QUEUE = 7;

  int jobs_per_instance;
  int holes_source;
  int holes_destination;
  int holes_verify;
  int aborts;
  int aborted_jobs;
  int pasids[4];
  bit running;

  function new(tb_env env);
    super.new(env, "pasid_random");
  endfunction

  // a PASID from a small set, so that some queues share a space, or untagged
  task bind_queue(int inst, int q);
    int pick;
    pick = $urandom_range(4, 0);
    env.host[inst].setup_queue_pasid(q, pick < 4 ? pasids[pick] : int'($urandom_range(15, 0)),
                                     $urandom_range(1, 0), pick < 4);
  endtask

  task configure(int inst);
    int low;
    int walk;

    // Untagged buffers are translated too, so that they get pages of their own.
    // Passed through, they are packed and a hole punched for one job can cut
    // into the buffer of a job posted before it.
    env.iommu[inst].set_pass_through(0);

    low = $urandom_range(120, 1);
    env.port[inst].set_latency(low, low + $urandom_range(200, 0));
    env.port[inst].set_backpressure($urandom_range(100, 60), $urandom_range(100, 60));
    env.port[inst].interleave = $urandom_range(3, 0) != 0;
    case ($urandom_range(2, 0))
      0: walk = 0;
      1: walk = $urandom_range(40, 1);
      default: walk = $urandom_range(400, 41);
    endcase
    env.iommu[inst].set_walk_latency(walk);
    env.iommu[inst].set_fault_resp($urandom_range(2, 0) == 0 ? 0 : $urandom_range(3, 2));
    for (int q = 0; q < FEED_QUEUES; q++) begin
      bind_queue(inst, q);
      env.host[inst].setup_queue(q, $urandom_range(4, 2), $urandom_range(4, 2),
                                 $urandom_range(4, 1));
    end
    figure($sformatf("instance %0d: latency %0d to %0d, walk %0d, fault response %0d, spaces %0d %0d %0d %0d %0d %0d %0d",
                     inst, env.port[inst].latency_min, env.port[inst].latency_max, walk,
                     env.iommu[inst].fault_resp, env.host[inst].queue_space[0],
                     env.host[inst].queue_space[1], env.host[inst].queue_space[2],
                     env.host[inst].queue_space[3], env.host[inst].queue_space[4],
                     env.host[inst].queue_space[5], env.host[inst].queue_space[6]));
  endtask

  // a random page of a range, as an address inside it
  static function longint unsigned page_in(longint unsigned first, longint unsigned length);
    longint unsigned low;
    longint unsigned high;
    low = first >> 12;
    high = (first + length - 1) >> 12;
    return (low + 64'($urandom_range(int'(high - low), 0))) << 12;
  endfunction

  // a page that a ring or a posted job of the space also uses
  function bit shared_page(int inst, int space, longint unsigned page);
    longint unsigned key;
    key = env.mem.page_key(inst, page);
    if (!env.mem.page_regions.exists(key)) begin
      return 0;
    end
    for (int i = 0; i < env.mem.page_regions[key].size(); i++) begin
      if (env.mem.regions[env.mem.page_regions[key][i]].space == space) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Takes out one page that the job must touch, of its source, its
  // destination or, for a verified page, the read-back alone. The untagged
  // space packs buffers and rings into shared pages while it is passed
  // through, so a page that a ring or a posted job also uses is left alone.
  function void punch(int inst, tb_job job);
    cpl_t want;
    byte unsigned data[];
    longint unsigned source;
    longint unsigned destination;
    longint unsigned page;
    int choice;
    if ($urandom_range(99, 0) >= 20) begin
      return;
    end
    if (job.compress()) begin
      void'(tb_ref::predict(job.desc, job.page, want, data));
    end else begin
      void'(tb_ref::predict(job.desc, job.stream, want, data));
    end
    source = 64'(job.desc.src_addr);
    destination = 64'(job.desc.dst_addr);
    choice = $urandom_range(2, 0);
    if (want.status != ST_SUCCESS || (choice == 2 && !job.desc.verify)) begin
      choice = 0;
    end
    case (choice)
      0: page = page_in(source, job.compress() ? 64'(job.page_size()) : 64'(job.desc.length));
      1: page = page_in(destination, job.compress() ? 64'(want.out_size) : 64'(job.page_size()));
      default: page = page_in(destination, 64'(want.out_size));
    endcase
    if (shared_page(inst, job.space, page)) begin
      return;
    end

    env.host[inst].unmap_at(job.space, page);
    case (choice)
      0: holes_source++;
      1: holes_destination++;
      default: begin
        env.host[inst].remap_at(job.space, page, 0, 1);
        holes_verify++;
      end
    endcase
  endfunction

  function tb_job random_job(int inst, int q);
    byte unsigned page[];
    byte unsigned stream[];
    bit big;
    int space;
    int choice;
    tb_job job;
    space = env.host[inst].queue_space[q];
    big = $urandom_range(5, 0) == 0;
    choice = $urandom_range(99, 0);
    if (choice < 10) begin
      page = new[big ? PAGE_16K : PAGE_4K];
      foreach (page[i]) begin
        page[i] = 8'(i % 8 == 0 ? choice : 0);
      end
    end else begin
      void'(corpus_page($urandom_range(3999, 0), big ? PAGE_16K : PAGE_4K, page));
    end
    if (choice < 55) begin
      job = new_compress(inst, page, $urandom_range(1, 0), -1, $urandom_range(3, 0) == 0, -1,
                         space);
    end else begin
      if (choice < 75) begin
        void'(tb_ref::lz4_compress(page, stream));
      end else begin
        void'(tb_ref::compress(page, choice[0], page.size(), stream));
      end
      if (stream.size() == 0 || stream.size() > bound_of(big ? PAGE_16K : PAGE_4K)) begin
        return new_compress(inst, page, 0, -1, 0, -1, space);
      end
      job = new_decompress(inst, stream, page, big, $urandom_range(1, 0), -1, 0, 0, 0, space);
    end
    job.label = $sformatf("%s q %0d space %0d", name, q, space);
    punch(inst, job);
    return job;
  endfunction

  // Batches on one queue that is aborted while they run. Records exist for
  // exactly the descriptors before SQ_HEAD, and the queue then moves to
  // another space while it is disabled and idle.
  task abort_rounds(int inst);
    tb_host host;
    tb_job batch[$];
    bit [31:0] status;
    bit [31:0] head;
    longint unsigned start;
    host = env.host[inst];
    for (int round = 0; round < 3; round++) begin
      bind_queue(inst, ABORT_QUEUE);
      host.setup_queue(ABORT_QUEUE, 4, 4);
      batch.delete();
      for (int i = 0; i < 10; i++) begin
        batch.push_back(random_job(inst, ABORT_QUEUE));
        batch[i].allow_aborted = 1;
        host.post(ABORT_QUEUE, batch[i]);
      end
      host.ring(ABORT_QUEUE);
      repeat ($urandom_range(4000, 0)) @(negedge env.ctl[inst].clk);
      host.write_reg(queue_reg(ABORT_QUEUE, Q_CTRL), 32'h4);
      host.wait_queue_bits(ABORT_QUEUE, QS_ABORT_DONE | QS_ENABLED | QS_BUSY, QS_ABORT_DONE,
                           400_000, status);
      if ((status & QS_HALTED) != 0) begin
        tb_report::error($sformatf("%s q %0d abort ended halted, status 0x%08h", host.tag(),
                                   ABORT_QUEUE, status));
      end
      host.read_reg(queue_reg(ABORT_QUEUE, Q_SQ_HEAD), head);
      start = host.cycle();
      foreach (batch[i]) begin
        if (batch[i].sq_index >= int'(head[11:0])) begin
          if (batch[i].done) begin
            tb_report::error($sformatf("%s: record for a descriptor past SQ_HEAD %0d",
                                       batch[i].describe(), head[11:0]));
          end
          host.discard(batch[i]);
        end
      end
      while (host.in_flight[ABORT_QUEUE] > 0 && host.cycle() - start < 200_000) begin
        @(negedge env.ctl[inst].clk);
      end
      foreach (batch[i]) begin
        if (batch[i].sq_index < int'(head[11:0]) && !batch[i].done) begin
          tb_report::error($sformatf("%s: accepted but no record", batch[i].describe()));
        end
        aborted_jobs += batch[i].done && batch[i].record.status == ST_ABORTED;
      end
      aborts++;
      host.stop_polling[ABORT_QUEUE] = 1;
      repeat (20) @(negedge env.ctl[inst].clk);
    end
  endtask

  // translations are dropped now and then, as another user's invalidation does
  task flush_now_and_then(int inst);
    while (running) begin
      repeat ($urandom_range(6000, 500)) @(negedge env.ctl[inst].clk);
      env.iommu[inst].flush();
    end
  endtask

  virtual task run();
    tb_job jobs[2][$];
    longint unsigned start;
    if (!$value$plusargs("PAGES=%d", jobs_per_instance)) begin
      jobs_per_instance = 100;
    end
    watchdog_limit = 40_000_000;
    pasids = '{'h00001, 'h00A5A, 'hFFFFF, 'h80000 + int'($urandom_range(4095, 0))};
    bring_up(1);
    for (int inst = 0; inst < 2; inst++) begin
      configure(inst);
      for (int i = 0; i < jobs_per_instance; i++) begin
        jobs[inst].push_back(random_job(inst, i % FEED_QUEUES));
      end
    end

    start = env.host[0].cycle();
    running = 1;
    fork
      flush_now_and_then(0);
      flush_now_and_then(1);
    join_none
    fork
      run_jobs(0, jobs[0], FEED_QUEUES, 20_000_000);
      run_jobs(1, jobs[1], FEED_QUEUES, 20_000_000);
      abort_rounds(0);
      abort_rounds(1);
    join
    env.host[0].wait_done(2_000_000);
    env.host[1].wait_done(2_000_000);
    running = 0;

    figure($sformatf("%0d jobs and %0d aborted batches in %0d cycles; holes in %0d sources, %0d destinations, %0d read-backs",
                     2 * jobs_per_instance, aborts, env.host[0].cycle() - start, holes_source,
                     holes_destination, holes_verify));
    figure($sformatf("records: success %0d, pattern %0d, incompressible %0d, rd %0d, wr %0d, aborted %0d (%0d in aborted batches)",
                     env.sb.by_status[ST_SUCCESS], env.sb.by_status[ST_PATTERN],
                     env.sb.by_status[ST_INCOMPRESSIBLE], env.sb.by_status[ST_RD_ERR],
                     env.sb.by_status[ST_WR_ERR], env.sb.by_status[ST_ABORTED], aborted_jobs));
    figure($sformatf("translations: %0d and %0d walks, %0d and %0d faults", env.iommu[0].walks,
                     env.iommu[1].walks, env.iommu[0].faults, env.iommu[1].faults));
    if (env.sb.by_status[ST_RD_ERR] == 0 || env.sb.by_status[ST_WR_ERR] == 0) begin
      tb_report::error("the run ended no job in RD_ERR or WR_ERR");
    end
  endtask
endclass
