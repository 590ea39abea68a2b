module tmc_rr_arb_tb;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned SIZES[NUM_DUTS] = '{1, 5, 8};
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SEED = 2;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($urandom(SEED));
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    #1;
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED tmc_rr_arb_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_rr_arb_tb, %0d checks", checks);
    $finish;
  end

  for (genvar d = 0; d < NUM_DUTS; d++) begin : g_dut
    localparam int unsigned N = SIZES[d];
    localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

    logic [N-1:0] req;
    logic advance;
    logic [N-1:0] grant;
    logic [IDX_W-1:0] grant_idx;
    int unsigned pointer;
    int unsigned expected;
    int unsigned waited[N];

    tmc_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_req      (req),
        .i_advance  (advance),
        .o_grant    (grant),
        .o_grant_idx(grant_idx)
    );

    initial begin
      req = '0;
      advance = 1'b0;
      forever begin
        @(posedge clk);
        #1;
        for (int i = 0; i < N; i++) begin
          req[i] = ($urandom_range(99) < 40);
        end
        advance = ($urandom_range(99) < 70);
      end
    end

    // reference: first requester at or after the pointer
    always @(posedge clk) begin
      if (!rst_n) begin
        pointer = 0;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
        end
      end else begin
        checks   = checks + 1;
        expected = N;
        for (int k = 0; k < N; k++) begin
          if (expected == N && req[(pointer+k)%N]) begin
            expected = (pointer + k) % N;
          end
        end
        if (expected == N) begin
          if (grant != '0) begin
            $error("N=%0d: grant %b without request", N, grant);
            errors = errors + 1;
          end
        end else if (grant != N'(1) << expected || 32'(grant_idx) != expected) begin
          $error("N=%0d: req %b pointer %0d grant %b idx %0d, expected %0d", N, req, pointer,
                 grant, grant_idx, expected);
          errors = errors + 1;
        end
        // a requester that keeps asking is served within N grants
        for (int i = 0; i < N; i++) begin
          if (req[i] && advance && expected != N && expected != i) begin
            waited[i] = waited[i] + 1;
          end else if (!req[i] || (advance && expected == i)) begin
            waited[i] = 0;
          end
          if (waited[i] >= N) begin
            $error("N=%0d: requester %0d passed over %0d times", N, i, waited[i]);
            errors = errors + 1;
          end
        end
        if (advance && expected != N) begin
          pointer = (expected + 1) % N;
        end
      end
    end
  end

endmodule
