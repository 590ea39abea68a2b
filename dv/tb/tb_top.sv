module tb;
  import tb_pkg::*;
  import tmc_tests_pkg::*;

  logic clk;
  longint unsigned cycles;

  tb_ctl_if ctl0 (.clk(clk));
  tb_ctl_if ctl1 (.clk(clk));
  tb_axi_if axi0 (.clk(clk));
  tb_axi_if axi1 (.clk(clk));

  assign axi0.rst_n = ctl0.rst_n;
  assign axi1.rst_n = ctl1.rst_n;

  tb_axi_burst_check u_axi0_check (.axi(axi0));
  tb_axi_burst_check u_axi1_check (.axi(axi1));

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2.0);
      clk = ~clk;
    end
  end

  tmc_top u_dut0 (
    .i_clk        (clk),
    .i_rst_n      (ctl0.rst_n),
    .i_psel       (ctl0.psel),
    .i_penable    (ctl0.penable),
    .i_pwrite     (ctl0.pwrite),
    .i_paddr      (ctl0.paddr),
    .i_pwdata     (ctl0.pwdata),
    .i_pstrb      (ctl0.pstrb),
    .i_pprot      (ctl0.pprot),
    .o_prdata     (ctl0.prdata),
    .o_pready     (ctl0.pready),
    .o_pslverr    (ctl0.pslverr),
    .o_axi_arvalid(axi0.arvalid),
    .i_axi_arready(axi0.arready),
    .o_axi_arid   (axi0.arid),
    .o_axi_araddr (axi0.araddr),
    .o_axi_arlen  (axi0.arlen),
    .o_axi_arsize (axi0.arsize),
    .o_axi_arburst(axi0.arburst),
    .o_axi_arlock (axi0.arlock),
    .o_axi_arcache(axi0.arcache),
    .o_axi_arprot (axi0.arprot),
    .o_axi_arqos  (axi0.arqos),
    .o_axi_armmussidv(axi0.armmussidv),
    .o_axi_armmussid (axi0.armmussid),
    .i_axi_rvalid (axi0.rvalid),
    .o_axi_rready (axi0.rready),
    .i_axi_rid    (axi0.rid),
    .i_axi_rdata  (axi0.rdata),
    .i_axi_rresp  (axi0.rresp),
    .i_axi_rlast  (axi0.rlast),
    .o_axi_awvalid(axi0.awvalid),
    .i_axi_awready(axi0.awready),
    .o_axi_awid   (axi0.awid),
    .o_axi_awaddr (axi0.awaddr),
    .o_axi_awlen  (axi0.awlen),
    .o_axi_awsize (axi0.awsize),
    .o_axi_awburst(axi0.awburst),
    .o_axi_awlock (axi0.awlock),
    .o_axi_awcache(axi0.awcache),
    .o_axi_awprot (axi0.awprot),
    .o_axi_awqos  (axi0.awqos),
    .o_axi_awmmussidv(axi0.awmmussidv),
    .o_axi_awmmussid (axi0.awmmussid),
    .o_axi_wvalid (axi0.wvalid),
    .i_axi_wready (axi0.wready),
    .o_axi_wdata  (axi0.wdata),
    .o_axi_wstrb  (axi0.wstrb),
    .o_axi_wlast  (axi0.wlast),
    .i_axi_bvalid (axi0.bvalid),
    .o_axi_bready (axi0.bready),
    .i_axi_bid    (axi0.bid),
    .i_axi_bresp  (axi0.bresp),
    .o_irq        (ctl0.irq),
    .o_irq_err    (ctl0.irq_err)
  );

  tmc_top u_dut1 (
    .i_clk        (clk),
    .i_rst_n      (ctl1.rst_n),
    .i_psel       (ctl1.psel),
    .i_penable    (ctl1.penable),
    .i_pwrite     (ctl1.pwrite),
    .i_paddr      (ctl1.paddr),
    .i_pwdata     (ctl1.pwdata),
    .i_pstrb      (ctl1.pstrb),
    .i_pprot      (ctl1.pprot),
    .o_prdata     (ctl1.prdata),
    .o_pready     (ctl1.pready),
    .o_pslverr    (ctl1.pslverr),
    .o_axi_arvalid(axi1.arvalid),
    .i_axi_arready(axi1.arready),
    .o_axi_arid   (axi1.arid),
    .o_axi_araddr (axi1.araddr),
    .o_axi_arlen  (axi1.arlen),
    .o_axi_arsize (axi1.arsize),
    .o_axi_arburst(axi1.arburst),
    .o_axi_arlock (axi1.arlock),
    .o_axi_arcache(axi1.arcache),
    .o_axi_arprot (axi1.arprot),
    .o_axi_arqos  (axi1.arqos),
    .o_axi_armmussidv(axi1.armmussidv),
    .o_axi_armmussid (axi1.armmussid),
    .i_axi_rvalid (axi1.rvalid),
    .o_axi_rready (axi1.rready),
    .i_axi_rid    (axi1.rid),
    .i_axi_rdata  (axi1.rdata),
    .i_axi_rresp  (axi1.rresp),
    .i_axi_rlast  (axi1.rlast),
    .o_axi_awvalid(axi1.awvalid),
    .i_axi_awready(axi1.awready),
    .o_axi_awid   (axi1.awid),
    .o_axi_awaddr (axi1.awaddr),
    .o_axi_awlen  (axi1.awlen),
    .o_axi_awsize (axi1.awsize),
    .o_axi_awburst(axi1.awburst),
    .o_axi_awlock (axi1.awlock),
    .o_axi_awcache(axi1.awcache),
    .o_axi_awprot (axi1.awprot),
    .o_axi_awqos  (axi1.awqos),
    .o_axi_awmmussidv(axi1.awmmussidv),
    .o_axi_awmmussid (axi1.awmmussid),
    .o_axi_wvalid (axi1.wvalid),
    .i_axi_wready (axi1.wready),
    .o_axi_wdata  (axi1.wdata),
    .o_axi_wstrb  (axi1.wstrb),
    .o_axi_wlast  (axi1.wlast),
    .i_axi_bvalid (axi1.bvalid),
    .o_axi_bready (axi1.bready),
    .i_axi_bid    (axi1.bid),
    .i_axi_bresp  (axi1.bresp),
    .o_irq        (ctl1.irq),
    .o_irq_err    (ctl1.irq_err)
  );

  // run watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycles);
      $fatal(1, "hung run");
    end
  end

  initial begin
    string name;
    tb_env env;
    tb_test test;
    cycles = 0;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "smoke";
    end
    env = new(ctl0, ctl1, axi0, axi1);
    test = make_test(name, env);
    if (test == null) begin
      tb_report::error($sformatf("no test named %s", name));
    end else begin
      env.start();
      test.run();
      env.settle();
      env.final_checks();
    end
    if (tb_report::errors == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", name, tb_report::errors);
      $fatal(1, "test failed");
    end
  end
endmodule
