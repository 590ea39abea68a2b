module tmc_fv_cpl_once_tb;

  import tmc_pkg::*;

  localparam int unsigned QUEUES = 2;
  localparam int unsigned CYCLES = 20000;
  localparam logic [15:0] FOLLOW_TAG = 16'hF00D;
  localparam int unsigned RING_SLOTS = 8;

  logic                     clk;
  logic                     rst_n;
  int unsigned              seed;
  int unsigned              records_followed;
  int unsigned              records_lost;

  logic                     cpl_valid;
  cpl_req_t                 cpl;
  logic        [QUEUES-1:0] q_restart;
  logic                     aw_ready;
  logic                     w_ready;
  logic                     b_valid;
  axi_resp_e                b_resp;

  tmc_cpl_once_fv #(
      .QUEUES(QUEUES)
  ) u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cpl_valid(cpl_valid),
      .i_cpl      (cpl),
      .i_q_restart(q_restart),
      .i_aw_ready (aw_ready),
      .i_w_ready  (w_ready),
      .i_b_valid  (b_valid),
      .i_b_resp   (b_resp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A record is offered until it is taken. Its job slot is one the writer
  // does not hold, its queue has room in its ring as the fetch credits
  // ensure, and one record at a time carries the followed tag.
  logic [NUM_JOBS-1:0] offered;
  logic                follow_offered;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      follow_offered <= 1'b0;
    end else if (!cpl_valid || u_fv.cpl_ready) begin
      int slot;
      int queue;
      cpl_valid <= 1'b0;
      slot  = int'($urandom_range(NUM_JOBS - 1));
      queue = int'($urandom_range(QUEUES - 1));
      if ($urandom_range(
              2
          ) != 0 && !u_fv.held_jobs_r[slot] &&
              !(cpl_valid && u_fv.cpl_ready && cpl.job == job_id_t'(slot)) &&
              int'(u_fv.queue_held[queue]) + int'(cpl_valid && u_fv.cpl_ready && cpl.queue ==
                                                    queue_id_t'(queue)) < RING_SLOTS - 1) begin
        cpl_valid <= 1'b1;
        cpl <= {$urandom, $urandom, $urandom, $urandom, $urandom};
        cpl.job <= job_id_t'(slot);
        cpl.queue <= queue_id_t'(queue);
        if (!u_fv.follow_r && !follow_offered && $urandom_range(7) == 0) begin
          cpl.tag <= FOLLOW_TAG;
          follow_offered <= 1'b1;
        end else begin
          cpl.tag <= 16'($urandom_range(16'hF00C));
        end
      end
    end
    if (u_fv.release_pick) begin
      follow_offered <= 1'b0;
    end
  end

  // a queue is restarted only when the writer holds none of its records
  always @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      q_restart[q] <= rst_n && u_fv.queue_held[q] == '0 && !(cpl_valid && cpl.queue == queue_id_t'(q))
                      && !(cpl_valid && u_fv.cpl_ready) && $urandom_range(99) == 0;
    end
    aw_ready <= ($urandom_range(2) != 0);
    w_ready  <= ($urandom_range(3) != 0);
    b_valid  <= ($urandom_range(2) != 0);
    b_resp   <= ($urandom_range(199) == 0) ? RESP_SLVERR : RESP_OKAY;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.release_pick) begin
      records_followed++;
    end
    if (rst_n && u_fv.cpl_err_valid) begin
      records_lost++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    records_followed = 0;
    records_lost = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 rst_n = ($urandom_range(4999) != 0);
      @(posedge clk);
    end
    #1;
    if (records_followed < 100 || records_lost == 0) begin
      $fatal(1, "TEST FAILED tmc_fv_cpl_once_tb, only %0d followed records and %0d lost",
             records_followed, records_lost);
    end
    $display("TEST PASSED tmc_fv_cpl_once_tb, %0d followed records, %0d records of failed writes",
             records_followed, records_lost);
    $finish;
  end

endmodule
