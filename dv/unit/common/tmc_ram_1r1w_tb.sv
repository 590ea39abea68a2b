module tmc_ram_1r1w_tb;

  localparam int unsigned WIDTH = 40;
  localparam int unsigned DEPTH = 64;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SEED = 4;

  logic clk;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] model[DEPTH];
  logic written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int unsigned errors;
  int unsigned checks;
  int unsigned collisions;

  tmc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(SEED));
    errors = 0;
    checks = 0;
    collisions = 0;
    expected_known = 1'b0;
    expected = '0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      wr_en   = ($urandom_range(99) < 50);
      rd_en   = ($urandom_range(99) < 60);
      // narrow address range so reads often meet writes
      wr_addr = ADDR_W'($urandom_range(cycle < CYCLES / 2 ? 7 : DEPTH - 1));
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'({$urandom(), $urandom()});
    end
    @(posedge clk);
    #1;
    if (errors != 0 || checks == 0 || collisions == 0) begin
      $fatal(1, "TEST FAILED tmc_ram_1r1w_tb, %0d errors in %0d checks, %0d collisions", errors,
             checks, collisions);
    end
    $display("TEST PASSED tmc_ram_1r1w_tb, %0d checks, %0d same-address collisions", checks,
             collisions);
    $finish;
  end

  // read before write on the same address
  always @(posedge clk) begin
    if (expected_known) begin
      checks = checks + 1;
      if (rd_data !== expected) begin
        $error("rd_data %h, expected %h", rd_data, expected);
        errors = errors + 1;
      end
    end
    if (rd_en) begin
      expected_known = written[rd_addr];
      expected = model[rd_addr];
      if (wr_en && wr_addr == rd_addr && written[rd_addr]) begin
        collisions = collisions + 1;
      end
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

endmodule
