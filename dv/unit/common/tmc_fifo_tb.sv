module tmc_fifo_tb;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned NUM_DUTS = 4;
  localparam int unsigned DEPTHS[NUM_DUTS] = '{1, 3, 4, 7};
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned SEED = 1;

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
      $fatal(1, "TEST FAILED tmc_fifo_tb, %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tmc_fifo_tb, %0d checks", checks);
    $finish;
  end

  for (genvar d = 0; d < NUM_DUTS; d++) begin : g_dut
    localparam int unsigned DEPTH = DEPTHS[d];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic flush;
    logic in_valid;
    logic in_ready;
    logic [WIDTH-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [WIDTH-1:0] model[$];
    int unsigned fill_bias;

    tmc_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_flush    (flush),
        .i_in_valid (in_valid),
        .o_in_ready (in_ready),
        .i_in_data  (in_data),
        .o_out_valid(out_valid),
        .i_out_ready(out_ready),
        .o_out_data (out_data),
        .o_count    (count)
    );

    // stimulus, with phases that favour filling or draining
    initial begin
      flush = 1'b0;
      in_valid = 1'b0;
      out_ready = 1'b0;
      in_data = '0;
      fill_bias = 50;
      forever begin
        @(posedge clk);
        #1;
        if ($urandom_range(199) == 0) begin
          fill_bias = $urandom_range(90, 10);
        end
        in_valid = ($urandom_range(99) < fill_bias);
        out_ready = ($urandom_range(99) >= fill_bias);
        in_data = WIDTH'($urandom());
        flush = ($urandom_range(499) == 0);
      end
    end

    // reference queue
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        checks = checks + 1;
        if (in_ready != (model.size() < DEPTH)) begin
          $error("depth %0d: in_ready %0b with %0d held", DEPTH, in_ready, model.size());
          errors = errors + 1;
        end
        if (out_valid != (model.size() != 0)) begin
          $error("depth %0d: out_valid %0b with %0d held", DEPTH, out_valid, model.size());
          errors = errors + 1;
        end
        if (32'(count) != model.size()) begin
          $error("depth %0d: count %0d, expected %0d", DEPTH, count, model.size());
          errors = errors + 1;
        end
        if (model.size() != 0 && out_data !== model[0]) begin
          $error("depth %0d: out_data %h, expected %h", DEPTH, out_data, model[0]);
          errors = errors + 1;
        end
        if (flush) begin
          model.delete();
        end else begin
          if (out_valid && out_ready) begin
            void'(model.pop_front());
          end
          if (in_valid && in_ready) begin
            model.push_back(in_data);
          end
        end
      end
    end
  end

endmodule
