module tmc_fv_rd_burst_tb;

  import tmc_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned bursts_checked;
  int unsigned error_beats;

  function automatic pasid_t new_pasid();
    pasid_t p;
    p.valid = 1'($urandom);
    p.priv  = 1'($urandom);
    p.pasid = p.valid ? PASID_W'($urandom) : '0;
    return p;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset pulses under traffic
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    bursts_checked = 0;
    error_beats = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 rst_n = ($urandom_range(4999) != 0);
      @(posedge clk);
    end
    #1;
    if (bursts_checked < 80 || error_beats < 20) begin
      $fatal(1, "TEST FAILED tmc_fv_rd_burst_tb, too few followed bursts (%0d, %0d error beats)",
             bursts_checked, error_beats);
    end
    $display("TEST PASSED tmc_fv_rd_burst_tb, %0d bursts followed, %0d error beats",
             bursts_checked, error_beats);
    $finish;
  end

  logic        [ NUM_REQ-1:0] req_valid;
  rd_req_t     [ NUM_REQ-1:0] req;
  logic                       arready;
  logic                       rvalid;
  logic        [AXI_ID_W-1:0] rid;
  logic        [  DATA_W-1:0] rdata;
  logic        [         1:0] rresp;
  logic                       rlast;
  logic        [AXI_ID_W-1:0] pick_req;
  logic                       pick;
  int unsigned                ar_beats  [NUM_REQ] [$];
  int unsigned                r_sent    [NUM_REQ];
  int unsigned                open_ids  [      $];

  tmc_rd_burst_fv u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req_valid  (req_valid),
      .i_req        (req),
      .i_axi_arready(arready),
      .i_axi_rvalid (rvalid),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_pick_req   (pick_req),
      .i_pick       (pick)
  );

  // subordinate: each ID answered in AR order with ARLEN+1 beats, IDs interleaved
  always @(posedge clk) begin
    int unsigned candidate;
    int unsigned kind;
    if (!rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        ar_beats[r].delete();
        r_sent[r] = 0;
      end
      pick_req <= AXI_ID_W'($urandom_range(NUM_REQ - 1));
    end else begin
      if (u_fv.arvalid && arready) begin
        ar_beats[u_fv.arid].push_back(int'(u_fv.arlen) + 1);
      end
      if (rvalid && u_fv.rready) begin
        r_sent[rid]++;
        if (rlast) begin
          void'(ar_beats[rid].pop_front());
          r_sent[rid] = 0;
        end
      end
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !req_valid[r] || u_fv.port_take[r]) begin
        int unsigned first;
        first = $urandom_range(MAX_BURST_BEATS - 1);
        req_valid[r] <= rst_n && ($urandom_range(5) == 0);
        req[r].job <= job_id_t'($urandom);
        req[r].addr <= ADDR_W'({$urandom, 3'(first), 5'd0});
        req[r].beats_m1 <= BURST_BEATS_W'($urandom_range(MAX_BURST_BEATS - 1 - first));
        req[r].pasid <= new_pasid();
      end
    end
    arready <= ($urandom_range(3) != 0);
    pick    <= ($urandom_range(2) == 0);
    rvalid  <= 1'b0;
    open_ids.delete();
    for (int r = 0; r < NUM_REQ; r++) begin
      if (ar_beats[r].size() != 0) begin
        open_ids.push_back(r);
      end
    end
    if (rst_n && open_ids.size() != 0 && $urandom_range(3) != 0) begin
      candidate = open_ids[$urandom_range(open_ids.size()-1)];
      kind = $urandom_range(15);
      rvalid <= 1'b1;
      rid    <= AXI_ID_W'(candidate);
      rdata  <= {8{$urandom}};
      rresp  <= (kind == 0) ? RESP_SLVERR : (kind == 1) ? RESP_DECERR : RESP_OKAY;
      rlast  <= (r_sent[candidate] + 1 == ar_beats[candidate][0]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.tracked_beat && u_fv.pick_beat.last) begin
      bursts_checked++;
    end
    if (rst_n && u_fv.pick_beat_valid && u_fv.pick_beat.resp != RESP_OKAY) begin
      error_beats++;
    end
  end

endmodule
