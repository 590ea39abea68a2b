class record_clock extends tb_b_listener;
  longint unsigned last_record_b;

  virtual function void write_done(int instance_id, int id, longint unsigned addr, int resp,
                                   longint unsigned cycle);
    if (instance_id == 0 && id == 0) begin
      last_record_b = cycle;
    end
  endfunction
endclass

class test_latency extends tb_test;
  // the queue bound to a PASID, translation without walks
  bit pasid_queues;

  function new(tb_env env, string name = "latency");
    super.new(env, name);
  endfunction

  virtual task run();
    record_clock clock;
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];
    bit used[CORPUS_KINDS];
    int kind;
    int measured;
    int worst;
    longint unsigned start;
    longint unsigned latency;

    clock = new();
    env.port[0].listeners.push_back(clock);
    bring_up();
    env.set_latency(80, 80);
    if (pasid_queues) begin
      env.host[0].setup_queue_pasid(0, 'h155, 1);
    end
    env.host[0].setup_queue(0, 3, 3);
    env.host[0].poll_interval = 1;

    // pages whose byte-mode stream is within 10% of 2 KB, one per kind
    for (int index = 0; index < 3000 && measured < 6; index++) begin
      kind = corpus_page(index, PAGE_4K, page);
      if (kind < 0 || kind >= CORPUS_KINDS || used[kind]) begin
        continue;
      end
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      if (stream.size() < 1843 || stream.size() > 2253) begin
        continue;
      end
      used[kind] = 1;
      job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, pasid_queues ? 'h155 : -1);
      env.host[0].post(0, job);
      repeat (20) @(negedge env.ctl[0].clk);
      start = env.host[0].cycle();
      env.host[0].ring(0);
      env.host[0].wait_done(100_000);
      latency = clock.last_record_b - start;
      measured++;
      if (int'(latency) > worst) begin
        worst = int'(latency);
      end
      figure($sformatf("page %0d kind %0d, %0d bytes compressed: %0d cycles", index, kind,
                       stream.size(), latency));
    end
    figure($sformatf("worst of %0d pages: %0d cycles (target at most 700)", measured, worst));
    if (measured < 3) begin
      tb_report::error($sformatf("only %0d half-size pages found", measured));
    end
    if (worst > 700) begin
      tb_report::error($sformatf("decompression latency %0d cycles exceeds 700", worst));
    end
  endtask
endclass

class test_pasid_latency extends test_latency;
  function new(tb_env env);
    super.new(env, "pasid_latency");
    pasid_queues = 1;
  endfunction
endclass
