module tmc_ram_sp_tb;

  import tmc_ram_pkg::*;

  localparam int unsigned CASES = 6;
  localparam int unsigned CYCLES = 12000;
  localparam int unsigned SEED = 3;

  // flops, then macro tilings: rows of depth, columns of width
  localparam int unsigned CASE_WIDTH[CASES] = '{72, 576, 100, 64, 576, 300};
  localparam int unsigned CASE_DEPTH[CASES] = '{48, 128, 256, 300, 512, 256};
  localparam ram_macro_e CASE_MACRO[CASES] = '{
      RAM_FLOPS,
      RAM_FAKERAM7_128X64,
      RAM_FAKERAM7_128X64,
      RAM_FAKERAM7_128X64,
      RAM_FAKERAM7_256X256,
      RAM_FAKERAM7_256X256
  };

  logic        clk;
  int unsigned errors[CASES];
  int unsigned checks[CASES];
  logic        done  [CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int unsigned WIDTH = CASE_WIDTH[c];
    localparam int unsigned DEPTH = CASE_DEPTH[c];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model          [DEPTH];
    logic              written        [DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              expected_known;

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
      void'($urandom(SEED + c));
      errors[c] = 0;
      checks[c] = 0;
      done[c] = 1'b0;
      expected_known = 1'b0;
      expected = '0;
      for (int i = 0; i < DEPTH; i++) begin
        written[i] = 1'b0;
      end
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      if (u_dut.MACRO != CASE_MACRO[c]) begin
        $error("case %0d: %0d x %0d maps to macro %s, expected %s", c, WIDTH, DEPTH,
               u_dut.MACRO.name(), CASE_MACRO[c].name());
        errors[c]++;
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(posedge clk);
        #1;
        en = ($urandom_range(99) < 80);
        we = ($urandom_range(99) < 40);
        addr = ADDR_W'($urandom_range(DEPTH - 1));
        wdata = WIDTH'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
      end
      @(posedge clk);
      #1;
      en = 1'b0;
      @(posedge clk);
      done[c] = 1'b1;
    end

    // read data holds until the next read
    always @(posedge clk) begin
      if (expected_known) begin
        checks[c]++;
        if (rdata !== expected) begin
          $error("case %0d: rdata %h, expected %h", c, rdata, expected);
          errors[c]++;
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
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    logic        all_done;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      for (int c = 0; c < CASES; c++) begin
        all_done &= done[c];
      end
    end while (!all_done);
    total_errors = 0;
    total_checks = 0;
    for (int c = 0; c < CASES; c++) begin
      total_errors += errors[c];
      total_checks += checks[c];
      if (checks[c] == 0) begin
        $error("case %0d: no checks", c);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "TEST FAILED tmc_ram_sp_tb, %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("TEST PASSED tmc_ram_sp_tb, %0d checks over %0d arrays", total_checks, CASES);
    $finish;
  end

endmodule
