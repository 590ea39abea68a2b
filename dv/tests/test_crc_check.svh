class test_crc_check extends tb_test;
  function new(tb_env env);
    super.new(env, "crc_check");
  endfunction

  // status the specification gives for the CRCs that a descriptor carries
  static function status_e spec_status(bit stream_crc_valid, bit stream_crc_good,
                                       bit page_crc_good);
    if (stream_crc_valid && !stream_crc_good) begin
      return ST_STREAM_CRC_ERR;
    end
    if (!page_crc_good) begin
      return ST_CRC_ERR;
    end
    return ST_SUCCESS;
  endfunction

  virtual task run();
    tb_job jobs[$];
    status_e wanted[$];
    byte unsigned page[];
    byte unsigned stream[];
    int unsigned page_crc;
    int unsigned stream_crc;
    bit big;
    bit stream_crc_valid;
    bit stream_crc_good;
    bit page_crc_good;
    tb_job job;

    bring_up();
    env.set_latency(20, 120);
    env.set_backpressure(80, 80);
    for (int q = 0; q < 2; q++) begin
      env.host[0].setup_queue(q, 4, 4);
    end

    // every mix of flag and CRC values, on model and library streams
    for (int i = 0; i < 16; i++) begin
      big = i % 8 == 5;
      void'(corpus_page(2000 + i, big ? PAGE_16K : PAGE_4K, page));
      if (i % 2 == 0) begin
        void'(tb_ref::compress(page, 0, big ? BOUND_16K : BOUND_4K, stream));
      end else if (tb_ref::lz4_compress(page, stream) <= 0) begin
        tb_report::error($sformatf("the lz4 library did not compress page %0d", i));
        continue;
      end
      if (stream.size() == 0) begin
        continue;
      end
      stream_crc_valid = i % 8 != 7;
      stream_crc_good = i % 4 < 2;
      page_crc_good = i % 4 == 0 || i % 4 == 2;
      page_crc = tb_ref::crc32(page) ^ (page_crc_good ? 32'h0 : 32'h1 << (i % 32));
      stream_crc = tb_ref::crc32(stream) ^ (stream_crc_good ? 32'h0 : 32'h8000_0000 >> (i % 32));
      job = new_decompress(0, stream, page, big, stream_crc_valid, -1, 1, page_crc, stream_crc);
      jobs.push_back(job);
      wanted.push_back(spec_status(stream_crc_valid, stream_crc_good, page_crc_good));
    end
    run_jobs(0, jobs, 2, 2_000_000);

    // the record carries the CRCs as computed, whatever the descriptor held
    foreach (jobs[i]) begin
      if (!jobs[i].done) begin
        continue;
      end
      if (jobs[i].record.status != wanted[i]) begin
        tb_report::error($sformatf(
                         "%s: status %0d, the specification gives %0d",
                         jobs[i].describe(),
                         jobs[i].record.status,
                         wanted[i]
                         ));
      end
      if (jobs[i].record.out_size != 15'(jobs[i].page_size())
          || jobs[i].record.page_crc != tb_ref::crc32(
              jobs[i].page
          ) || jobs[i].record.stream_crc != tb_ref::crc32(
              jobs[i].stream
          )) begin
        tb_report::error($sformatf(
                         "%s: record size %0d crc %08h/%08h, zlib gives %08h/%08h",
                         jobs[i].describe(),
                         jobs[i].record.out_size,
                         jobs[i].record.page_crc,
                         jobs[i].record.stream_crc,
                         tb_ref::crc32(
                             jobs[i].page
                         ),
                         tb_ref::crc32(
                             jobs[i].stream
                         )
                         ));
      end
    end
  endtask
endclass
