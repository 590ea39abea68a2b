package tb_check_pkg;
  import tmc_pkg::*;
  import tb_pkg::*;

  // requester side of the AXI port, used only to check the memory model
  class tb_axi_manager;
    virtual tb_axi_if vif;
    bit [DATA_W-1:0] read_data[16][$];
    int read_resp[16][$];
    bit read_last[16][$];
    int write_resp[16][$];
    longint unsigned first_beat_cycle[$];
    longint unsigned ar_cycle[$];
    longint unsigned cycle;

    function new(virtual tb_axi_if vif);
      this.vif = vif;
    endfunction

    function void drive_idle();
      vif.arvalid = 1'b0;
      vif.arid = '0;
      vif.araddr = '0;
      vif.arlen = '0;
      vif.arsize = 3'd5;
      vif.arburst = 2'b01;
      vif.arlock = 1'b0;
      vif.arcache = 4'b0011;
      vif.arprot = 3'b010;
      vif.arqos = '0;
      vif.armmussidv = 1'b0;
      vif.armmussid = '0;
      vif.awvalid = 1'b0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = 3'd5;
      vif.awburst = 2'b01;
      vif.awlock = 1'b0;
      vif.awcache = 4'b0011;
      vif.awprot = 3'b010;
      vif.awqos = '0;
      vif.awmmussidv = 1'b0;
      vif.awmmussid = '0;
      vif.wvalid = 1'b0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 1'b0;
      vif.rready = 1'b0;
      vif.bready = 1'b0;
    endfunction

    task monitor();
      forever begin
        @(negedge vif.clk);
        cycle++;
        vif.rready = vif.rst_n;
        vif.bready = vif.rst_n;
        #(SAMPLE_DELAY);
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          ar_cycle.push_back(cycle);
        end
        if (vif.rvalid === 1'b1 && vif.rready) begin
          read_data[vif.rid].push_back(vif.rdata);
          read_resp[vif.rid].push_back(int'(vif.rresp));
          read_last[vif.rid].push_back(vif.rlast);
          first_beat_cycle.push_back(cycle);
        end
        if (vif.bvalid === 1'b1 && vif.bready) begin
          write_resp[vif.bid].push_back(int'(vif.bresp));
        end
      end
    endtask

    task read(int id, longint unsigned addr, int len);
      @(negedge vif.clk);
      vif.arvalid = 1'b1;
      vif.arid = 4'(id);
      vif.araddr = 48'(addr);
      vif.arlen = 8'(len);
      forever begin
        #(SAMPLE_DELAY);
        if (vif.arready) begin
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
    endtask

    // wlast can be misplaced on purpose to check the model's count check
    task write(int id, longint unsigned addr, int len, bit [DATA_W-1:0] data[$],
               bit [STRB_W-1:0] strb[$], int last_beat = -1);
      if (last_beat < 0) begin
        last_beat = len;
      end
      @(negedge vif.clk);
      vif.awvalid = 1'b1;
      vif.awid = 4'(id);
      vif.awaddr = 48'(addr);
      vif.awlen = 8'(len);
      forever begin
        #(SAMPLE_DELAY);
        if (vif.awready) begin
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.awvalid = 1'b0;
      for (int beat = 0; beat <= last_beat; beat++) begin
        vif.wvalid = 1'b1;
        vif.wdata = data[beat];
        vif.wstrb = strb[beat];
        vif.wlast = beat == last_beat;
        forever begin
          #(SAMPLE_DELAY);
          if (vif.wready) begin
            break;
          end
          @(negedge vif.clk);
        end
        @(negedge vif.clk);
      end
      vif.wvalid = 1'b0;
      vif.wlast = 1'b0;
    endtask

    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask
  endclass
endpackage

// register stub with no wait states, to exercise the APB driver
module tb_apb_stub (
  tb_ctl_if ctl
);
  logic [31:0] registers[4];

  always_comb begin
    ctl.pready = ctl.rst_n && ctl.psel && ctl.penable;
    ctl.pslverr = ctl.pready && (ctl.paddr[1:0] != 2'b00 || ctl.paddr > 12'h00C);
    ctl.prdata = ctl.pready && !ctl.pslverr && !ctl.pwrite ? registers[ctl.paddr[3:2]] : '0;
  end

  always_ff @(posedge ctl.clk) begin
    if (!ctl.rst_n) begin
      registers[0] <= 32'h544D_4345;
      registers[1] <= '0;
      registers[2] <= '0;
      registers[3] <= '0;
    end else if (ctl.pready && !ctl.pslverr && ctl.pwrite && ctl.paddr[3:2] != 2'b00) begin
      for (int i = 0; i < 4; i++) begin
        if (ctl.pstrb[i]) begin
          registers[ctl.paddr[3:2]][8*i+:8] <= ctl.pwdata[8*i+:8];
        end
      end
    end
  end
endmodule

module tb_env_check;
  import tmc_pkg::*;
  import tb_pkg::*;
  import tb_check_pkg::*;

  logic clk;

  tb_ctl_if ctl (.clk(clk));
  tb_axi_if axi (.clk(clk));

  assign axi.rst_n = ctl.rst_n;
  assign ctl.irq = '0;
  assign ctl.irq_err = 1'b0;

  tb_apb_stub u_stub (.ctl(ctl));

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2.0);
      clk = ~clk;
    end
  end

  tb_memory mem;
  tb_iommu iommu;
  tb_axi_port port;
  tb_apb_driver apb;
  tb_axi_manager manager;
  int unsigned checks;

  function void check(bit condition, string message);
    checks++;
    if (!condition) begin
      tb_report::error(message);
    end
  endfunction

  // the model must flag exactly this many protocol errors
  function void expect_flagged(int unsigned errors_before, int unsigned count, string what);
    tb_report::provoked = 0;
    check(tb_report::errors == errors_before + count,
          $sformatf("%s: %0d errors flagged, expected %0d", what, tb_report::errors - errors_before,
                    count));
    tb_report::errors = errors_before;
  endfunction

  function bit [DATA_W-1:0] random_beat();
    bit [DATA_W-1:0] beat;
    for (int i = 0; i < DATA_W / 32; i++) begin
      beat[32*i+:32] = $urandom;
    end
    return beat;
  endfunction

  task check_writes_and_reads();
    longint unsigned base;
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    byte unsigned expected[longint unsigned];
    longint unsigned addr;
    int len;
    int offset;

    base = 64'h0000_1234_0000;
    void'(mem.add_region(0, base, 4096, 1, 1, "scratch"));

    // random bursts with random strobes
    for (int burst = 0; burst < 24; burst++) begin
      len = $urandom_range(7, 0);
      addr = base + 64'(256 * $urandom_range(15, 0)) + 64'(32 * $urandom_range(7 - len, 0));
      data.delete();
      strb.delete();
      for (int beat = 0; beat <= len; beat++) begin
        data.push_back(random_beat());
        strb.push_back(burst % 3 == 0 ? '1 : STRB_W'($urandom));
        for (int i = 0; i < STRB_W; i++) begin
          if (strb[beat][i]) begin
            expected[addr + 64'(32 * beat + i)] = data[beat][8*i+:8];
          end
        end
      end
      manager.write(1 + burst % 8, addr, len, data, strb);
    end
    manager.wait_cycles(200);
    for (int id = 0; id < 16; id++) begin
      for (int i = 0; i < manager.write_resp[id].size(); i++) begin
        check(manager.write_resp[id][i] == 0, $sformatf("write id %0d got response %0d", id,
                                                        manager.write_resp[id][i]));
      end
    end
    foreach (expected[a]) begin
      check(mem.read_byte(a) == expected[a], $sformatf("byte 0x%0h reads 0x%02h, wrote 0x%02h",
                                                       a, mem.read_byte(a), expected[a]));
    end

    // many reads in flight on several ids, answered interleaved
    for (int id = 0; id < 16; id++) begin
      manager.read_data[id].delete();
      manager.read_resp[id].delete();
      manager.read_last[id].delete();
    end
    port.set_latency(20, 60);
    for (int i = 0; i < 16; i++) begin
      manager.read(1 + i % 4, base + 64'(256 * i), 7);
    end
    manager.wait_cycles(300);
    for (int id = 1; id <= 4; id++) begin
      check(manager.read_data[id].size() == 32, $sformatf("id %0d got %0d read beats", id,
                                                          manager.read_data[id].size()));
      for (int i = 0; i < manager.read_data[id].size() && i < 32; i++) begin
        offset = 256 * (4 * (i / 8) + id - 1) + 32 * (i % 8);
        addr = base + 64'(offset);
        check(manager.read_data[id][i] == mem.read_beat(addr >> 5),
              $sformatf("id %0d beat %0d data out of order or wrong", id, i));
        check(manager.read_last[id][i] == (i % 8 == 7), $sformatf("id %0d beat %0d RLAST", id, i));
      end
    end
    check(port.id_switches > 0, "read data was never interleaved across ids");
    check(port.rd_out_max >= 8, $sformatf("only %0d reads were outstanding", port.rd_out_max));
    port.set_latency(80, 80);
  endtask

  task check_latency();
    manager.first_beat_cycle.delete();
    manager.ar_cycle.delete();
    manager.read(0, 64'h0000_1234_0000, 0);
    manager.wait_cycles(120);
    check(manager.first_beat_cycle.size() == 1 && manager.ar_cycle.size() == 1,
          "no read data at fixed latency");
    if (manager.first_beat_cycle.size() == 1 && manager.ar_cycle.size() == 1) begin
      check(manager.first_beat_cycle[0] - manager.ar_cycle[0] == 80,
            $sformatf("read data %0d cycles after AR, expected 80",
                      manager.first_beat_cycle[0] - manager.ar_cycle[0]));
    end
  endtask

  task check_errors();
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    bit [DATA_W-1:0] before_data;
    int unsigned errors_before;
    longint unsigned base;
    base = 64'h0000_1234_0000;

    // SLVERR on the third beat only
    manager.read_resp[2].delete();
    void'(mem.add_error(0, 0, base + 64'h240, base + 64'h260, 2));
    manager.read(2, base + 64'h200, 7);
    manager.wait_cycles(100);
    check(manager.read_resp[2].size() == 8, "error burst lost beats");
    for (int i = 0; i < manager.read_resp[2].size(); i++) begin
      check(manager.read_resp[2][i] == (i == 2 ? 2 : 0),
            $sformatf("beat %0d response %0d", i, manager.read_resp[2][i]));
    end

    // DECERR on a write burst leaves memory unchanged
    manager.write_resp[3].delete();
    void'(mem.add_error(0, 1, base + 64'h300, base + 64'h320, 3, 0, 1));
    before_data = mem.read_beat((base + 64'h300) >> 5);
    data.push_back(~before_data);
    strb.push_back('1);
    manager.write(3, base + 64'h300, 0, data, strb);
    manager.wait_cycles(100);
    check(manager.write_resp[3].size() == 1 && manager.write_resp[3][0] == 3,
          "write burst did not get DECERR");
    check(mem.read_beat((base + 64'h300) >> 5) == before_data, "refused write changed memory");
    mem.clear_errors();

    // a write outside every region is flagged
    errors_before = tb_report::errors;
    tb_report::provoked = 1;
    manager.write(4, 64'h0000_5555_0000, 0, data, strb);
    manager.wait_cycles(100);
    expect_flagged(errors_before, 1, "write outside the regions");

    // WLAST on the wrong beat is flagged
    data.push_back(random_beat());
    strb.push_back('1);
    errors_before = tb_report::errors;
    tb_report::provoked = 1;
    manager.write(4, base, 1, data, strb, 0);
    manager.write(4, base + 64'h20, 0, data, strb);
    manager.wait_cycles(100);
    tb_report::provoked = 0;
    check(tb_report::errors > errors_before, "early WLAST was not flagged");
    tb_report::errors = errors_before;

    // a ninth read on one id is flagged
    errors_before = tb_report::errors;
    tb_report::provoked = 1;
    port.set_latency(200, 200);
    for (int i = 0; i < 9; i++) begin
      manager.read(5, base, 0);
    end
    manager.wait_cycles(300);
    expect_flagged(errors_before, 1, "nine reads on one id");
    port.set_latency(80, 80);

    // a read outside every region is flagged
    errors_before = tb_report::errors;
    tb_report::provoked = 1;
    manager.read(6, 64'h0000_7777_0000, 1);
    manager.wait_cycles(100);
    expect_flagged(errors_before, 2, "read outside the regions");
  endtask

  task check_backpressure();
    bit [DATA_W-1:0] data[$];
    bit [STRB_W-1:0] strb[$];
    longint unsigned base;
    base = 64'h0000_1234_0800;
    port.set_backpressure(40, 50);
    port.set_latency(1, 30);
    for (int beat = 0; beat < 8; beat++) begin
      data.push_back(random_beat());
      strb.push_back('1);
    end
    manager.write_resp[7].delete();
    manager.read_data[7].delete();
    manager.write(7, base, 7, data, strb);
    manager.wait_cycles(100);
    manager.read(7, base, 7);
    manager.wait_cycles(200);
    check(manager.write_resp[7].size() == 1, "write under backpressure got no response");
    check(manager.read_data[7].size() == 8, "read under backpressure lost beats");
    for (int i = 0; i < manager.read_data[7].size(); i++) begin
      check(manager.read_data[7][i] == data[i], $sformatf("beat %0d under backpressure", i));
    end
    port.set_backpressure(100, 100);
    port.set_latency(80, 80);
  endtask

  task check_apb();
    bit [31:0] data;
    bit error;
    apb.read(12'h000, data, error);
    check(data == 32'h544D_4345 && !error, $sformatf("stub ID reads 0x%08h", data));
    apb.write(12'h004, 32'h1234_5678, error);
    check(!error, "write to stub register refused");
    apb.write(12'h004, 32'hAABB_CCDD, error, 4'b0101);
    apb.read(12'h004, data, error);
    check(data == 32'h12BB_56DD, $sformatf("strobed write merged to 0x%08h", data));
    apb.read(12'h006, data, error);
    check(error && data == 0, "misaligned read not refused");
    apb.write(12'h800, 32'h1, error);
    check(error, "unmapped write not refused");

    // access in the first cycle after reset
    fork
      begin
        @(posedge clk);
        #(0.1);
        ctl.rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #(0.1);
        ctl.rst_n = 1'b1;
      end
      apb.access_after_reset(0, 12'h000, '0, data, error);
    join
    check(data == 32'h544D_4345 && !error, "read in the first cycle after reset failed");
  endtask

  // A 64 KB job as the test API builds it: descriptor bits, the model's
  // record, 64 KB buffers in a PASID space and the fault addresses predicted
  // for a granule taken out of each buffer.
  task check_page_64k();
    localparam int SPACE = 9;
    tb_scoreboard sb;
    tb_host host;
    tb_job job;
    byte unsigned page[];
    byte unsigned stream[];
    byte unsigned decoded[];
    longint unsigned source;
    longint unsigned destination;
    longint unsigned frames[longint unsigned];
    longint unsigned phys;
    int produced;

    sb = new(mem);
    sb.iommu[0] = iommu;
    host = new(0, apb, mem, sb, port);
    void'(tb_ref::corpus_page(3, 2, PAGE_64K, page));
    check(page.size() == PAGE_64K, "64 KB corpus page size");

    // buffers and their granules
    source = host.alloc_in(SPACE, PAGE_64K, PAGE_64K);
    destination = host.alloc_in(SPACE, BOUND_64K + 64, 32) + 64'd31;
    check(source[15:0] == 0, $sformatf("64 KB page at 0x%0h", source));
    for (int i = 0; i < 16; i++) begin
      check(iommu.lookup(SPACE, source + 64'(4096 * i), 0, phys, 1), "granule mapped");
      check(!frames.exists(phys >> 12), "granules share a frame");
      frames[phys >> 12] = 1;
    end
    iommu.write_bytes(SPACE, source, page);

    // compression at the 64 KB bound
    job = new();
    job.space = SPACE;
    job.desc = tb_job::make_compress(source, destination, BOUND_64K, 0, 0, 0, 16'h6401, 1);
    job.page = page;
    check(job.desc[12] && job.desc[48] && job.desc[47:32] == 16'h0111 && !job.desc[9],
          $sformatf("64 KB compress descriptor %h", job.desc[63:0]));
    check(job.page_size() == PAGE_64K && job.page_kind() == PG_64K && job.length() == BOUND_64K,
          "64 KB job page and length");
    sb.expect_job(job);
    check(job.expected.status == ST_SUCCESS && !job.fault_predicted,
          $sformatf("64 KB compression predicted status %0d", job.expected.status));
    check(record_size(job.expected) == job.expected_data.size(), "64 KB predicted size");
    produced = tb_ref::lz4_decompress(job.expected_data, PAGE_64K, decoded);
    check(produced == PAGE_64K && decoded == page, "lz4 decodes the predicted 64 KB stream");
    check(tb_ref::crc32(page) == job.expected.page_crc, "64 KB page CRC");
    sb.forget(job);

    // the last granule out of the page: its first burst fails
    host.unmap_at(SPACE, source + 64'hF000);
    sb.expect_job(job);
    check(job.fault_predicted && job.accept_rd && !job.accept_model
          && job.rd_fault_addr == source + 64'hF000,
          $sformatf("64 KB read fault at 0x%0h", job.rd_fault_addr));
    sb.forget(job);
    host.remap_at(SPACE, source + 64'hF000);

    // decompression of the library's stream, whose size lands in bits 47:46
    void'(tb_ref::lz4_compress(page, stream));
    source = host.alloc_in(SPACE, 64'(stream.size() + 128), 64) + 64'd17;
    iommu.write_bytes(SPACE, source, stream);
    destination = host.alloc_in(SPACE, PAGE_64K, PAGE_64K);
    job = new();
    job.space = SPACE;
    job.desc = tb_job::make_decompress(source, stream.size(), destination, 0, tb_ref::crc32(page),
                                       1, tb_ref::crc32(stream), 16'h6402, 1);
    job.page = page;
    job.stream = stream;
    sb.expect_job(job);
    check(job.expected.status == ST_SUCCESS && record_size(job.expected) == PAGE_64K
          && job.expected.out_size_hi == 2'b10 && job.expected.out_size == 0
          && job.expected.rsvd == 0 && job.expected_data == page,
          $sformatf("64 KB decompression predicted status %0d size %0d", job.expected.status,
                    record_size(job.expected)));
    sb.forget(job);

    // the last granule out of the destination: the write fault is its start
    host.unmap_at(SPACE, destination + 64'hF000);
    sb.expect_job(job);
    check(job.fault_predicted && job.accept_wr && job.wr_fault_addr == destination + 64'hF000,
          $sformatf("64 KB write fault at 0x%0h", job.wr_fault_addr));
    sb.forget(job);
    host.remap_at(SPACE, destination + 64'hF000);

    check(tb_ref::bursts(64'h7000FF, BOUND_64K) == 259 && tb_ref::beats(64'h70001F, BOUND_64K) == 2058
          && tb_ref::burst_address(64'h7000FF, 258) == 64'h710200, "bursts of 65,809 bytes");

    // bit 48 without page 64K is a reserved bit
    job.desc.page_64k = 1'b0;
    job.desc.length_hi = 1'b1;
    check(tb_ref::desc_check(job.desc) == int'(DERR_RESERVED), "bit 48 without page 64K");
  endtask

  initial begin
    ctl.rst_n = 1'b0;
    mem = new();
    iommu = new(0, mem);
    port = new(axi, mem, iommu, 0);
    apb = new(ctl);
    manager = new(axi);
    apb.drive_idle();
    manager.drive_idle();
    fork
      port.run();
      manager.monitor();
    join_none
    repeat (4) @(posedge clk);
    #(0.1);
    ctl.rst_n = 1'b1;

    check_writes_and_reads();
    check_latency();
    check_errors();
    check_backpressure();
    check_apb();
    check_page_64k();

    if (tb_report::errors == 0) begin
      $display("TEST PASSED: env_check, %0d checks", checks);
      $finish;
    end else begin
      $display("TEST FAILED: env_check, %0d errors", tb_report::errors);
      $fatal(1, "test failed");
    end
  end
endmodule
