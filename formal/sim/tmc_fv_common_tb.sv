module tmc_fv_common_tb;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned NUM_FIFOS = 3;
  localparam int unsigned DEPTHS[NUM_FIFOS] = '{1, 3, 4};

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned orders_checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // random reset pulses under traffic
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    orders_checked = 0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 rst_n = ($urandom_range(499) != 0);
      @(posedge clk);
    end
    #1;
    if (orders_checked < 100) begin
      $fatal(1, "TEST FAILED tmc_fv_common_tb, only %0d tracked tokens left a unit", orders_checked);
    end
    $display("TEST PASSED tmc_fv_common_tb, %0d tracked tokens checked", orders_checked);
    $finish;
  end

  for (genvar f = 0; f < NUM_FIFOS; f++) begin : g_fifo
    logic flush;
    logic in_valid;
    logic [WIDTH-1:0] in_data;
    logic out_ready;
    logic pick;

    always_ff @(posedge clk) begin
      flush     <= ($urandom_range(99) == 0);
      in_valid  <= ($urandom_range(3) != 0);
      in_data   <= WIDTH'($urandom);
      out_ready <= ($urandom_range(2) != 0);
      pick      <= ($urandom_range(3) == 0);
    end

    tmc_fifo_fv #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTHS[f])
    ) u_fv (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_flush    (flush),
        .i_in_valid (in_valid),
        .i_in_data  (in_data),
        .i_out_ready(out_ready),
        .i_pick     (pick)
    );
  end

  logic slice_in_valid;
  logic [WIDTH-1:0] slice_in_data;
  logic slice_out_ready;
  logic slice_pick;

  always_ff @(posedge clk) begin
    slice_in_valid  <= ($urandom_range(3) != 0);
    slice_in_data   <= WIDTH'($urandom);
    slice_out_ready <= ($urandom_range(2) != 0);
    slice_pick      <= ($urandom_range(3) == 0);
  end

  tmc_reg_slice_fv #(
      .WIDTH(WIDTH)
  ) u_slice_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (slice_in_valid),
      .i_in_data  (slice_in_data),
      .i_out_ready(slice_out_ready),
      .i_pick     (slice_pick)
  );

  // non-vacuity count
  always @(posedge clk) begin
    if (rst_n) begin
      orders_checked <= orders_checked + 32'(g_fifo[0].u_fv.tracked_pop)
          + 32'(g_fifo[1].u_fv.tracked_pop) + 32'(g_fifo[2].u_fv.tracked_pop)
          + 32'(u_slice_fv.tracked_pop);
    end
  end

endmodule
