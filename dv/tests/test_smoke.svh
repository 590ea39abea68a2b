class test_smoke extends tb_test;
  function new(tb_env env);
    super.new(env, "smoke");
  endfunction

  virtual task run();
    byte unsigned page[];
    byte unsigned stream[];
    tb_job compress;
    tb_job decompress;

    bring_up();
    env.host[0].setup_queue(0, 3, 3);

    // a structured page, so the stream has matches
    void'(corpus_of_kind(CORPUS_STRUCTURE, PAGE_4K, page));
    compress = new_compress(0, page, 0);
    env.host[0].submit(0, compress);
    env.host[0].wait_done(200_000);

    void'(tb_ref::compress(page, 0, PAGE_4K, stream));
    decompress = new_decompress(0, stream, page, 0);
    env.host[0].submit(0, decompress);
    env.host[0].wait_done(200_000);

    if (!compress.done || compress.record.status != ST_SUCCESS) begin
      tb_report::error("smoke compression did not succeed");
    end
    if (!decompress.done || decompress.record.status != ST_SUCCESS) begin
      tb_report::error("smoke decompression did not succeed");
    end
  endtask
endclass
