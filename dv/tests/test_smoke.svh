class test_smoke extends tb_test;
  function new(tb_env env);
    super.new(env, "smoke");
  endfunction

  // compress the page, then decompress the model's stream of it
  task round_trip(int word_mode, int kind);
    byte unsigned page[];
    byte unsigned stream[];
    tb_job compress;
    tb_job decompress;
    string mode;

    mode = word_mode != 0 ? "word" : "byte";
    void'(corpus_of_kind(kind, PAGE_4K, page));
    if (tb_ref::compress(page, word_mode != 0, PAGE_4K, stream) != int'(ST_SUCCESS)) begin
      tb_report::error($sformatf("the model does not compress the %s-mode smoke page", mode));
    end
    compress = new_compress(0, page, word_mode);
    env.host[0].submit(0, compress);
    env.host[0].wait_done(200_000);

    decompress = new_decompress(0, stream, page, 0);
    env.host[0].submit(0, decompress);
    env.host[0].wait_done(200_000);

    if (!compress.done || compress.record.status != ST_SUCCESS) begin
      tb_report::error($sformatf("smoke %s-mode compression did not succeed", mode));
    end
    if (!decompress.done || decompress.record.status != ST_SUCCESS) begin
      tb_report::error($sformatf("smoke decompression of the %s-mode stream failed", mode));
    end
  endtask

  virtual task run();
    bring_up();
    env.host[0].setup_queue(0, 3, 3);

    // structured and pointer pages, so both streams have matches
    round_trip(0, CORPUS_STRUCTURE);
    round_trip(1, CORPUS_POINTER_ASCENDING);
  endtask
endclass
