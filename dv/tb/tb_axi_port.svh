typedef struct {
  int              serial;
  int              id;
  longint unsigned addr;
  int              len;
  longint unsigned due;
  int              beat;
  int              resp;
  bit [DATA_W-1:0] data[MAX_BURST_BEATS];
  bit [STRB_W-1:0] strb[MAX_BURST_BEATS];
  // address space, privilege, translation and owning job (tb_memory regions)
  int              space;
  bit              priv;
  longint unsigned phys;
  int              fault;
  longint unsigned ready;
  int              owner;
  bit              failed;
} tb_burst_t;

typedef struct {
  bit [DATA_W-1:0] data;
  bit [STRB_W-1:0] strb;
  bit              last;
} tb_wbeat_t;

class tb_b_listener;
  virtual function void write_done(int instance_id, int id, longint unsigned addr, int resp,
                                   longint unsigned cycle);
  endfunction

  // records: 16-byte halves of the burst with strobes, for listeners that count records
  virtual function void write_done_records(int instance_id, int id, longint unsigned addr,
                                           int resp, int records, longint unsigned cycle);
    write_done(instance_id, id, addr, resp, cycle);
  endfunction

  // whole bursts: once their last W beat is in, and when their response is given
  virtual function void burst_written(int instance_id, tb_burst_t burst, longint unsigned cycle);
  endfunction

  virtual function void burst_answered(int instance_id, tb_burst_t burst,
                                       longint unsigned cycle);
  endfunction

  // read bursts as they are accepted, and each read beat as it is taken
  virtual function void read_issued(int instance_id, tb_burst_t burst, longint unsigned cycle);
  endfunction

  virtual function void read_beat(int instance_id, int id, longint unsigned addr, int resp,
                                  bit last, longint unsigned cycle);
  endfunction

  // once a burst gets an error response: the first error beat of a read,
  // the response of a write
  virtual function void burst_failed(int instance_id, tb_burst_t burst, bit writing,
                                     longint unsigned cycle);
  endfunction
endclass

