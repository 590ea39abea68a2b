module tmc_ram_sp_tb;

  localparam int unsigned WIDTH = 72;
  localparam int unsigned DEPTH = 48;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SEED = 3;

  logic clk;
  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  logic written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int unsigned errors;
  int unsigned checks;

  tmc_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(SEED));
    errors = 0;
    checks = 0;
    expected_known = 1'b0;
    expected = '0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      en = ($urandom_range(99) < 80);
      we = ($urandom_range(99) < 40);
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = WIDTH'({$urandom(), $urandom(), $urandom()});
    end
    @(posedge clk);
    #1;
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_ram_sp_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_ram_sp_tb, %0d checks", checks);
    $finish;
  end

  // read data holds until the next read
  always @(posedge clk) begin
    if (expected_known) begin
      checks = checks + 1;
      if (rdata !== expected) begin
        $error("rdata %h, expected %h", rdata, expected);
        errors = errors + 1;
      end
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end else if (en) begin
      expected_known = written[addr];
      expected = model[addr];
    end
  end

endmodule
