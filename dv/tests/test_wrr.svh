class test_wrr extends tb_test;
  function new(tb_env env);
    super.new(env, "wrr");
  endfunction

  virtual task run();
    tb_job jobs[4][$];
    byte unsigned page[];
    int weights[4] = '{1, 2, 3, 6};
    int counted[4];
    int total_weight;
    int window;
    real share;
    real expected;

    bring_up();
    for (int q = 0; q < 4; q++) begin
      env.host[0].setup_queue(q, 6, 6, weights[q]);
      total_weight += weights[q];
    end

    // every queue stays backlogged with the same job
    void'(corpus_of_kind(CORPUS_SMALL_INTEGER, PAGE_4K, page));
    for (int q = 0; q < 4; q++) begin
      for (int i = 0; i < 16 * weights[q]; i++) begin
        jobs[q].push_back(new_compress(0, page, 1));
      end
    end
    feeders[0] = 4;
    for (int q = 0; q < 4; q++) begin
      fork
        automatic int k = q;
        begin
          feed(0, k, jobs[k]);
          feeders[0]--;
        end
      join_none
    end
    while (feeders[0] > 0) begin
      @(negedge env.ctl[0].clk);
    end
    env.host[0].wait_done(2_000_000);

    // shares over the first half of the records, while every queue had work
    window = env.sb.finished.size() / 2;
    for (int i = 0; i < window; i++) begin
      counted[env.sb.finished[i].queue_id]++;
    end
    for (int q = 0; q < 4; q++) begin
      share = real'(counted[q]) / real'(window);
      expected = real'(weights[q]) / real'(total_weight);
      figure($sformatf("queue %0d weight %0d: %0.3f of the records, %0.3f expected", q,
                       weights[q], share, expected));
      if (share < expected * 0.75 - 0.02 || share > expected * 1.25 + 0.02) begin
        tb_report::error($sformatf("queue %0d got %0.3f of the dispatches, weight gives %0.3f", q,
                                   share, expected));
      end
    end
  endtask
endclass
