class test_pasid_faults extends tb_test;
  localparam int PASID = 'h0ABCD;

  typedef enum int {
    SOURCE_FIRST,
    SOURCE_MIDDLE,
    SOURCE_LAST,
    SOURCE_LAST_BEAT,
    DESTINATION_FIRST,
    DESTINATION_LAST,
    VERIFY_FIRST,
    VERIFY_LAST
  } place_e;

  tb_host host;
  int response;
  int cases;
  int resubmitted;

  // holes of the current case, put back before the job is posted again
  longint unsigned holes[$];
  bit write_only[$];

  function new(tb_env env);
    super.new(env, "pasid_faults");
  endfunction

  function longint unsigned reserve(int space, int pages, int align = 4096);
    return host.alloc_in(space, 64'(pages) * 4096, 64'(align));
  endfunction

  function void take_out(int space, longint unsigned addr, bit keep_writable);
    host.unmap_at(space, addr);
    if (keep_writable) begin
      host.remap_at(space, addr, 0, 1);
    end
    holes.push_back(addr);
    write_only.push_back(keep_writable);
  endfunction

  function void put_back(int space);
    foreach (holes[i]) begin
      if (write_only[i]) begin
        host.unmap_at(space, holes[i]);
      end
      host.remap_at(space, holes[i]);
    end
    holes.delete();
    write_only.delete();
  endfunction

  // a 4 KB page whose stream in the mode fills between lower and upper bytes
  function void pick_page(int size, bit word_mode, int lower, int upper, int first,
                          ref byte unsigned page[], ref byte unsigned stream[]);
    for (int i = first; i < first + 200; i++) begin
      void'(corpus_page(i, size, page));
      void'(tb_ref::compress(page, word_mode, size, stream));
      if (stream.size() >= lower && stream.size() <= upper) begin
        return;
      end
    end
    tb_report::error($sformatf("no corpus page of %0d bytes has a stream of %0d to %0d bytes",
                               size, lower, upper));
  endfunction

  static function string place_name(place_e place);
    return place.name();
  endfunction

  function tb_job copy_of(tb_job job);
    tb_job again;
    again = new();
    again.desc = job.desc;
    again.desc.tag = 16'(host.next_tag());
    again.page = job.page;
    again.stream = job.stream;
    again.space = job.space;
    again.label = {job.label, ", posted again"};
    return again;
  endfunction

  // compression in the mode, with the fault at the place
  task compress_case(int q, place_e place, bit word_mode);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    int space;
    longint unsigned base;
    longint unsigned source;
    longint unsigned fault;
    status_e status;
    int size;

    space = host.queue_space[q];
    size = place inside {SOURCE_MIDDLE, SOURCE_LAST} ? PAGE_16K : PAGE_4K;
    pick_page(size, word_mode, 600, size / 2 + 1200, 300 + 17 * cases, page, stream);
    base = reserve(space, size / 4096 + 2);
    source = reserve(space, size / 4096, size);
    case (place)
      DESTINATION_LAST, VERIFY_LAST: begin
        job = new_compress(0, page, word_mode, -1, place == VERIFY_LAST, -1, space, source,
                           base + 64'(4096 - stream.size() + 5));
      end
      default: begin
        job = new_compress(0, page, word_mode, -1, place == VERIFY_FIRST, -1, space, source,
                           base + 64'($urandom_range(63, 1)));
      end
    endcase

    status = place inside {DESTINATION_FIRST, DESTINATION_LAST} ? ST_WR_ERR : ST_RD_ERR;
    case (place)
      SOURCE_FIRST: begin
        take_out(space, source, 0);
        fault = source;
      end
      SOURCE_MIDDLE: begin
        take_out(space, source + 64'h2000, 0);
        fault = source + 64'h2000;
      end
      SOURCE_LAST: begin
        take_out(space, source + 64'h3000, 0);
        fault = source + 64'h3000;
      end
      SOURCE_LAST_BEAT: begin
        void'(env.mem.add_error(0, 0, host.phys_of(space, source + 64'hFE0),
                                host.phys_of(space, source + 64'hFE0) + 32, response));
        job.override_status = 1;
        job.forced_status = ST_RD_ERR;
        job.forced_detail = response;
        fault = '1;
      end
      DESTINATION_FIRST: begin
        take_out(space, base, 0);
        fault = 64'(job.desc.dst_addr) & ~64'h1F;
      end
      DESTINATION_LAST: begin
        take_out(space, base + 64'h1000, 0);
        fault = base + 64'h1000;
      end
      VERIFY_FIRST: begin
        take_out(space, base, 1);
        fault = 64'(job.desc.dst_addr) & ~64'h1F;
      end
      VERIFY_LAST: begin
        take_out(space, base + 64'h1000, 1);
        fault = base + 64'h1000;
      end
      default: begin
      end
    endcase
    run_case(q, job, status, fault, $sformatf("%s mode compression, %s", word_mode ? "word" : "byte",
                                              place_name(place)));
  endtask

  task decompress_case(int q, place_e place);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job job;
    int space;
    longint unsigned base;
    longint unsigned destination;
    longint unsigned source;
    longint unsigned fault;
    status_e status;
    bit page_16k;

    space = host.queue_space[q];
    page_16k = place == SOURCE_MIDDLE;
    if (page_16k) begin
      pick_page(PAGE_16K, 0, 8600, 16000, 500 + 13 * cases, page, stream);
    end else begin
      pick_page(PAGE_4K, 0, 600, 3600, 500 + 13 * cases, page, stream);
    end
    base = reserve(space, 6);
    destination = reserve(space, page_16k ? 4 : 1, page_16k ? PAGE_16K : PAGE_4K);
    case (place)
      SOURCE_FIRST: source = base + 64'(4096 - 40);
      SOURCE_LAST: source = base + 64'(4096 - stream.size() + 10);
      default: source = base + 64'($urandom_range(200, 1));
    endcase
    job = new_decompress(0, stream, page, page_16k, 1, -1, 0, 0, 0, space, source, destination);

    status = place inside {DESTINATION_FIRST, DESTINATION_LAST} ? ST_WR_ERR : ST_RD_ERR;
    case (place)
      SOURCE_FIRST: begin
        take_out(space, base, 0);
        fault = source & ~64'h1F;
      end
      SOURCE_MIDDLE: begin
        take_out(space, base + 64'h1000, 0);
        fault = base + 64'h1000;
      end
      SOURCE_LAST: begin
        take_out(space, base + 64'h1000, 0);
        fault = base + 64'h1000;
      end
      DESTINATION_FIRST: begin
        take_out(space, destination, 0);
        fault = destination;
      end
      DESTINATION_LAST: begin

        // page writes are whole aligned bursts, so the last beat's burst starts 224 bytes before it
        void'(env.mem.add_error(0, 1, host.phys_of(space, destination + 64'hFE0),
                                host.phys_of(space, destination + 64'hFE0) + 32, response));
        job.override_status = 1;
        job.forced_status = ST_WR_ERR;
        job.forced_detail = response;
        fault = destination + 64'hF00;
      end
      default: begin
      end
    endcase
    run_case(q, job, status, fault, $sformatf("decompression, %s", place_name(place)));
  endtask

  // The faulting job, then a new job of the same kind and the faulting one
  // posted again with its pages back, both on the one lane left in service.
  task run_case(int q, tb_job job, status_e status, longint unsigned fault, string label);
    tb_job clean;
    tb_job again;
    longint unsigned seen;
    byte unsigned page[];
    byte unsigned stream[];
    job.label = label;
    job.forced_fault_addr = fault;
    env.iommu[0].set_fault_resp(response);
    host.submit(q, job);
    host.wait_done(200_000);
    cases++;
    seen = tb_scoreboard::fault_address(job.record);
    if (!job.done || job.record.status != status || int'(job.record.detail) != response) begin
      tb_report::error($sformatf("%s: status %0d detail %0d, expected %0d detail %0d", label,
                                 job.record.status, job.record.detail, status, response));
    end
    if (fault == '1) begin
      // the burst that holds the failing last page beat
      if (seen > 64'(job.desc.src_addr) + 64'hFE0 || seen + 64'h100 <= 64'(job.desc.src_addr) + 64'hFE0
          || seen[4:0] != 0) begin
        tb_report::error($sformatf("%s: fault address 0x%0h is not a burst that holds beat 0x%0h",
                                   label, seen, 64'(job.desc.src_addr) + 64'hFE0));
      end
    end
    env.mem.clear_errors();
    put_back(job.space);

    if (job.compress()) begin
      void'(corpus_page(900 + cases, job.page_size(), page));
      clean = new_compress(0, page, int'(job.desc.word_mode), -1, job.desc.verify, -1, job.space);
    end else begin
      void'(corpus_page(900 + cases, job.page_size(), page));
      void'(tb_ref::compress(page, 0, job.page_size(), stream));
      clean = new_decompress(0, stream, page, job.desc.page_16k, 1, -1, 0, 0, 0, job.space);
    end
    clean.label = {label, ", next job"};
    again = copy_of(job);
    host.post(q, clean);
    host.post(q, again);
    host.ring(q);
    host.wait_done(200_000);
    if (again.done && again.record.status == ST_SUCCESS) begin
      resubmitted++;
    end else begin
      tb_report::error($sformatf("%s: posted again with its pages back, status %0d", label,
                                 again.record.status));
    end
    if (!clean.done || clean.record.status inside {ST_RD_ERR, ST_WR_ERR, ST_TIMEOUT, ST_ABORTED}) begin
      tb_report::error($sformatf("%s: the next job on the lane ended %0d", label,
                                 clean.record.status));
    end
    response = response == 2 ? 3 : 2;
  endtask

  virtual task run();
    place_e compress_places[$];
    place_e decompress_places[$];
    int q;

    host = env.host[0];
    bring_up();
    env.set_latency(60, 140);
    response = 2;

    // one compression and one decompression lane, so every job runs on the lane that faulted
    host.write_reg(REG_LANE_CTRL, 32'hEE);
    host.setup_queue_pasid(0, PASID, 0);
    host.setup_queue(0, 4, 4);
    host.setup_queue(1, 4, 4);

    compress_places = '{SOURCE_FIRST, SOURCE_MIDDLE, SOURCE_LAST, SOURCE_LAST_BEAT,
                        DESTINATION_FIRST, DESTINATION_LAST, VERIFY_FIRST, VERIFY_LAST};
    decompress_places = '{SOURCE_FIRST, SOURCE_MIDDLE, SOURCE_LAST, DESTINATION_FIRST,
                          DESTINATION_LAST};
    for (int word_mode = 0; word_mode < 2; word_mode++) begin
      foreach (compress_places[i]) begin
        q = (i + word_mode) % 3 == 2 ? 1 : 0;
        compress_case(q, compress_places[i], word_mode);
      end
    end
    foreach (decompress_places[i]) begin
      q = i % 3 == 2 ? 1 : 0;
      decompress_case(q, decompress_places[i]);
    end
    foreach (decompress_places[i]) begin
      decompress_case(i % 3 == 1 ? 1 : 0, decompress_places[i]);
    end
    host.check_reg(REG_LANE_STATUS, 32'hEE00);
    figure($sformatf("%0d faulting jobs ended RD_ERR or WR_ERR with their fault address, %0d posted again and ended SUCCESS",
                     cases, resubmitted));
  endtask
endclass
