module tmc_axi_wr_tb;

  import tmc_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 23000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SEED = 12;
  localparam int unsigned PER_ID_MAX = 8;
  localparam int unsigned AW_FIELDS_W = AXI_ID_W + ADDR_W + 8 + 3 + 1 + PASID_W;

  typedef struct {
    job_id_t               job;
    pasid_t                pasid;
    logic [BEAT_IDX_W-1:0] beat_idx;
    int unsigned           order;
    addr_t                 addr;
    int unsigned           beats;
    wr_beat_t              data[MAX_BURST_BEATS];
  } burst_t;

  typedef struct {
    int unsigned id;
    burst_t      burst;
  } bus_aw_t;

  typedef struct {
    axi_resp_e   resp;
    int unsigned ready_at;
  } mem_b_t;

  logic                          clk;
  logic                          rst_n;
  logic        [    NUM_REQ-1:0] aw_valid;
  wr_req_t                       aw                [ NUM_REQ];
  logic        [    NUM_REQ-1:0] aw_ready;
  logic        [    NUM_REQ-1:0] w_valid;
  wr_beat_t                      w                 [ NUM_REQ];
  logic        [    NUM_REQ-1:0] w_ready;
  logic        [    NUM_REQ-1:0] b_valid;
  job_id_t                       b_job;
  axi_resp_e                     b_resp;
  logic        [ BEAT_IDX_W-1:0] b_beat_idx;
  logic        [   NUM_JOBS-1:0] job_wr_busy;
  logic        [    NUM_REQ-1:0] idle;
  logic                          awvalid;
  logic                          awready;
  logic        [   AXI_ID_W-1:0] awid;
  logic        [     ADDR_W-1:0] awaddr;
  logic        [            7:0] awlen;
  logic        [            2:0] awsize;
  logic        [            1:0] awburst;
  logic                          awlock;
  logic        [            3:0] awcache;
  logic        [            2:0] awprot;
  logic        [            3:0] awqos;
  logic                          awmmussidv;
  logic        [    PASID_W-1:0] awmmussid;
  logic                          wvalid;
  logic                          wready;
  logic        [     DATA_W-1:0] wdata;
  logic        [     STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bvalid;
  logic                          bready;
  logic        [   AXI_ID_W-1:0] bid;
  logic        [            1:0] bresp;

  // testbench state
  int unsigned                   seed;
  int unsigned                   cycle;
  int unsigned                   errors;
  burst_t                        offer             [ NUM_REQ];
  burst_t                        accepted          [ NUM_REQ] [$];
  burst_t                        not_on_bus        [ NUM_REQ] [$];
  wr_beat_t                      w_stream          [ NUM_REQ] [$];
  bus_aw_t                       bus_aw_q          [       $];
  wr_beat_t                      bus_w_beats       [       $];
  wr_beat_t                      bus_w_bursts      [       $] [$];
  mem_b_t                        mem_b             [ NUM_REQ] [$];
  axi_resp_e                     resp_sent         [ NUM_REQ] [$];
  int unsigned                   engine_outstanding[ NUM_REQ];
  int unsigned                   job_count         [NUM_JOBS];
  int unsigned                   gap               [ NUM_REQ];
  int unsigned                   grants            [ NUM_REQ];
  int unsigned                   max_per_id;
  int unsigned                   max_total;
  int unsigned                   bursts_checked;
  int unsigned                   beats_checked;
  int unsigned                   error_resps       [       4];
  int unsigned                   w_streak;
  int unsigned                   max_w_streak;
  int unsigned                   busy_checks;
  int unsigned                   aw_streak;
  int unsigned                   max_aw_streak;
  logic                          w_after_aw;
  int unsigned                   request_rate;
  int unsigned                   awready_rate;
  int unsigned                   wready_rate;
  int unsigned                   bvalid_rate;
  int unsigned                   max_beats;
  logic                          in_reset;
  int unsigned                   reset_edges;
  logic        [    NUM_REQ-1:0] aw_taken;
  logic        [    NUM_REQ-1:0] w_taken;
  logic                          b_taken;
  logic                          aw_held;
  logic        [AW_FIELDS_W-1:0] aw_held_fields;
  int unsigned                   pasid_kinds       [       4];
  int unsigned                   held_tagged;
  int unsigned                   aw_order;
  int unsigned                   overtakes;
  int unsigned                   error_indices;

  tmc_axi_wr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_aw_valid      (aw_valid),
      .i_aw            (aw),
      .o_aw_ready      (aw_ready),
      .i_w_valid       (w_valid),
      .i_w             (w),
      .o_w_ready       (w_ready),
      .o_b_valid       (b_valid),
      .o_b_job         (b_job),
      .o_b_resp        (b_resp),
      .o_b_beat_idx    (b_beat_idx),
      .o_job_wr_busy   (job_wr_busy),
      .o_idle          (idle),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awlock    (awlock),
      .o_axi_awcache   (awcache),
      .o_axi_awprot    (awprot),
      .o_axi_awqos     (awqos),
      .o_axi_awmmussidv(awmmussidv),
      .o_axi_awmmussid (awmmussid),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [STRB_W-1:0] new_strobe(input int unsigned beat,
                                                   input int unsigned beats);
    int unsigned cut;
    cut = $urandom_range(STRB_W - 1);
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return STRB_W'($urandom());
      2: return (beat == 0) ? ~((STRB_W'(1) << cut) - 1'b1) : '1;
      3: return (beat == beats - 1) ? (STRB_W'(1) << cut) - 1'b1 : '1;
      default: return '1;
    endcase
  endfunction

  function automatic burst_t new_burst(input int unsigned requester);
    burst_t b;
    int unsigned first;
    first = ($urandom_range(2) == 0) ? $urandom_range(MAX_BURST_BEATS - 1) : 0;
    b.job = (requester == 0) ? job_id_t'($urandom()) :
        job_id_t'((requester - 1) * 4 + $urandom_range(3));
    b.addr = {8'($urandom()), $urandom(), 3'(first), 5'd0};
    b.beats = $urandom_range(MAX_BURST_BEATS - first, 1);
    if (b.beats > max_beats) begin
      b.beats = max_beats;
    end
    b.pasid.valid = 1'($urandom());
    b.pasid.priv = 1'($urandom());
    b.pasid.pasid = b.pasid.valid ? PASID_W'($urandom()) : '0;
    b.beat_idx = (requester == REQ_CTL) ? '0 : BEAT_IDX_W'($urandom());
    b.order = 0;
    for (int k = 0; k < MAX_BURST_BEATS; k++) begin
      for (int d = 0; d < DATA_W / 32; d++) begin
        b.data[k].data[d*32+:32] = $urandom();
      end
      b.data[k].strb = new_strobe(k, b.beats);
      b.data[k].last = (k + 1 == b.beats);
    end
    return b;
  endfunction

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors = errors + 1;
  endtask

  task automatic clear_models();
    for (int r = 0; r < NUM_REQ; r++) begin
      accepted[r].delete();
      not_on_bus[r].delete();
      w_stream[r].delete();
      mem_b[r].delete();
      resp_sent[r].delete();
      engine_outstanding[r] = 0;
      gap[r] = 0;
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_count[j] = 0;
    end
    bus_aw_q.delete();
    bus_w_beats.delete();
    bus_w_bursts.delete();
  endtask

  // pair each finished W burst with the AW in the same position
  task automatic pair_bursts();
    bus_aw_t  a;
    wr_beat_t beats[$];
    mem_b_t   m;
    while (bus_aw_q.size() != 0 && bus_w_bursts.size() != 0) begin
      a = bus_aw_q.pop_front();
      beats = bus_w_bursts.pop_front();
      if (beats.size() != a.burst.beats) begin
        fail($sformatf("ID %0d burst of %0d beats got %0d", a.id, a.burst.beats, beats.size()));
      end
      for (int k = 0; k < beats.size() && k < a.burst.beats; k++) begin
        if (beats[k].data !== a.burst.data[k].data || beats[k].strb !== a.burst.data[k].strb) begin
          fail($sformatf("ID %0d beat %0d data or strobe mismatch", a.id, k));
        end
        beats_checked++;
      end
      bursts_checked++;
      case ($urandom_range(
          29
      ))
        0: m.resp = RESP_SLVERR;
        1: m.resp = RESP_DECERR;
        default: m.resp = RESP_OKAY;
      endcase
      m.ready_at = cycle + $urandom_range(120, 2);
      mem_b[a.id].push_back(m);
    end
  endtask

  // Handshakes are taken half a cycle before the edge that completes them,
  // where inputs and outputs are both settled.
  task automatic sample ();
    int unsigned total;
    int unsigned r;
    int unsigned oldest;
    burst_t b;
    bus_aw_t a;
    logic was_held;

    aw_taken = aw_valid & aw_ready;
    w_taken  = w_valid & w_ready;
    b_taken  = bvalid && bready;
    if (in_reset) begin
      // the first edge with reset low is the one that applies it
      aw_held = 1'b0;
      if (reset_edges != 0 && (awvalid || wvalid || bready || b_valid != '0 || aw_ready != '0
                               || w_ready != '0)) begin
        fail("valid or ready output high in reset");
      end
      reset_edges++;
      return;
    end

    total = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      total += engine_outstanding[k];
    end
    if (!$onehot0(aw_ready) || !$onehot0(w_ready)) begin
      fail($sformatf("aw_ready %b or w_ready %b not one-hot", aw_ready, w_ready));
    end
    if ((aw_ready & ~aw_valid) != '0) begin
      fail("AW ready without request");
    end
    if ((aw_ready & ~1) != '0 && aw_valid[0] && engine_outstanding[0] < PER_ID_MAX
        && total < MAX_WR_OUTSTANDING) begin
      fail("lane granted over the completion writer");
    end
    for (int k = 0; k < NUM_REQ; k++) begin
      if (idle[k] != (engine_outstanding[k] == 0)) begin
        fail($sformatf("idle[%0d] %0b with %0d outstanding", k, idle[k], engine_outstanding[k]));
      end
      if (w_ready[k] && !w_valid[k]) begin
        fail($sformatf("W pulled from requester %0d with no beat", k));
      end
    end

    // busy vector, before this edge's updates
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (job_wr_busy[j] != (job_count[j] != 0)) begin
        fail($sformatf("job %0d busy %0b with %0d bursts", j, job_wr_busy[j], job_count[j]));
      end
    end
    busy_checks++;

    // responses routed back, each with the beat index of its own burst
    if (!$onehot0(b_valid)) begin
      fail($sformatf("b_valid %b not one-hot", b_valid));
    end
    oldest = '1;
    for (int k = 0; k < NUM_REQ; k++) begin
      if (accepted[k].size() != 0 && accepted[k][0].order < oldest) begin
        oldest = accepted[k][0].order;
      end
    end
    for (int k = 0; k < NUM_REQ; k++) begin
      if (b_valid[k]) begin
        if (accepted[k].size() == 0 || resp_sent[k].size() == 0) begin
          fail($sformatf("response for requester %0d with nothing outstanding", k));
        end else begin
          b = accepted[k].pop_front();
          if (b_job != b.job) begin
            fail($sformatf("requester %0d response job %0d, expected %0d", k, b_job, b.job));
          end
          if (b_resp != resp_sent[k][0]) begin
            fail($sformatf("requester %0d resp %0d, expected %0d", k, b_resp, resp_sent[k][0]));
          end
          if (b_beat_idx != b.beat_idx) begin
            fail($sformatf(
                 "requester %0d response beat index %0d, expected %0d", k, b_beat_idx, b.beat_idx));
          end
          if (b.order != oldest) begin
            overtakes++;
          end
          if (b_resp != RESP_OKAY && b.beat_idx != '0) begin
            error_indices++;
          end
          void'(resp_sent[k].pop_front());
          engine_outstanding[k]--;
          if (k != REQ_CTL) begin
            job_count[b.job]--;
          end
        end
      end
    end

    // requests taken
    for (int k = 0; k < NUM_REQ; k++) begin
      if (aw_taken[k]) begin
        b = offer[k];
        b.order = aw_order;
        aw_order++;
        accepted[k].push_back(b);
        not_on_bus[k].push_back(b);
        for (int i = 0; i < b.beats; i++) begin
          w_stream[k].push_back(b.data[i]);
        end
        engine_outstanding[k]++;
        if (k != REQ_CTL) begin
          job_count[b.job]++;
        end
        grants[k]++;
        gap[k] = $urandom_range(99) < request_rate ? 0 : $urandom_range(12);
      end else if (gap[k] != 0) begin
        gap[k]--;
      end
      if (w_taken[k]) begin
        if (w_stream[k].size() == 0) begin
          fail("W beat taken from an empty stream");
        end else begin
          void'(w_stream[k].pop_front());
        end
      end
    end
    total = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      total += engine_outstanding[k];
      if (engine_outstanding[k] > PER_ID_MAX) begin
        fail($sformatf("requester %0d has %0d writes granted", k, engine_outstanding[k]));
      end
      max_per_id = (engine_outstanding[k] > max_per_id) ? engine_outstanding[k] : max_per_id;
    end
    if (total > MAX_WR_OUTSTANDING) begin
      fail($sformatf("%0d writes granted", total));
    end
    max_total = (total > max_total) ? total : max_total;

    // AW fields held while the memory stalls, address space included
    if (aw_held && (!awvalid || aw_held_fields != {awid, awaddr, awlen, awprot, awmmussidv,
                                                   awmmussid})) begin
      fail("AW request changed while stalled");
    end
    was_held = aw_held;
    aw_held = awvalid && !awready;
    aw_held_fields = {awid, awaddr, awlen, awprot, awmmussidv, awmmussid};
    if (awvalid && !awmmussidv && awmmussid != '0) begin
      fail("AW substream ID without its valid");
    end

    // AW into the memory
    if (awvalid && awready) begin
      r = 32'(awid);
      if (r >= NUM_REQ || not_on_bus[r].size() == 0) begin
        fail($sformatf("AW with unexpected ID %0d", awid));
      end else begin
        b = not_on_bus[r].pop_front();
        if (awaddr != b.addr || 32'(awlen) + 1 != b.beats) begin
          fail($sformatf(
               "AW %0d addr %h len %0d, expected %h %0d", r, awaddr, awlen, b.addr, b.beats - 1));
        end
        if (awsize != 3'd5 || awburst != 2'b01 || awlock || awcache != 4'b0011
            || awprot != {2'b01, b.pasid.priv} || awqos != 4'd0) begin
          fail("AW attributes");
        end
        if (awmmussidv != b.pasid.valid || awmmussid != b.pasid.pasid) begin
          fail($sformatf(
               "AW %0d substream %0b %h, expected %0b %h",
               r,
               awmmussidv,
               awmmussid,
               b.pasid.valid,
               b.pasid.pasid
               ));
        end
        pasid_kinds[{b.pasid.valid, b.pasid.priv}]++;
        if (was_held && awmmussidv) begin
          held_tagged++;
        end
        a.id = r;
        a.burst = b;
        bus_aw_q.push_back(a);
      end
      aw_streak++;
      max_aw_streak = (aw_streak > max_aw_streak) ? aw_streak : max_aw_streak;
    end else begin
      aw_streak = 0;
    end

    // W into the memory
    if (wvalid && wready) begin
      w_streak++;
      max_w_streak = (w_streak > max_w_streak) ? w_streak : max_w_streak;
      bus_w_beats.push_back('{data: wdata, strb: wstrb, last: wlast});
      if (wlast) begin
        bus_w_bursts.push_back(bus_w_beats);
        bus_w_beats.delete();
      end else if (bus_w_beats.size() > MAX_BURST_BEATS) begin
        fail("W burst longer than eight beats");
        bus_w_beats.delete();
      end
    end else begin
      w_streak = 0;
    end
    pair_bursts();

    // B out of the memory
    if (bvalid && bready) begin
      r = 32'(bid);
      resp_sent[r].push_back(axi_resp_e'(bresp));
      error_resps[bresp]++;
      void'(mem_b[r].pop_front());
    end
  endtask

  task automatic drive();
    int unsigned candidates[$];
    int unsigned pick;

    for (int k = 0; k < NUM_REQ; k++) begin
      if (in_reset) begin
        aw_valid[k] = 1'b0;
      end else if (!aw_valid[k] || aw_taken[k]) begin
        aw_valid[k] = 1'b0;
        if (gap[k] == 0) begin
          offer[k] = new_burst(k);
          aw_valid[k] = 1'b1;
          aw[k].job = offer[k].job;
          aw[k].pasid = offer[k].pasid;
          aw[k].beat_idx = offer[k].beat_idx;
          aw[k].addr = offer[k].addr;
          aw[k].beats_m1 = BURST_BEATS_W'(offer[k].beats - 1);
        end
      end
      w_valid[k] = !in_reset && w_stream[k].size() != 0;
      if (w_valid[k]) begin
        w[k] = w_stream[k][0];
      end
    end

    awready = !in_reset && ($urandom_range(99) < awready_rate);
    wready = !in_reset && ($urandom_range(99) < wready_rate) &&
        (!w_after_aw || bus_aw_q.size() > bus_w_bursts.size());

    if (!bvalid || b_taken) begin
      bvalid = 1'b0;
      candidates.delete();
      for (int k = 0; k < NUM_REQ; k++) begin
        if (mem_b[k].size() != 0 && mem_b[k][0].ready_at <= cycle) begin
          candidates.push_back(k);
        end
      end
      if (!in_reset && candidates.size() != 0 && $urandom_range(99) < bvalid_rate) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        bvalid = 1'b1;
        bid = AXI_ID_W'(pick);
        bresp = mem_b[pick][0].resp;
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
    bursts_checked = 0;
    beats_checked = 0;
    busy_checks = 0;
    w_streak = 0;
    max_w_streak = 0;
    aw_streak = 0;
    max_aw_streak = 0;
    w_after_aw = 1'b0;
    for (int k = 0; k < 4; k++) begin
      error_resps[k] = 0;
      pasid_kinds[k] = 0;
    end
    aw_held = 1'b0;
    held_tagged = 0;
    aw_order = 0;
    overtakes = 0;
    error_indices = 0;
    for (int k = 0; k < NUM_REQ; k++) begin
      grants[k] = 0;
      aw[k] = '0;
      w[k] = '0;
    end
    clear_models();
    aw_valid = '0;
    w_valid = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    aw_taken = '0;
    w_taken = '0;
    b_taken = 1'b0;
    request_rate = 80;
    awready_rate = 70;
    wready_rate = 70;
    bvalid_rate = 80;
    max_beats = MAX_BURST_BEATS;
    in_reset = 1'b1;
    reset_edges = 0;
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

      // traffic phases, some of short bursts, and a quiet one so every
      // requester goes idle
      if (cycle % 2000 == 0) begin
        request_rate = $urandom_range(100, 20);
        awready_rate = $urandom_range(100, 30);
        wready_rate = $urandom_range(100, 30);
        bvalid_rate = $urandom_range(100, 40);
        max_beats = ($urandom_range(2) == 0) ? 1 : MAX_BURST_BEATS;
        w_after_aw = ($urandom_range(1) == 0);
        if (cycle % 8000 == 0) begin
          awready_rate = 100;
          wready_rate = 100;
          request_rate = 100;
          max_beats = 1;
        end
      end
      if (cycle % 5000 >= 4600) begin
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
        bvalid = 1'b0;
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
    $display("bursts %0d, beats %0d, slverr %0d, decerr %0d, peak %0d per ID, %0d total",
             bursts_checked, beats_checked, error_resps[RESP_SLVERR], error_resps[RESP_DECERR],
             max_per_id, max_total);
    $display("longest runs: %0d W beats, %0d AW; busy checked %0d cycles", max_w_streak,
             max_aw_streak, busy_checks);
    $display("AW by substream valid and priv: %0d %0d %0d %0d, %0d tagged after a stall",
             pasid_kinds[0], pasid_kinds[1], pasid_kinds[2], pasid_kinds[3], held_tagged);
    $display(
        "responses ahead of an older burst of another ID %0d, error responses with a beat index %0d",
        overtakes, error_indices);
    if (pasid_kinds[0] == 0 || pasid_kinds[1] == 0 || pasid_kinds[2] == 0
        || pasid_kinds[3] == 0 || held_tagged == 0 || overtakes == 0 || error_indices == 0) begin
      fail(
          "stimulus missed an address space kind, a stalled tagged request or reordered responses");
    end
    if (max_total != MAX_WR_OUTSTANDING || max_per_id != PER_ID_MAX || max_w_streak < 64
        || max_aw_streak < 16        || error_resps[RESP_SLVERR] == 0 || error_resps[RESP_DECERR] == 0) begin
      fail("stimulus missed a limit, an error response or a full-rate run");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED tmc_axi_wr_tb, %0d errors", errors);
    end
    $display("TEST PASSED tmc_axi_wr_tb, %0d bursts", bursts_checked);
    $finish;
  end

endmodule
