module tb_gate_reset;
  import tmc_pkg::*;

  localparam real CLOCK_PERIOD = 2.352;
  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 256;

  logic                  clk;
  logic                  rst_n;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic                  armmussidv;
  logic [   PASID_W-1:0] armmussid;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [    DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic                  awmmussidv;
  logic [   PASID_W-1:0] awmmussid;
  logic                  wvalid;
  logic                  wready;
  logic [    DATA_W-1:0] wdata;
  logic [    STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;

  logic [NUM_QUEUES-1:0] irq;
  logic                  irq_err;

  int                    errors;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2.0);
      clk = ~clk;
    end
  end

  tmc_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arlock    (arlock),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (arqos),
      .o_axi_armmussidv(armmussidv),
      .o_axi_armmussid (armmussid),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (rid),
      .i_axi_rdata     (rdata),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awlock    (awlock),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_awqos     (awqos),
      .o_axi_awmmussidv(awmmussidv),
      .o_axi_awmmussid (awmmussid),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .o_irq           (irq),
      .o_irq_err       (irq_err)
  );

  // control outputs, one bit each
  function automatic logic [NUM_QUEUES+7:0] controls();
    return {arvalid, rready, awvalid, wvalid, bready, pready, pslverr, irq_err, irq};
  endfunction

  task automatic check_known(string phase, int cycle);
    if ($isunknown(controls())) begin
      errors++;
      if (errors <= 10) begin
        $display("%s cycle %0d: unknown control output: arvalid %b rready %b awvalid %b wvalid %b",
                 phase, cycle, arvalid, rready, awvalid, wvalid);
        $display("  bready %b pready %b pslverr %b irq_err %b irq %b", bready, pready, pslverr,
                 irq_err, irq);
      end
    end
  endtask

  // Valids and readies are held idle and known. Payloads stay unknown, as
  // they may while their valid is low.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    arready = 1'b0;
    rvalid = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PERIOD / 4.0);
    check_known("last reset", 0);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4.0);
      check_known("after reset", cycle);
      if (cycle == WATCH_CYCLES / 2) begin
        arready = 1'b1;
        awready = 1'b1;
        wready  = 1'b1;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED: gate_reset");
      $finish;
    end else begin
      $display("TEST FAILED: gate_reset, %0d cycles with unknown control outputs", errors);
      $fatal(1, "test failed");
    end
  end
endmodule
