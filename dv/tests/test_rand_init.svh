class test_rand_init extends tb_test;
  function new(tb_env env);
    super.new(env, "rand_init");
  endfunction

  task check_known(int inst);
    if ($isunknown({env.ctl[inst].pready, env.ctl[inst].irq, env.ctl[inst].irq_err,
                    env.port[inst].vif.arvalid, env.port[inst].vif.awvalid,
                    env.port[inst].vif.wvalid, env.port[inst].vif.rready,
                    env.port[inst].vif.bready})) begin
      tb_report::error($sformatf("instance %0d has unknown control outputs after reset", inst));
    end
  endtask

  virtual task run();
    tb_job jobs[$];
    byte unsigned page[];
    byte unsigned stream[];
    bring_up(1);
    check_known(0);
    check_known(1);
    for (int inst = 0; inst < 2; inst++) begin
      env.host[inst].check_reg(REG_STATUS, 32'h2, 32'hFFFF_FFFE);
      env.host[inst].check_reg(queue_reg(0, Q_CQ_TAIL), 32'h1_0000);
      env.host[inst].setup_queue(0, 3, 3);
    end
    for (int inst = 0; inst < 2; inst++) begin
      void'(corpus_page(inst, PAGE_4K, page));
      void'(tb_ref::compress(page, 0, PAGE_4K, stream));
      env.host[inst].submit(0, new_compress(inst, page, inst));
      env.host[inst].submit(0, new_decompress(inst, stream, page, 0));
    end
    env.host[0].wait_done(200_000);
    env.host[1].wait_done(200_000);
  endtask
endclass
