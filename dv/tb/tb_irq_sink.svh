class tb_irq_sink extends tb_b_listener;
  // the record's B response stands for its publication, and CQ_TAIL moves a
  // few cycles later, so a raise may come this far from the predicted cycle
  localparam int RAISE_EARLY = 2;
  localparam int RAISE_LATE = 12;

  int instance_id;
  tb_host host;
  virtual tb_ctl_if vif;
  bit active = 1;

  int count_limit[NUM_QUEUES];
  int time_limit[NUM_QUEUES];
  int count[NUM_QUEUES];
  bit timing[NUM_QUEUES];
  longint unsigned timer_start[NUM_QUEUES];
  longint unsigned predicted[NUM_QUEUES][$];
  bit previous[NUM_QUEUES];
  bit clearing[NUM_QUEUES];
  longint unsigned last_high[NUM_QUEUES];
  int raises[NUM_QUEUES];
  int hidden[NUM_QUEUES];
  bit lost[NUM_QUEUES];

  function new(int instance_id, tb_host host);
    this.instance_id = instance_id;
    this.host = host;
    this.vif = host.vif;
  endfunction

  function void configure(int q, int count_threshold, int time_threshold);
    count_limit[q] = count_threshold;
    time_limit[q] = time_threshold;
    count[q] = 0;
    timing[q] = 0;
    lost[q] = 0;
    predicted[q].delete();
  endfunction

  function void reset_state();
    foreach (count[q]) begin
      configure(q, 0, 0);
      previous[q] = 0;
      last_high[q] = 0;
    end
  endfunction

  function int queue_of(longint unsigned addr);
    foreach (host.cq_base[q]) begin
      if (host.cq_entries[q] > 0 && addr >= host.cq_base[q]
          && addr < host.cq_base[q] + 64'(16 * host.cq_entries[q])) begin
        return q;
      end
    end
    return -1;
  endfunction

  function void raise(int q, longint unsigned when);
    predicted[q].push_back(when);
    count[q] = 0;
    timing[q] = 0;
  endfunction

  // the records of one burst are published one a cycle after its response;
  // after a record write error the queue's later records are lost, not published
  virtual function void write_done_records(int instance_id, int id, longint unsigned addr,
                                           int resp, int records, longint unsigned cycle);
    int q;
    if (instance_id != this.instance_id || id != 0) begin
      return;
    end
    q = queue_of(addr);
    if (q < 0) begin
      return;
    end
    if (resp != 0) begin
      lost[q] = 1;
    end
    if (lost[q]) begin
      return;
    end
    for (int r = 0; r < records; r++) begin
      count[q]++;
      if (!timing[q]) begin
        timing[q] = 1;
        timer_start[q] = cycle + 64'(r);
      end
      if (count_limit[q] != 0 && count[q] >= count_limit[q]) begin
        raise(q, cycle + 64'(r));
      end
    end
  endfunction

  task run();
    longint unsigned now;
    forever begin
      @(negedge vif.clk);
      #(SAMPLE_DELAY);
      now = host.cycle();
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        continue;
      end
      foreach (count[q]) begin
        if (timing[q] && time_limit[q] != 0 && now - timer_start[q] >= 64'(time_limit[q])) begin
          raise(q, timer_start[q] + 64'(time_limit[q]));
        end
        observe(q, vif.irq[q] === 1'b1, now);
      end
    end
  endtask

  function void observe(int q, bit level, longint unsigned now);
    if (level && !previous[q]) begin
      raises[q]++;
      if (active) begin
        if (predicted[q].size() > 0 && now + 64'(RAISE_EARLY) >= predicted[q][0]) begin
          void'(predicted[q].pop_front());
          tb_coverage::get().event_cg.sample(COV_IRQ_RAISE);
        end else begin
          tb_report::error($sformatf("irq%0d q %0d raised at cycle %0d with no count or time reason (count %0d of %0d)",
                                     instance_id, q, now, count[q], count_limit[q]));
        end
      end
    end

    // a raise while the interrupt is still pending cannot be seen, also when
    // the clear lands between the raise and this check
    if (level) begin
      last_high[q] = now;
    end
    while (predicted[q].size() > 0
           && (level || clearing[q] || last_high[q] + 64'(RAISE_EARLY) >= predicted[q][0])
           && predicted[q][0] + 64'(RAISE_LATE) < now) begin
      void'(predicted[q].pop_front());
      hidden[q]++;
      tb_coverage::get().event_cg.sample(COV_IRQ_HIDDEN);
    end
    if (active && predicted[q].size() > 0 && predicted[q][0] + 64'(RAISE_LATE) < now) begin
      tb_report::error($sformatf("irq%0d q %0d not raised by cycle %0d (predicted %0d)",
                                 instance_id, q, now, predicted[q][0]));
      void'(predicted[q].pop_front());
    end
    if (level && !clearing[q] && !host.halted) begin
      clearing[q] = 1;
      fork
        automatic int index = q;
        clear(index);
      join_none
    end
    previous[q] = level;
  endfunction

  task clear(int q);
    host.write_reg(queue_reg(q, Q_IRQ_STATUS), 32'h1);
    clearing[q] = 0;
  endtask
endclass
