module tmc_fv_axi_tb;

  import tmc_pkg::*;

  localparam int unsigned CYCLES = 6000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned rd_beats_checked;
  int unsigned wr_b_checked;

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
    rd_beats_checked = 0;
    wr_b_checked = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1 rst_n = ($urandom_range(1999) != 0);
      @(posedge clk);
    end
    #1;
    if (rd_beats_checked < 40 || wr_b_checked < 20) begin
      $fatal(1, "TEST FAILED tmc_fv_axi_tb, too few followed bursts (%0d reads, %0d writes)",
             rd_beats_checked, wr_b_checked);
    end
    $display("TEST PASSED tmc_fv_axi_tb, %0d read beats and %0d write responses followed",
             rd_beats_checked, wr_b_checked);
    $finish;
  end

  // read engine and a subordinate that answers each ID in order
  logic    [ NUM_REQ-1:0] rd_req_valid;
  rd_req_t [ NUM_REQ-1:0] rd_req;
  logic                   arready;
  logic                   rvalid;
  logic    [AXI_ID_W-1:0] rid;
  logic    [  DATA_W-1:0] rdata;
  logic    [         1:0] rresp;
  logic                   rlast;
  logic    [AXI_ID_W-1:0] rd_pick_req;
  logic                   rd_pick;
  int unsigned            ar_beats      [NUM_REQ] [$];
  int unsigned            r_sent        [NUM_REQ];

  tmc_axi_rd_fv u_rd_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req_valid  (rd_req_valid),
      .i_req        (rd_req),
      .i_axi_arready(arready),
      .i_axi_rvalid (rvalid),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_pick_req   (rd_pick_req),
      .i_pick       (rd_pick)
  );

  always @(posedge clk) begin
    int candidate;
    if (!rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        ar_beats[r].delete();
        r_sent[r] = 0;
      end
      rd_pick_req <= AXI_ID_W'($urandom_range(NUM_REQ - 1));
    end else begin
      if (u_rd_fv.arvalid && arready) begin
        ar_beats[u_rd_fv.arid].push_back(int'(u_rd_fv.arlen) + 1);
      end
      if (rvalid && u_rd_fv.rready) begin
        r_sent[rid]++;
        if (rlast) begin
          void'(ar_beats[rid].pop_front());
          r_sent[rid] = 0;
        end
      end
    end
    // a request holds until taken and stays inside one 256-byte block
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !rd_req_valid[r] || u_rd_fv.req_ready[r]) begin
        int unsigned first;
        first = $urandom_range(MAX_BURST_BEATS - 1);
        rd_req_valid[r] <= rst_n && ($urandom_range(2) == 0);
        rd_req[r].job <= job_id_t'($urandom);
        rd_req[r].addr <= ADDR_W'({$urandom, 3'(first), 5'd0});
        rd_req[r].beats_m1 <= BURST_BEATS_W'($urandom_range(MAX_BURST_BEATS - 1 - first));
        rd_req[r].pasid <= new_pasid();
      end
    end
    arready <= ($urandom_range(3) != 0);
    rd_pick <= ($urandom_range(2) == 0);
    rvalid  <= 1'b0;
    candidate = int'($urandom_range(NUM_REQ - 1));
    if (rst_n && ar_beats[candidate].size() != 0 && $urandom_range(3) != 0) begin
      rvalid <= 1'b1;
      rid    <= AXI_ID_W'(candidate);
      rdata  <= {8{$urandom}};
      rresp  <= 2'($urandom);
      rlast  <= (r_sent[candidate] + 1 == ar_beats[candidate][0]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_rd_fv.tracked_beat) begin
      rd_beats_checked++;
    end
  end

  // write engine, requesters that keep the W contract, and a B responder
  logic     [ NUM_REQ-1:0]              aw_valid;
  wr_req_t  [ NUM_REQ-1:0]              aw;
  logic     [ NUM_REQ-1:0]              w_valid;
  logic     [ NUM_REQ-1:0][DATA_W-1:0]  w_data;
  logic     [ NUM_REQ-1:0]              w_last;
  logic                                 awready;
  logic                                 wready;
  logic                                 bvalid;
  logic     [AXI_ID_W-1:0]              bid;
  logic     [         1:0]              bresp;
  logic     [AXI_ID_W-1:0]              wr_pick_req;
  job_id_t                              wr_pick_job;
  logic                                 wr_pick;
  int unsigned                          w_owed        [NUM_REQ] [$];
  int unsigned                          w_sent        [NUM_REQ];
  int unsigned                          b_owed        [NUM_REQ];
  int unsigned                          aw_ids        [$];
  int unsigned                          w_bursts_done;

  tmc_axi_wr_fv u_wr_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_aw_valid   (aw_valid),
      .i_aw         (aw),
      .i_w_valid    (w_valid),
      .i_w_data     (w_data),
      .i_w_last     (w_last),
      .i_axi_awready(awready),
      .i_axi_wready (wready),
      .i_axi_bvalid (bvalid),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .i_pick_req   (wr_pick_req),
      .i_pick_job   (wr_pick_job),
      .i_pick       (wr_pick)
  );

  always @(posedge clk) begin
    int candidate;
    if (!rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        w_owed[r].delete();
        w_sent[r]  = 0;
        b_owed[r] = 0;
      end
      aw_ids.delete();
      w_bursts_done = 0;
      wr_pick_req <= AXI_ID_W'($urandom_range(NUM_REQ - 1));
      wr_pick_job <= job_id_t'($urandom_range(3));
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if (w_valid[r] && u_wr_fv.w_ready[r]) begin
          w_sent[r]++;
          if (w_sent[r] == w_owed[r][0]) begin
            void'(w_owed[r].pop_front());
            w_sent[r] = 0;
          end
        end
        if (aw_valid[r] && u_wr_fv.aw_ready[r]) begin
          w_owed[r].push_back(int'(aw[r].beats_m1) + 1);
        end
      end
      // a burst is answered only after its AW and its last W beat
      if (u_wr_fv.awvalid && awready) begin
        aw_ids.push_back(int'(u_wr_fv.awid));
      end
      if (u_wr_fv.wvalid && wready && u_wr_fv.wlast) begin
        w_bursts_done++;
      end
      while (aw_ids.size() != 0 && w_bursts_done != 0) begin
        b_owed[aw_ids.pop_front()]++;
        w_bursts_done--;
      end
      if (bvalid && u_wr_fv.bready) begin
        b_owed[bid]--;
      end
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !aw_valid[r] || u_wr_fv.aw_ready[r]) begin
        int unsigned first;
        first = $urandom_range(MAX_BURST_BEATS - 1);
        aw_valid[r] <= rst_n && ($urandom_range(2) == 0);
        aw[r].job <= job_id_t'($urandom_range(3));
        aw[r].addr <= ADDR_W'({$urandom, 3'(first), 5'd0});
        aw[r].beats_m1 <= BURST_BEATS_W'($urandom_range(MAX_BURST_BEATS - 1 - first));
        aw[r].pasid <= new_pasid();
        aw[r].beat_idx <= BEAT_IDX_W'($urandom);
      end
      if (!w_valid[r] || u_wr_fv.w_ready[r]) begin
        w_data[r] <= {8{$urandom}};
      end
    end
    // W beats are offered from the grant on, so valid never drops inside a burst
    for (int r = 0; r < NUM_REQ; r++) begin
      w_valid[r] <= rst_n && (w_owed[r].size() != 0);
      w_last[r]  <= rst_n && (w_owed[r].size() != 0) && (w_sent[r] + 1 == w_owed[r][0]);
    end
    awready <= ($urandom_range(3) != 0);
    wready  <= ($urandom_range(3) != 0);
    wr_pick <= ($urandom_range(2) == 0);
    bvalid  <= 1'b0;
    candidate = int'($urandom_range(NUM_REQ - 1));
    if (rst_n && b_owed[candidate] != 0 && $urandom_range(2) != 0) begin
      bvalid <= 1'b1;
      bid    <= AXI_ID_W'(candidate);
      bresp  <= 2'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_wr_fv.tracked_b) begin
      wr_b_checked++;
    end
  end

endmodule