class tb_axi_port;
  virtual tb_axi_if vif;
  tb_memory mem;
  tb_iommu iommu;
  int instance_id;
  tb_b_listener listeners[$];

  // timing and backpressure
  int latency_min = 80;
  int latency_max = 80;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  bit interleave = 1;
  bit interleave_max;
  bit [15:0] b_hold;

  longint unsigned cycle;
  int serial;
  tb_burst_t reads[$];
  tb_burst_t writes[$];
  tb_burst_t answers[$];
  tb_wbeat_t early_beats[$];
  bit r_offered;
  int r_serial;
  bit b_offered;
  int b_serial;

  // statistics
  int rd_out_total;
  int wr_out_total;
  int rd_out_id[16];
  int wr_out_id[16];
  int rd_out_max;
  int wr_out_max;
  longint unsigned id_switches;
  int last_rid = -1;
  bit last_rlast = 1;

  function new(virtual tb_axi_if vif, tb_memory mem, tb_iommu iommu, int instance_id);
    this.vif = vif;
    this.mem = mem;
    this.iommu = iommu;
    this.instance_id = instance_id;
  endfunction

  function void set_latency(int low, int high);
    latency_min = low;
    latency_max = high;
  endfunction

  function void set_backpressure(int ready_pct, int valid_pct);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_valid_pct = valid_pct;
    b_valid_pct = valid_pct;
  endfunction

  function void clear_stats();
    rd_out_max = rd_out_total;
    wr_out_max = wr_out_total;
    id_switches = 0;
  endfunction

  function string tag();
    return $sformatf("axi%0d", instance_id);
  endfunction

  function int latency();
    if (latency_max <= latency_min) begin
      return latency_min;
    end
    return $urandom_range(latency_max, latency_min);
  endfunction

  function bit chance(int pct);
    return pct >= 100 || int'($urandom_range(99, 0)) < pct;
  endfunction

  function void reset_state();
    reads.delete();
    writes.delete();
    answers.delete();
    early_beats.delete();
    r_offered = 0;
    b_offered = 0;
    rd_out_total = 0;
    wr_out_total = 0;
    foreach (rd_out_id[i]) begin
      rd_out_id[i] = 0;
      wr_out_id[i] = 0;
    end
    last_rlast = 1;
  endfunction

  function void drive_idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    vif.ar_space_known = 1'b0;
    vif.ar_space = '0;
    vif.aw_space_known = 1'b0;
    vif.aw_space = '0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        drive_idle();
      end else begin
        drive();
        #(SAMPLE_DELAY);
        sample();
      end
    end
  endtask

  // the oldest burst of each id may answer once it is due
  // avoid_id: take another id when one is due, so bursts interleave beat by beat
  function int pick(ref tb_burst_t list[$], input bit [15:0] held = '0, input int avoid_id = -1);
    int seen[16];
    int eligible[$];
    int others[$];
    foreach (list[i]) begin
      if (seen[list[i].id] == 0) begin
        seen[list[i].id] = 1;
        if (list[i].due <= cycle && !held[list[i].id]) begin
          eligible.push_back(i);
        end
      end
    end
    if (eligible.size() == 0) begin
      return -1;
    end
    if (!interleave) begin
      return eligible[0];
    end
    foreach (eligible[i]) begin
      if (list[eligible[i]].id != avoid_id) begin
        others.push_back(eligible[i]);
      end
    end
    if (avoid_id >= 0 && others.size() > 0) begin
      return others[$urandom_range(others.size() - 1, 0)];
    end
    return eligible[$urandom_range(eligible.size() - 1, 0)];
  endfunction

  function int find(ref tb_burst_t list[$], int wanted);
    foreach (list[i]) begin
      if (list[i].serial == wanted) begin
        return i;
      end
    end
    return -1;
  endfunction

  function void drive();
    int index;
    longint unsigned beat_addr;
    vif.arready = chance(ar_ready_pct);
    vif.awready = chance(aw_ready_pct);
    vif.wready = chance(w_ready_pct);

    // read data
    if (!r_offered) begin
      index = -1;
      if (interleave || last_rlast) begin
        index = pick(reads, '0, interleave_max ? last_rid : -1);
      end else begin
        index = find(reads, r_serial);
      end
      if (index >= 0 && chance(r_valid_pct)) begin
        beat_addr = reads[index].phys + 64'(BEAT_BYTES * reads[index].beat);
        r_offered = 1;
        r_serial = reads[index].serial;
        vif.rvalid = 1'b1;
        vif.rid = AXI_ID_W'(reads[index].id);
        if (reads[index].fault != 0) begin
          vif.rresp = 2'(reads[index].fault);
          vif.rdata = '0;
        end else begin
          vif.rresp = 2'(mem.response(instance_id, 0, beat_addr,
                                      beat_addr + 64'(BEAT_BYTES) - 1));
          vif.rdata = vif.rresp == 2'd3 ? '0 : mem.read_beat(beat_addr >> 5);
        end
        vif.rlast = reads[index].beat == reads[index].len;
      end else begin
        vif.rvalid = 1'b0;
      end
    end

    // write responses
    if (!b_offered) begin
      index = pick(answers, b_hold);
      if (index >= 0 && chance(b_valid_pct)) begin
        b_offered = 1;
        b_serial = answers[index].serial;
        vif.bvalid = 1'b1;
        vif.bid = AXI_ID_W'(answers[index].id);
        vif.bresp = 2'(answers[index].resp);
      end else begin
        vif.bvalid = 1'b0;
      end
    end
  endfunction

  function void check_request(string channel, int id, longint unsigned addr, int len);
    if (id > 8) begin
      tb_report::error($sformatf("%s %s id %0d is not assigned", tag(), channel, id));
    end
    if (len > 7 || addr[4:0] != 0 || int'(addr[7:5]) + len > 7) begin
      tb_report::error($sformatf("%s %s burst 0x%0h len %0d breaks the burst rules", tag(),
                                 channel, addr, len));
    end
  endfunction

  // every burst is translated in the space that its request carries
  function void translate(ref tb_burst_t burst, input bit writing);
    int walk;
    burst.space = writing ? tb_iommu::space_of(vif.awmmussidv, int'(vif.awmmussid))
                          : tb_iommu::space_of(vif.armmussidv, int'(vif.armmussid));
    burst.priv = writing ? vif.awprot[0] : vif.arprot[0];
    burst.fault = iommu.translate(burst.space, burst.addr, writing, cycle, burst.phys, walk);
    burst.ready = cycle + 64'(walk);
    burst.owner = mem.owner_of(instance_id, burst.addr, writing, burst.space, burst.priv);
    burst.failed = 0;
  endfunction

  // space the offered request must carry, for the assertions of the interface
  function void expect_spaces();
    bit known;
    pasid_t expected;
    known = 0;
    expected = '0;
    if (vif.arvalid === 1'b1) begin
      mem.space_expected(instance_id, 64'(vif.araddr), 0,
                         tb_iommu::space_of(vif.armmussidv, int'(vif.armmussid)), vif.arprot[0],
                         known, expected);
    end
    vif.ar_space_known = known;
    vif.ar_space = expected;
    known = 0;
    expected = '0;
    if (vif.awvalid === 1'b1) begin
      mem.space_expected(instance_id, 64'(vif.awaddr), 1,
                         tb_iommu::space_of(vif.awmmussidv, int'(vif.awmmussid)), vif.awprot[0],
                         known, expected);
    end
    vif.aw_space_known = known;
    vif.aw_space = expected;
  endfunction

  function void accept_ar();
    tb_burst_t burst;
    burst.serial = ++serial;
    burst.id = int'(vif.arid);
    burst.addr = 64'(vif.araddr);
    burst.len = int'(vif.arlen);
    burst.beat = 0;
    translate(burst, 0);
    burst.due = burst.ready + 64'(latency());
    check_request("AR", burst.id, burst.addr, burst.len);
    for (int i = 0; i <= burst.len && i < MAX_BURST_BEATS; i++) begin
      if (!mem.read_allowed(instance_id, burst.addr + 64'(BEAT_BYTES * i), burst.space,
                            burst.priv)) begin
        tb_report::error($sformatf("%s read of beat 0x%0h (id %0d) outside every region",
                                   tag(), burst.addr + 64'(BEAT_BYTES * i), burst.id));
      end
    end
    reads.push_back(burst);
    foreach (listeners[i]) begin
      listeners[i].read_issued(instance_id, burst, cycle);
    end
    rd_out_total++;
    tb_coverage::get().burst_cg.sample(0, burst.len, burst.id, rd_out_total);
    rd_out_id[burst.id]++;
    if (rd_out_total > rd_out_max) begin
      rd_out_max = rd_out_total;
    end
    if (rd_out_total > MAX_RD_OUTSTANDING || rd_out_id[burst.id] > 8) begin
      tb_report::error($sformatf("%s %0d reads outstanding, %0d on id %0d", tag(), rd_out_total,
                                 rd_out_id[burst.id], burst.id));
    end
  endfunction

  function void accept_aw();
    tb_burst_t burst;
    burst.serial = ++serial;
    burst.id = int'(vif.awid);
    burst.addr = 64'(vif.awaddr);
    burst.len = int'(vif.awlen);
    burst.beat = 0;
    translate(burst, 1);
    check_request("AW", burst.id, burst.addr, burst.len);
    writes.push_back(burst);
    wr_out_total++;
    tb_coverage::get().burst_cg.sample(1, burst.len, burst.id, wr_out_total);
    wr_out_id[burst.id]++;
    if (wr_out_total > wr_out_max) begin
      wr_out_max = wr_out_total;
    end
    if (wr_out_total > MAX_WR_OUTSTANDING || wr_out_id[burst.id] > 8) begin
      tb_report::error($sformatf("%s %0d writes outstanding, %0d on id %0d", tag(), wr_out_total,
                                 wr_out_id[burst.id], burst.id));
    end
  endfunction

  // W beats follow AW order; a beat may arrive before its AW
  function void attach_beats();
    longint unsigned beat_addr;
    int index;
    while (early_beats.size() > 0) begin
      index = -1;
      foreach (writes[i]) begin
        if (writes[i].beat <= writes[i].len) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        break;
      end
      begin
        tb_wbeat_t beat;
        beat = early_beats.pop_front();
        writes[index].data[writes[index].beat] = beat.data;
        writes[index].strb[writes[index].beat] = beat.strb;
        // a misplaced WLAST closes the burst, so later bursts stay aligned
        if (beat.last != (writes[index].beat == writes[index].len)) begin
          tb_report::error($sformatf("%s WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
                                     tag(), beat.last, writes[index].beat,
                                     writes[index].len + 1, writes[index].addr));
          if (beat.last) begin
            writes[index].len = writes[index].beat;
          end
        end
        beat_addr = writes[index].addr + 64'(BEAT_BYTES * writes[index].beat);
        if (!mem.write_allowed(instance_id, beat_addr, beat.strb, writes[index].space,
                               writes[index].priv)) begin
          tb_report::error($sformatf("%s write to beat 0x%0h strobes 0x%08h (id %0d) outside every region",
                                     tag(), beat_addr, beat.strb, writes[index].id));
        end
        writes[index].beat++;
      end
      if (writes[index].beat > writes[index].len) begin
        tb_burst_t done;
        done = writes[index];
        writes.delete(index);
        // data of a burst whose translation is pending is held until the walk ends
        if (done.fault != 0) begin
          done.resp = done.fault;
        end else begin
          done.resp = mem.response(instance_id, 1, done.phys,
                                   done.phys + 64'(BEAT_BYTES) * 64'(done.len + 1) - 1);
        end
        done.due = (done.ready > cycle ? done.ready : cycle) + 64'(latency());
        answers.push_back(done);
        foreach (listeners[i]) begin
          listeners[i].burst_written(instance_id, done, cycle);
        end
      end
    end
  endfunction

  function void sample();
    int index;
    int records;
    expect_spaces();
    if (vif.arvalid === 1'b1 && vif.arready) begin
      accept_ar();
    end
    if (vif.awvalid === 1'b1 && vif.awready) begin
      accept_aw();
    end
    if (vif.wvalid === 1'b1 && vif.wready) begin
      tb_wbeat_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      if (vif.wstrb != '0 && vif.wstrb != '1) begin
        tb_coverage::get().event_cg.sample(COV_PARTIAL_STROBE);
      end
      beat.last = vif.wlast;
      early_beats.push_back(beat);
    end
    attach_beats();
    if (early_beats.size() > 64) begin
      tb_report::error($sformatf("%s %0d W beats wait for an AW", tag(), early_beats.size()));
      early_beats.delete();
    end

    if (r_offered && vif.rready === 1'b1) begin
      index = find(reads, r_serial);
      r_offered = 0;
      if (last_rid >= 0 && last_rid != int'(vif.rid) && !last_rlast) begin
        id_switches++;
        tb_coverage::get().event_cg.sample(COV_INTERLEAVED);
      end
      if (vif.rresp[1]) begin
        tb_coverage::get().event_cg.sample(COV_READ_ERROR);
        if (!reads[index].failed) begin
          reads[index].failed = 1;
          reads[index].resp = int'(vif.rresp);
          foreach (listeners[i]) begin
            listeners[i].burst_failed(instance_id, reads[index], 0, cycle);
          end
        end
      end
      last_rid = int'(vif.rid);
      last_rlast = vif.rlast;
      foreach (listeners[i]) begin
        listeners[i].read_beat(instance_id, reads[index].id,
                               reads[index].addr + 64'(BEAT_BYTES * reads[index].beat),
                               int'(vif.rresp), vif.rlast, cycle);
      end
      reads[index].beat++;
      if (reads[index].beat > reads[index].len) begin
        rd_out_total--;
        rd_out_id[reads[index].id]--;
        reads.delete(index);
      end
    end

    if (b_offered && vif.bready === 1'b1) begin
      tb_burst_t done;
      index = find(answers, b_serial);
      done = answers[index];
      answers.delete(index);
      b_offered = 0;
      wr_out_total--;
      wr_out_id[done.id]--;
      // data becomes visible with its response, and a refused burst writes nothing
      if (done.resp != 0) begin
        tb_coverage::get().event_cg.sample(COV_WRITE_ERROR);
      end
      if (done.resp == 0) begin
        for (int i = 0; i <= done.len; i++) begin
          mem.write_beat((done.phys >> 5) + 64'(i), done.data[i], done.strb[i]);
        end
      end else begin
        foreach (listeners[i]) begin
          listeners[i].burst_failed(instance_id, done, 1, cycle);
        end
      end
      records = 0;
      for (int i = 0; i <= done.len; i++) begin
        records += int'(done.strb[i][15:0] != '0) + int'(done.strb[i][31:16] != '0);
      end
      foreach (listeners[i]) begin
        listeners[i].write_done_records(instance_id, done.id, done.addr, done.resp, records, cycle);
        listeners[i].burst_answered(instance_id, done, cycle);
      end
    end
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && answers.size() == 0
           && early_beats.size() == 0;
  endfunction
endclass
