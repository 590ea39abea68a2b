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
  longint unsigned retire_next;
  longint unsigned predicted[NUM_QUEUES][$];
  bit previous[NUM_QUEUES];
  bit clearing[NUM_QUEUES];
  longint unsigned last_high[NUM_QUEUES];
  int raises[NUM_QUEUES];
  int hidden[NUM_QUEUES];
  bit lost[NUM_QUEUES];
  int time_opens;
  int time_closes;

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
    retire_next = 0;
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

  // a record in the cycle of a time raise opens the next interval, unless it
  // also reaches the count and closes the current one
  function void publish(int q, longint unsigned when);
    longint unsigned due;
    if (timing[q] && time_limit[q] != 0) begin
      due = timer_start[q] + 64'(time_limit[q]);
      if (when == due && count_limit[q] != 0 && count[q] + 1 >= count_limit[q]) begin
        raise(q, when);
        tb_coverage::get().event_cg.sample(COV_IRQ_TIME_CLOSES);
        time_closes++;
        return;
      end
      if (when >= due) begin
        raise(q, due);
        if (when == due) begin
          tb_coverage::get().event_cg.sample(COV_IRQ_TIME_OPENS);
          time_opens++;
        end
      end
    end
    count[q]++;
    if (!timing[q]) begin
      timing[q] = 1;
      timer_start[q] = when;
    end
    if (count_limit[q] != 0 && count[q] >= count_limit[q]) begin
      raise(q, when);
    end
  endfunction

  // Records retire one a cycle across all queues, so a burst answered while
  // another is still retiring waits for it. Records of a burst with an error
  // response take their cycles too, and the queue's later records are lost.
  virtual function void write_done_records(int instance_id, int id, longint unsigned addr,
                                           int resp, int records, longint unsigned cycle);
    int q;
    longint unsigned first;
    if (instance_id != this.instance_id || id != 0) begin
      return;
    end
    first = cycle > retire_next ? cycle : retire_next;
    retire_next = first + 64'(records);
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
      publish(q, first + 64'(r));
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
      // a time raise is taken a cycle late, once every record of its own
      // cycle has been seen, and is predicted at the cycle it is due
      foreach (count[q]) begin
        if (timing[q] && time_limit[q] != 0 && now > timer_start[q] + 64'(time_limit[q])) begin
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
