module tmc_reg_slice_tb;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SEED = 6;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;
  logic        [WIDTH-1:0] model      [$];
  int unsigned             errors;
  int unsigned             checks;
  int unsigned             passed;
  int unsigned             streak;
  int unsigned             max_streak;
  int unsigned             fill_bias;
  logic                    in_taken;

  tmc_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in_data  (in_data),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // a two-entry queue, with full rate when the output never stalls
  task automatic sample ();
    checks++;
    if (in_ready != (model.size() < 2)) begin
      $error("in_ready %0b with %0d held", in_ready, model.size());
      errors++;
    end
    if (out_valid != (model.size() != 0)) begin
      $error("out_valid %0b with %0d held", out_valid, model.size());
      errors++;
    end
    if (model.size() != 0 && out_data !== model[0]) begin
      $error("out_data %h, expected %h", out_data, model[0]);
      errors++;
    end
    if (out_valid && out_ready) begin
      void'(model.pop_front());
      passed++;
      streak++;
      max_streak = (streak > max_streak) ? streak : max_streak;
    end else begin
      streak = 0;
    end
    in_taken = in_valid && in_ready;
    if (in_taken) begin
      model.push_back(in_data);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    errors = 0;
    checks = 0;
    passed = 0;
    streak = 0;
    max_streak = 0;
    fill_bias = 50;
    in_taken = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      sample ();
      @(posedge clk);
      #1;
      if ($urandom_range(199) == 0) begin
        fill_bias = $urandom_range(100, 10);
      end
      if (!in_valid || in_taken) begin
        in_valid = ($urandom_range(99) < fill_bias);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99) >= 100 - fill_bias) || fill_bias == 100;
    end
    if (errors != 0 || checks == 0 || max_streak < 50) begin
      $fatal(1, "TEST FAILED tmc_reg_slice_tb, %0d errors in %0d checks, longest run %0d", errors,
             checks, max_streak);
    end
    $display("TEST PASSED tmc_reg_slice_tb, %0d words, longest run %0d", passed, max_streak);
    $finish;
  end

endmodule
