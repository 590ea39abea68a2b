class test_pasid_rings extends tb_test;
  localparam int PASID_A = 'h00321;
  localparam int PASID_B = 'h54321;

  tb_host host;
  tb_job others[$];
  byte unsigned page[];
  byte unsigned stream[];

  function new(tb_env env);
    super.new(env, "pasid_rings");
  endfunction

  // jobs of the PASID queue 1 and the untagged queue 2 around each fault
  task start_others(int count);
    tb_job job;
    for (int i = 0; i < count; i++) begin
      void'(corpus_page(700 + others.size(), PAGE_4K, page));
      if (i % 3 == 2) begin
        void'(tb_ref::compress(page, 0, PAGE_4K, stream));
        job = new_decompress(0, stream, page, 0, 1, -1, 0, 0, 0, host.queue_space[1 + i % 2]);
      end else begin
        job = new_compress(0, page, i % 2, -1, i == 3, -1, host.queue_space[1 + i % 2]);
      end
      others.push_back(job);
      host.post(1 + i % 2, job);
    end
    host.ring(1);
    host.ring(2);
  endtask

  task wait_others();
    longint unsigned start;
    start = host.cycle();
    foreach (others[i]) begin
      while (!others[i].done && host.cycle() - start < 200_000) begin
        @(negedge env.ctl[0].clk);
      end
      if (!others[i].done) begin
        tb_report::error($sformatf("%s: no record beside the ring fault", others[i].describe()));
      end
    end
    for (int q = 1; q < 3; q++) begin
      host.check_reg(queue_reg(q, Q_STATUS), QS_ENABLED, 32'h3FF);
    end
  endtask

  // entries of one event for queue 0 with the response, and nothing else
  task check_log(int event_code, int resp, int low, int high);
    bit [31:0] status;
    bit [31:0] entry;
    host.read_reg(REG_LOG_STATUS, status);
    if (int'(status[4:0]) < low || int'(status[4:0]) > high || status[8]) begin
      tb_report::error($sformatf("LOG_STATUS 0x%08h, expected %0d to %0d entries of event %0d",
                                 status, low, high, event_code));
    end
    for (int i = 0; i < int'(status[4:0]); i++) begin
      host.read_reg(REG_LOG_DATA, entry);
      host.write_reg(REG_LOG_POP, 0);
      if (int'(entry[3:0]) != event_code || entry[7:4] != 4'd15 || entry[11:8] != 4'd0
          || int'(entry[31:24]) != resp) begin
        tb_report::error($sformatf("log entry 0x%08h, expected event %0d, lane 15, queue 0, response %0d",
                                   entry, event_code, resp));
      end
    end
    host.check_reg(REG_ERR_STATUS, 1);
    if (env.ctl[0].irq_err !== 1'b1) begin
      tb_report::error("o_irq_err low with a ring fault logged");
    end
    host.write_reg(REG_ERR_STATUS, 1);
  endtask

  task good_jobs(int count);
    for (int i = 0; i < count; i++) begin
      void'(corpus_page(800 + i, PAGE_4K, page));
      host.post(0, new_compress(0, page, i % 2, -1, 0, -1, PASID_A));
    end
    host.ring(0);
    host.wait_done(100_000);
  endtask

  // the SQ page of the PASID queue is out when its doorbell is rung
  task sq_fault(int resp);
    tb_job job;
    bit [31:0] status;
    int index;
    good_jobs(2);
    start_others(6);
    void'(corpus_page(850, PAGE_4K, page));
    job = new_compress(0, page, 0, -1, 0, -1, PASID_A);
    host.post(0, job);
    index = job.sq_index;
    env.iommu[0].set_fault_resp(resp);
    host.unmap_at(PASID_A, host.sq_base[0]);
    host.ring(0);
    host.wait_queue_bits(0, QS_HALTED | QS_ENABLED | QS_BUSY, QS_HALTED, 50_000, status);
    if (status[9:8] != 2'd1) begin
      tb_report::error($sformatf("q 0 STATUS 0x%08h after an SQ fault, expected halt cause 1",
                                 status));
    end
    host.check_reg(queue_reg(0, Q_SQ_HEAD), 32'(index));
    repeat (200) @(negedge env.ctl[0].clk);
    if (job.done) begin
      tb_report::error("the descriptor behind the SQ fault got a record");
    end
    host.discard(job);
    check_log(4, resp, 1, 1);
    wait_others();

    // the page back, the queue enabled again, and the descriptor posted again
    host.remap_at(PASID_A, host.sq_base[0]);
    host.enable_queue(0);
    good_jobs(2);
    figure($sformatf("SQ fault with response %0d: halt cause 1 at SQ index %0d, queues 1 and 2 ran on",
                     resp, index));
  endtask

  // the CQ page is out while three jobs of the queue run
  task cq_fault(int resp);
    tb_job lost[$];
    tb_job job;
    bit [31:0] status;
    bit [31:0] tail;
    bit [31:0] head;
    good_jobs(2);
    host.read_reg(queue_reg(0, Q_CQ_TAIL), tail);
    host.read_reg(queue_reg(0, Q_SQ_HEAD), head);
    start_others(6);
    env.iommu[0].set_fault_resp(resp);
    host.unmap_at(PASID_A, host.cq_base[0]);
    for (int i = 0; i < 3; i++) begin
      void'(corpus_page(860 + i, PAGE_4K, page));
      job = new_compress(0, page, i % 2, -1, 0, -1, PASID_A);
      job.may_vanish = 1;
      lost.push_back(job);
      host.post(0, job);
    end
    host.ring(0);
    host.wait_queue_bits(0, QS_HALTED | QS_ENABLED | QS_BUSY, QS_HALTED, 100_000, status);
    if (status[9:8] != 2'd2) begin
      tb_report::error($sformatf("q 0 STATUS 0x%08h after a CQ fault, expected halt cause 2",
                                 status));
    end
    host.check_reg(queue_reg(0, Q_CQ_TAIL), tail);
    host.check_reg(queue_reg(0, Q_SQ_HEAD), (head + 3) % 16);
    foreach (lost[i]) begin
      if (lost[i].done) begin
        tb_report::error($sformatf("%s: a record written to a faulting CQ reached the host",
                                   lost[i].describe()));
      end
      host.discard(lost[i]);
    end
    check_log(5, resp, 1, 3);
    wait_others();

    // recovery as the interface specification gives it
    host.stop_polling[0] = 1;
    repeat (20) @(negedge env.ctl[0].clk);
    host.remap_at(PASID_A, host.cq_base[0]);
    host.enable_queue(0);
    host.check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000);
    foreach (lost[i]) begin
      host.post(0, new_compress(0, lost[i].page, int'(lost[i].desc.word_mode), -1, 0, -1,
                                PASID_A));
    end
    host.ring(0);
    host.wait_done(100_000);
    figure($sformatf("CQ fault with response %0d: halt cause 2, CQ_TAIL held at %0d, 3 records lost, queues 1 and 2 ran on",
                     resp, tail[11:0]));
  endtask

  virtual task run();
    host = env.host[0];
    bring_up();
    env.set_latency(40, 160);
    host.setup_queue_pasid(0, PASID_A, 0);
    host.setup_queue_pasid(1, PASID_B, 1);
    host.setup_queue(0, 4, 4);
    host.setup_queue(1, 4, 4);
    host.setup_queue(2, 4, 4);
    sq_fault(2);
    cq_fault(3);
    sq_fault(3);
    cq_fault(2);
    host.wait_done(100_000);
  endtask
endclass
