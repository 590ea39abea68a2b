module tmc_axi_rd_tb;

  import tmc_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 17000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SEED = 11;
  localparam int unsigned PER_ID_MAX = 8;
  localparam int unsigned BEAT_LATENCY = 2;
  localparam int unsigned AR_FIELDS_W = AXI_ID_W + ADDR_W + 8 + 3 + 1 + PASID_W;

  typedef struct {
    job_id_t                  job;
    pasid_t                   pasid;
    addr_t                    addr;
    logic [BURST_BEATS_W-1:0] beats_m1;
  } burst_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned ready_at;
  } mem_burst_t;

  logic                          clk;
  logic                          rst_n;
  logic        [    NUM_REQ-1:0] req_valid;
  rd_req_t                       req               [NUM_REQ];
  logic        [    NUM_REQ-1:0] req_ready;
  logic        [    NUM_REQ-1:0] beat_valid;
  rd_beat_t                      beat;
  logic        [    NUM_REQ-1:0] idle;
  logic                          arvalid;
  logic                          arready;
  logic        [   AXI_ID_W-1:0] arid;
  logic        [     ADDR_W-1:0] araddr;
  logic        [            7:0] arlen;
  logic        [            2:0] arsize;
  logic        [            1:0] arburst;
  logic                          arlock;
  logic        [            3:0] arcache;
  logic        [            2:0] arprot;
  logic        [            3:0] arqos;
  logic                          armmussidv;
  logic        [    PASID_W-1:0] armmussid;
  logic                          rvalid;
  logic                          rready;
  logic        [   AXI_ID_W-1:0] rid;
  logic        [     DATA_W-1:0] rdata;
  logic        [            1:0] rresp;
  logic                          rlast;

  // testbench state
  int unsigned                   seed;
  int unsigned                   cycle;
  int unsigned                   errors;
  burst_t                        accepted          [NUM_REQ] [$];
  burst_t                        not_on_bus        [NUM_REQ] [$];
  axi_resp_e                     resp_sent         [NUM_REQ] [$];
  int unsigned                   sent_cycle        [NUM_REQ] [$];
  int unsigned                   beat_index        [NUM_REQ];
  mem_burst_t                    mem_q             [NUM_REQ] [$];
  int unsigned                   bus_outstanding   [NUM_REQ];
  int unsigned                   engine_outstanding[NUM_REQ];
  int unsigned                   gap               [NUM_REQ];
  int unsigned                   grants            [NUM_REQ];
  int unsigned                   max_per_id;
  int unsigned                   max_total;
  int unsigned                   beats_seen;
  int unsigned                   error_beats       [      4];
  int unsigned                   interleaves;
  int                            open_rid;
  int unsigned                   request_rate;
  int unsigned                   arready_rate;
  int unsigned                   rvalid_rate;
  logic                          in_reset;
  int unsigned                   ar_streak;
  int unsigned                   max_ar_streak;
  int unsigned                   reset_edges;
  logic        [    NUM_REQ-1:0] taken;
  logic                          rready_sampled;
  logic                          ar_held;
  logic        [AR_FIELDS_W-1:0] ar_held_fields;
  int unsigned                   pasid_kinds       [      4];
  int unsigned                   held_tagged;

  tmc_axi_rd u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .i_req           (req),
      .o_req_ready     (req_ready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .o_idle          (idle),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (araddr),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (arsize),
      .o_axi_arburst   (arburst),
      .o_axi_arlock    (arlock),
      .o_axi_arcache   (arcache),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (arqos),
      .o_axi_armmussidv(armmussidv),
      .o_axi_armmussid (armmussid),
      .i_axi_rvalid    (rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (rid),
      .i_axi_rdata     (rdata),
      .i_axi_rresp     (rresp),
      .i_axi_rlast     (rlast)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [DATA_W-1:0] beat_data(input addr_t addr);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[w*32+:32] = addr[31:0] * 32'h9E37_79B1 ^ {addr[47:32], 16'(w)} ^ 32'h5A5A_0000;
    end
    return data;
  endfunction

  function automatic rd_req_t new_request(input int unsigned requester);
    rd_req_t r;
    int unsigned first;
    first = ($urandom_range(2) == 0) ? $urandom_range(MAX_BURST_BEATS - 1) : 0;
    r.job = (requester == 0) ? job_id_t'($urandom()) :
        job_id_t'((requester - 1) * 4 + $urandom_range(3));
    r.addr = {8'($urandom()), $urandom(), 3'(first), 5'd0};
    r.beats_m1 = BURST_BEATS_W'($urandom_range(MAX_BURST_BEATS - 1 - first));
    if ($urandom_range(1) == 0) begin
      r.beats_m1 = BURST_BEATS_W'(MAX_BURST_BEATS - 1 - first);
    end
    r.pasid.valid = 1'($urandom());
    r.pasid.priv  = 1'($urandom());
    r.pasid.pasid = r.pasid.valid ? PASID_W'($urandom()) : '0;
    return r;
  endfunction

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors = errors + 1;
  endtask

  task automatic clear_models();
    for (int r = 0; r < NUM_REQ; r++) begin
      accepted[r].delete();
      not_on_bus[r].delete();
      resp_sent[r].delete();
      sent_cycle[r].delete();
      mem_q[r].delete();
      beat_index[r] = 0;
      bus_outstanding[r] = 0;
      engine_outstanding[r] = 0;
      gap[r] = 0;
    end
    open_rid = -1;
  endtask

  // Handshakes are taken half a cycle before the edge that completes them,
  // where inputs and outputs are both settled.
  task automatic sample ();
    int unsigned total;
    burst_t b;
    mem_burst_t m;
    int unsigned r;
    logic was_held;

    taken = req_valid & req_ready;
    rready_sampled = rready;
    if (in_reset) begin
      ar_held = 1'b0;
      // the first edge with reset low is the one that applies it
      if (reset_edges != 0 && (arvalid || rready || beat_valid != '0 || req_ready != '0)) begin
        fail("valid or ready output high in reset");
      end
      reset_edges++;
      return;
    end

    // requester side
    total = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      total += engine_outstanding[k];
    end
    if (!$onehot0(req_ready)) begin
      fail($sformatf("req_ready %b not one-hot", req_ready));
    end
    if ((req_ready & ~req_valid) != '0) begin
      fail("ready without request");
    end
    if ((req_ready & ~1) != '0 && req_valid[0] && engine_outstanding[0] < PER_ID_MAX
        && total < MAX_RD_OUTSTANDING) begin
      fail("lane granted over the fetcher");
    end
    for (int k = 0; k < NUM_REQ; k++) begin
      if (idle[k] != (engine_outstanding[k] == 0)) begin
        fail($sformatf("idle[%0d] %0b with %0d outstanding", k, idle[k], engine_outstanding[k]));
      end
    end

    // beats delivered to requesters
    if (!$onehot0(beat_valid)) begin
      fail($sformatf("beat_valid %b not one-hot", beat_valid));
    end
    for (int k = 0; k < NUM_REQ; k++) begin
      if (beat_valid[k]) begin
        if (accepted[k].size() == 0 || resp_sent[k].size() == 0) begin
          fail($sformatf("beat for requester %0d with nothing outstanding", k));
        end else begin
          b = accepted[k][0];
          if (beat.job != b.job) begin
            fail($sformatf("requester %0d beat job %0d, expected %0d", k, beat.job, b.job));
          end
          if (beat.data !== beat_data(b.addr + addr_t'(beat_index[k] * BEAT_BYTES))) begin
            fail($sformatf("requester %0d beat %0d data mismatch", k, beat_index[k]));
          end
          if (beat.resp != resp_sent[k][0]) begin
            fail($sformatf("requester %0d resp %0d, expected %0d", k, beat.resp, resp_sent[k][0]));
          end
          if (beat.last != (beat_index[k] == 32'(b.beats_m1))) begin
            fail($sformatf("requester %0d last %0b at beat %0d", k, beat.last, beat_index[k]));
          end
          if (cycle != sent_cycle[k][0] + BEAT_LATENCY) begin
            fail($sformatf(
                 "requester %0d beat %0d cycles after its R handshake", k, cycle - sent_cycle[k][0]
                 ));
          end
          void'(resp_sent[k].pop_front());
          void'(sent_cycle[k].pop_front());
          beats_seen++;
          if (beat_index[k] == 32'(b.beats_m1)) begin
            void'(accepted[k].pop_front());
            beat_index[k] = 0;
            engine_outstanding[k]--;
          end else begin
            beat_index[k]++;
          end
        end
      end
    end

    // requests taken
    for (int k = 0; k < NUM_REQ; k++) begin
      if (taken[k]) begin
        b.job = req[k].job;
        b.pasid = req[k].pasid;
        b.addr = req[k].addr;
        b.beats_m1 = req[k].beats_m1;
        accepted[k].push_back(b);
        not_on_bus[k].push_back(b);
        engine_outstanding[k]++;
        grants[k]++;
        gap[k] = $urandom_range(99) < request_rate ? 0 : $urandom_range(12);
      end else if (gap[k] != 0) begin
        gap[k]--;
      end
    end
    total = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      total += engine_outstanding[k];
      if (engine_outstanding[k] > PER_ID_MAX) begin
        fail($sformatf("requester %0d has %0d reads granted", k, engine_outstanding[k]));
      end
      max_per_id = (engine_outstanding[k] > max_per_id) ? engine_outstanding[k] : max_per_id;
    end
    if (total > MAX_RD_OUTSTANDING) begin
      fail($sformatf("%0d reads granted", total));
    end
    max_total = (total > max_total) ? total : max_total;

    // AR fields held while the memory stalls, address space included
    if (ar_held && (!arvalid || ar_held_fields != {arid, araddr, arlen, arprot, armmussidv,
                                                   armmussid})) begin
      fail("AR request changed while stalled");
    end
    was_held = ar_held;
    ar_held = arvalid && !arready;
    ar_held_fields = {arid, araddr, arlen, arprot, armmussidv, armmussid};
    if (arvalid && !armmussidv && armmussid != '0) begin
      fail("AR substream ID without its valid");
    end

    // AR channel into the memory
    if (arvalid && arready) begin
      r = 32'(arid);
      if (r >= NUM_REQ || not_on_bus[r].size() == 0) begin
        fail($sformatf("AR with unexpected ID %0d", arid));
      end else begin
        b = not_on_bus[r].pop_front();
        if (araddr != b.addr || arlen != 8'(b.beats_m1)) begin
          fail($sformatf(
               "AR %0d addr %h len %0d, expected %h %0d", r, araddr, arlen, b.addr, b.beats_m1));
        end
        if (arsize != 3'd5 || arburst != 2'b01 || arlock || arcache != 4'b0011
            || arprot != {2'b01, b.pasid.priv} || arqos != 4'd0) begin
          fail("AR attributes");
        end
        if (armmussidv != b.pasid.valid || armmussid != b.pasid.pasid) begin
          fail($sformatf(
               "AR %0d substream %0b %h, expected %0b %h",
               r,
               armmussidv,
               armmussid,
               b.pasid.valid,
               b.pasid.pasid
               ));
        end
        pasid_kinds[{b.pasid.valid, b.pasid.priv}]++;
        if (was_held && armmussidv) begin
          held_tagged++;
        end
        m.addr = araddr;
        m.beats = 32'(arlen) + 1;
        m.sent = 0;
        m.ready_at = cycle + $urandom_range(80, 4);
        mem_q[r].push_back(m);
        bus_outstanding[r]++;
      end
      ar_streak++;
      max_ar_streak = (ar_streak > max_ar_streak) ? ar_streak : max_ar_streak;
    end else begin
      ar_streak = 0;
    end

    // R channel out of the memory
    if (rvalid && rready) begin
      r = 32'(rid);
      resp_sent[r].push_back(axi_resp_e'(rresp));
      sent_cycle[r].push_back(cycle);
      error_beats[rresp]++;
      mem_q[r][0].sent++;
      if (rlast) begin
        void'(mem_q[r].pop_front());
        bus_outstanding[r]--;
        open_rid = -1;
      end else begin
        if (open_rid >= 0 && open_rid != int'(r)) begin
          interleaves++;
        end
        open_rid = int'(r);
      end
    end
  endtask

  // drive the next cycle
  task automatic drive();
    int unsigned candidates[$];
    int unsigned pick;
    mem_burst_t  m;

    for (int k = 0; k < NUM_REQ; k++) begin
      if (in_reset) begin
        req_valid[k] = 1'b0;
      end else if (!req_valid[k] || taken[k]) begin
        req_valid[k] = 1'b0;
        if (gap[k] == 0) begin
          req_valid[k] = 1'b1;
          req[k] = new_request(k);
        end
      end
    end

    arready = !in_reset && ($urandom_range(99) < arready_rate);

    if (rvalid && !rready_sampled) begin
      // held, the engine is not ready
    end else begin
      rvalid = 1'b0;
      candidates.delete();
      for (int k = 0; k < NUM_REQ; k++) begin
        if (mem_q[k].size() != 0 && mem_q[k][0].ready_at <= cycle) begin
          candidates.push_back(k);
        end
      end
      if (!in_reset && candidates.size() != 0 && $urandom_range(99) < rvalid_rate) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        m = mem_q[pick][0];
        rvalid = 1'b1;
        rid = AXI_ID_W'(pick);
        rdata = beat_data(m.addr + addr_t'(m.sent * BEAT_BYTES));
        rlast = (m.sent + 1 == m.beats);
        case ($urandom_range(
            39
        ))
          0: rresp = RESP_SLVERR;
          1: rresp = RESP_DECERR;
          default: rresp = RESP_OKAY;
        endcase
      end
    end
  endtask

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    max_per_id = 0;
    max_total = 0;
    beats_seen = 0;
    interleaves = 0;
    ar_streak = 0;
    max_ar_streak = 0;
    for (int k = 0; k < 4; k++) begin
      error_beats[k] = 0;
      pasid_kinds[k] = 0;
    end
    held_tagged = 0;
    ar_held = 1'b0;
    for (int k = 0; k < NUM_REQ; k++) begin
      grants[k] = 0;
      req[k] = '0;
    end
    clear_models();
    req_valid = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    request_rate = 80;
    arready_rate = 70;
    rvalid_rate = 80;
    in_reset = 1'b1;
    reset_edges = 0;
    taken = '0;
    rready_sampled = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    in_reset = 1'b0;
    rst_n = 1'b1;
    drive();

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      sample ();
      @(posedge clk);
      #1;

      // traffic phases, including a quiet one so every requester goes idle
      if (cycle % 2000 == 0) begin
        request_rate = $urandom_range(100, 20);
        arready_rate = $urandom_range(100, 30);
        rvalid_rate  = $urandom_range(100, 40);
        if (cycle % 8000 == 0) begin
          request_rate = 100;
          arready_rate = 100;
          rvalid_rate  = 100;
        end
      end
      if (cycle % 5000 >= 4700) begin
        for (int k = 0; k < NUM_REQ; k++) begin
          gap[k] = 2;
        end
      end

      // reset in mid-traffic
      if (cycle == RESET_AT) begin
        in_reset = 1'b1;
        reset_edges = 0;
        rst_n = 1'b0;
        clear_models();
        rvalid = 1'b0;
      end
      if (cycle == RESET_AT + RESET_CYCLES) begin
        in_reset = 1'b0;
        rst_n = 1'b1;
      end
      drive();
    end

    for (int k = 0; k < NUM_REQ; k++) begin
      $display("requester %0d: %0d bursts granted", k, grants[k]);
      if (grants[k] < 200) begin
        fail($sformatf("requester %0d starved", k));
      end
    end
    $display("beats %0d, slverr %0d, decerr %0d, interleaved %0d, peak %0d per ID, %0d total",
             beats_seen, error_beats[RESP_SLVERR], error_beats[RESP_DECERR], interleaves,
             max_per_id, max_total);
    $display("longest run of AR %0d", max_ar_streak);
    $display("AR by substream valid and priv: %0d %0d %0d %0d, %0d tagged after a stall",
             pasid_kinds[0], pasid_kinds[1], pasid_kinds[2], pasid_kinds[3], held_tagged);
    if (pasid_kinds[0] == 0 || pasid_kinds[1] == 0 || pasid_kinds[2] == 0
        || pasid_kinds[3] == 0 || held_tagged == 0) begin
      fail("stimulus missed an address space kind or a stalled tagged request");
    end
    if (max_total != MAX_RD_OUTSTANDING || max_per_id != PER_ID_MAX || interleaves == 0
        || max_ar_streak < 16
        || error_beats[RESP_SLVERR] == 0 || error_beats[RESP_DECERR] == 0) begin
      fail("stimulus missed a limit, an error response, interleaving or a full-rate run");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tmc_axi_rd_tb, %0d errors", errors);
    end
    $display("TEST PASSED tmc_axi_rd_tb, %0d beats", beats_seen);
    $finish;
  end

endmodule
