// write responses of one run, by space and address; record bursts by their
// offset in the CQ, because each run places the rings afresh
class pasid_walk_meter extends tb_b_listener;
  longint unsigned start;
  longint unsigned cq_base[int];
  longint unsigned answered[string];
  int space_of[string];

  function string key(tb_burst_t burst);
    if (burst.id == 0) begin
      return $sformatf("record %0d:%0h", burst.space, burst.addr - cq_base[burst.space]);
    end
    return $sformatf("data %0d:%0h", burst.space, burst.addr);
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst,
                                       longint unsigned cycle);
    if (instance_id == 0) begin
      answered[key(burst)] = cycle - start;
      space_of[key(burst)] = burst.space;
    end
  endfunction
endclass

class test_pasid_walk extends tb_test;
  localparam int WALK = 1500;
  localparam int LATENCY = 200;
  localparam int QUEUES = 4;

  tb_host host;
  pasid_walk_meter meter;
  int spaces[QUEUES];
  byte unsigned pages[QUEUES][];
  longint unsigned sources[QUEUES];
  longint unsigned destinations[QUEUES];

  function new(tb_env env);
    super.new(env, "pasid_walk");
  endfunction

  function void warm(int space, longint unsigned addr, int length);
    longint unsigned phys;
    int delay;
    for (longint unsigned page = addr >> 12; page <= (addr + 64'(length) - 1) >> 12; page++) begin
      void'(env.iommu[0].translate(space, page << 12, 0, env.port[0].cycle, phys, delay));
    end
  endfunction

  // The same four compressions after a reset, one per lane and PASID. Every
  // translation is cached but that of the destination of queue 0, whose
  // first write walks for walk cycles.
  task run_round(int walk, output longint unsigned answered[string]);
    tb_job job;
    host.reset_pulse(4);
    repeat (50) @(negedge env.ctl[0].clk);
    host.enable_engine();
    for (int q = 0; q < QUEUES; q++) begin
      host.setup_queue_pasid(q, spaces[q], q == 2);
      host.setup_queue(q, 3, 3);
      meter.cq_base[spaces[q]] = host.cq_base[q];
    end
    env.iommu[0].flush();
    env.iommu[0].set_walk_latency(0);
    for (int q = 0; q < QUEUES; q++) begin
      warm(spaces[q], host.sq_base[q], 32 * host.sq_entries[q]);
      warm(spaces[q], host.cq_base[q], 16 * host.cq_entries[q]);
      warm(spaces[q], sources[q], PAGE_4K);
      if (q != 0) begin
        warm(spaces[q], destinations[q], PAGE_4K);
      end
    end
    env.iommu[0].set_walk_latency(walk);
    meter.answered.delete();
    meter.start = host.cycle();
    for (int q = 0; q < QUEUES; q++) begin
      job = new_compress(0, pages[q], q % 2, -1, 0, -1, spaces[q], sources[q], destinations[q]);
      host.post(q, job);
    end
    for (int q = 0; q < QUEUES; q++) begin
      host.ring(q);
    end
    host.wait_done(200_000);
    repeat (100) @(negedge env.ctl[0].clk);
    answered = meter.answered;
  endtask

  virtual task run();
    byte unsigned stream[];
    longint unsigned plain[string];
    longint unsigned walked[string];
    longint unsigned delay;
    longint unsigned worst;
    longint unsigned victim;
    string worst_key;
    int compared;

    host = env.host[0];
    bring_up();
    meter = new();
    env.port[0].listeners.push_back(meter);
    env.set_latency(LATENCY, LATENCY);
    env.port[0].interleave = 0;
    spaces = '{'h0F00D, 'h00011, 'h00022, 'h00033};
    for (int q = 0; q < QUEUES; q++) begin
      int index;
      index = 200 + 30 * q;
      do begin
        void'(corpus_page(index++, PAGE_4K, pages[q]));
      end while (tb_ref::compress(pages[q], q % 2, PAGE_4K, stream) != int'(ST_SUCCESS));
      sources[q] = host.alloc_in(spaces[q], PAGE_4K, PAGE_4K);
      destinations[q] = host.alloc_in(spaces[q], PAGE_4K + 64, 32) + 64'(8 * q);
    end

    run_round(0, plain);
    run_round(WALK, walked);

    // every write of the other queues against the same write without the walk
    worst = 0;
    victim = 0;
    compared = 0;
    foreach (plain[key]) begin
      if (!walked.exists(key)) begin
        tb_report::error($sformatf("write %s of the run without a walk is missing with it", key));
        continue;
      end
      delay = walked[key] > plain[key] ? walked[key] - plain[key] : 0;
      if (meter.space_of[key] == spaces[0]) begin
        victim = delay > victim ? delay : victim;
      end else begin
        compared++;
        if (delay > worst) begin
          worst = delay;
          worst_key = key;
        end
      end
    end
    if (walked.size() != plain.size()) begin
      tb_report::error($sformatf("%0d writes with the walk, %0d without", walked.size(),
                                 plain.size()));
    end
    if (worst > WALK) begin
      tb_report::error($sformatf("write %s of another queue held %0d cycles by a %0d-cycle walk",
                                 worst_key, worst, WALK));
    end
    if (victim < WALK / 2 || compared < 8) begin
      tb_report::error($sformatf("the walk delayed queue 0's writes by %0d cycles and %0d other writes were compared; the test did not take place",
                                 victim, compared));
    end
    figure($sformatf("a %0d-cycle walk on queue 0's write delayed it by %0d cycles and held %0d writes of the other lanes and queues by at most %0d cycles",
                     WALK, victim, compared, worst));
  endtask
endclass
