module tmc_axi_wr_fv
  import tmc_pkg::*;
#(
    parameter int unsigned ADDR_BITS = ADDR_W,
    parameter int unsigned DATA_BITS = DATA_W,
    parameter int unsigned SSID_BITS = PASID_W,
    parameter int unsigned INDEX_BITS = BEAT_IDX_W
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic     [ NUM_REQ-1:0]           i_aw_valid,
    input wr_req_t  [ NUM_REQ-1:0]           i_aw,
    input logic     [ NUM_REQ-1:0]           i_w_valid,
    input logic     [ NUM_REQ-1:0][DATA_BITS-1:0] i_w_data,
    input logic     [ NUM_REQ-1:0]           i_w_last,
    input logic                              i_axi_awready,
    input logic                              i_axi_wready,
    input logic                              i_axi_bvalid,
    input logic     [AXI_ID_W-1:0]           i_axi_bid,
    input logic     [         1:0]           i_axi_bresp,
    input logic     [AXI_ID_W-1:0]           i_pick_req,
    input job_id_t                           i_pick_job,
    input logic                              i_pick
);

  localparam int unsigned PER_REQ_MAX = 8;
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned BEAT_SEQ_W = 9;

  wr_req_t   [NUM_REQ-1:0] aw_narrow;
  wr_req_t                 aw_unpacked [NUM_REQ];
  wr_beat_t                w_unpacked  [NUM_REQ];
  logic      [NUM_REQ-1:0] aw_ready;
  logic      [NUM_REQ-1:0] w_ready;
  logic      [NUM_REQ-1:0] b_valid;
  job_id_t                 b_job;
  axi_resp_e               b_resp;
  logic   [BEAT_IDX_W-1:0] b_beat_idx;
  logic     [NUM_JOBS-1:0] job_wr_busy;
  logic      [NUM_REQ-1:0] idle;
  logic                    awvalid;
  logic     [AXI_ID_W-1:0] awid;
  logic     [  ADDR_W-1:0] awaddr;
  logic     [         7:0] awlen;
  logic     [         2:0] awsize;
  logic     [         1:0] awburst;
  logic                    awlock;
  logic     [         3:0] awcache;
  logic     [         2:0] awprot;
  logic     [         3:0] awqos;
  logic                    awmmussidv;
  logic     [ PASID_W-1:0] awmmussid;
  logic                    wvalid;
  logic     [  DATA_W-1:0] wdata;
  logic     [  STRB_W-1:0] wstrb;
  logic                    wlast;
  logic                    bready;

  // Proofs run with narrow addresses and data, zero-extended here, to keep
  // the model small. The engine only moves these bits, so no case is lost.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      aw_narrow[r] = i_aw[r];
      aw_narrow[r].addr = ADDR_W'(i_aw[r].addr[ADDR_BITS-1:0]);
      aw_narrow[r].pasid.pasid = PASID_W'(i_aw[r].pasid.pasid[SSID_BITS-1:0]);
      aw_narrow[r].beat_idx = BEAT_IDX_W'(i_aw[r].beat_idx[INDEX_BITS-1:0]);
      aw_unpacked[r] = aw_narrow[r];
      w_unpacked[r].data = DATA_W'(i_w_data[r]);
      w_unpacked[r].strb = '1;
      w_unpacked[r].last = i_w_last[r];
    end
  end

  tmc_axi_wr u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aw_valid   (i_aw_valid),
      .i_aw         (aw_unpacked),
      .o_aw_ready   (aw_ready),
      .i_w_valid    (i_w_valid),
      .i_w          (w_unpacked),
      .o_w_ready    (w_ready),
      .o_b_valid    (b_valid),
      .o_b_job      (b_job),
      .o_b_resp     (b_resp),
      .o_b_beat_idx (b_beat_idx),
      .o_job_wr_busy(job_wr_busy),
      .o_idle       (idle),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awlock (awlock),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awqos  (awqos),
      .o_axi_awmmussidv(awmmussidv),
      .o_axi_awmmussid(awmmussid),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp)
  );

  // handshakes
  logic [NUM_REQ-1:0] grant;
  logic [NUM_REQ-1:0] w_take;
  logic               aw_take;
  logic               bus_w_take;
  logic               b_take;

  assign grant = i_aw_valid & aw_ready;
  assign w_take = i_w_valid & w_ready;
  assign aw_take = awvalid && i_axi_awready;
  assign bus_w_take = wvalid && i_axi_wready;
  assign b_take = i_axi_bvalid && bready;

  // bursts open on the bus per ID, and per requester from grant to its B
  logic [NUM_REQ-1:0][OPEN_W-1:0] bus_open_r;
  logic [NUM_REQ-1:0][OPEN_W-1:0] req_open_r;
  logic [OPEN_W-1:0]              bus_open_bid;
  logic [      31:0]              open_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bus_open_r[r] <= '0;
        req_open_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bus_open_r[r] <= bus_open_r[r] + OPEN_W'(aw_take && awid == AXI_ID_W'(r))
            - OPEN_W'(b_take && i_axi_bid == AXI_ID_W'(r));
        req_open_r[r] <= req_open_r[r] + OPEN_W'(grant[r]) - OPEN_W'(b_valid[r]);
      end
    end
  end

  always_comb begin
    bus_open_bid = '0;
    open_total   = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (i_axi_bid == AXI_ID_W'(r)) begin
        bus_open_bid = bus_open_r[r];
      end
      open_total += 32'(req_open_r[r]);
    end
  end

  // one followed burst of one requester, for the B charge
  logic [AXI_ID_W-1:0] pick_req_r;
  logic [   SEQ_W-1:0] grant_seq_r;
  logic [   SEQ_W-1:0] b_seq_r;
  logic                tracked_r;
  logic [   SEQ_W-1:0] tracked_seq_r;
  wr_req_t             tracked_req_r;
  logic                tracked_b;

  assign tracked_b = tracked_r && b_valid[pick_req_r] && (b_seq_r == tracked_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_req_r  <= i_pick_req;
      grant_seq_r <= '0;
      b_seq_r     <= '0;
      tracked_r   <= 1'b0;
    end else begin
      grant_seq_r <= grant_seq_r + SEQ_W'(grant[pick_req_r]);
      b_seq_r     <= b_seq_r + SEQ_W'(b_valid[pick_req_r]);
      if (grant[pick_req_r] && i_pick && !tracked_r) begin
        tracked_r     <= 1'b1;
        tracked_seq_r <= grant_seq_r;
        tracked_req_r <= aw_narrow[pick_req_r];
      end else if (tracked_b) begin
        tracked_r <= 1'b0;
      end
    end
  end

  // W beats in AW order: beats are numbered from reset, a burst takes the
  // numbers after those of every burst granted before it
  logic [BEAT_SEQ_W-1:0] beats_granted_r;
  logic [BEAT_SEQ_W-1:0] req_beats_r;
  logic [BEAT_SEQ_W-1:0] bus_beats_r;
  logic                  w_tracked_r;
  logic [  NUM_REQ-1:0]  w_tracked_req_r;
  logic [BEAT_SEQ_W-1:0] w_first_r;
  logic [BEAT_SEQ_W-1:0] w_final_r;
  wr_req_t               granted_aw;
  logic                  req_beat_in_burst;
  logic                  bus_beat_in_burst;

  always_comb begin
    granted_aw = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (grant[r]) begin
        granted_aw = aw_narrow[r];
      end
    end
  end

  assign req_beat_in_burst = w_tracked_r && (req_beats_r - w_first_r) <= (w_final_r - w_first_r);
  assign bus_beat_in_burst = w_tracked_r && (bus_beats_r - w_first_r) <= (w_final_r - w_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_granted_r <= '0;
      req_beats_r     <= '0;
      bus_beats_r     <= '0;
      w_tracked_r     <= 1'b0;
    end else begin
      if (grant != '0) begin
        beats_granted_r <= beats_granted_r + BEAT_SEQ_W'(granted_aw.beats_m1) + 1'b1;
      end
      req_beats_r <= req_beats_r + BEAT_SEQ_W'(w_take != '0);
      bus_beats_r <= bus_beats_r + BEAT_SEQ_W'(bus_w_take);
      if (grant != '0 && i_pick && !w_tracked_r) begin
        w_tracked_r     <= 1'b1;
        w_tracked_req_r <= grant;
        w_first_r       <= beats_granted_r;
        w_final_r       <= beats_granted_r + BEAT_SEQ_W'(granted_aw.beats_m1);
      end else if (bus_w_take && bus_beats_r == w_final_r) begin
        w_tracked_r <= 1'b0;
      end
    end
  end

  // write-busy count of one job, charged by the engine's own B job
  job_id_t           pick_job_r;
  logic [OPEN_W-1:0] job_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_job_r <= i_pick_job;
      job_open_r <= '0;
    end else begin
      job_open_r <= job_open_r
          + OPEN_W'(grant[NUM_REQ-1:REQ_CLANE0] != '0 && granted_aw.job == pick_job_r)
          - OPEN_W'(b_valid[NUM_REQ-1:REQ_CLANE0] != '0 && b_job == pick_job_r);
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // requesters keep the W contract, the subordinate answers only open bursts
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assume (32'(i_pick_req) < NUM_REQ);
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      if (u_dut.w_select[r]) begin
        assume (i_w_valid[r]);
      end
    end
    if (i_axi_bvalid) begin
      assume (32'(i_axi_bid) < NUM_REQ && bus_open_bid != '0);
    end
  end

  a_b_job :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_b || b_job == tracked_req_r.job);

  a_b_beat_idx :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_b || b_beat_idx == tracked_req_r.beat_idx);

  a_b_single :
  assert property (@(posedge i_clk) !i_rst_n || (b_valid & (b_valid - 1'b1)) == '0);

  a_aw_id_range :
  assert property (@(posedge i_clk) !i_rst_n || !awvalid || 32'(awid) < NUM_REQ);

  a_w_requester :
  assert property (@(posedge i_clk)
    !i_rst_n || !req_beat_in_burst || w_take == '0 || w_take == w_tracked_req_r);

  a_w_last :
  assert property (@(posedge i_clk)
    !i_rst_n || !bus_beat_in_burst || !bus_w_take || wlast == (bus_beats_r == w_final_r));

  a_busy :
  assert property (@(posedge i_clk)
    !i_rst_n || job_wr_busy[pick_job_r] == (job_open_r != '0));

  a_open_total :
  assert property (@(posedge i_clk) !i_rst_n || open_total <= MAX_WR_OUTSTANDING);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_open
    a_open_per_req :
    assert property (@(posedge i_clk) !i_rst_n || 32'(req_open_r[r]) <= PER_REQ_MAX);
  end

  // Induction lemmas. They tie the counters above to the engine's own state,
  // so that k-induction needs no deep unrolling. Proved with the rest.
  localparam int unsigned AW_BITS = AXI_ID_W + $bits(pasid_t) + ADDR_W + BURST_BEATS_W;
  localparam int unsigned TAG_PTR_W = $clog2(PER_REQ_MAX);

  logic [NUM_REQ-1:0][OPEN_W-1:0]    slice_held;
  logic [NUM_REQ-1:0]                b_held;
  logic [31:0]                       tag_total;
  logic [NUM_REQ-1:0][TAG_PTR_W-1:0] rd_ptr_of;
  logic [NUM_REQ-1:0][JOB_W+BEAT_IDX_W-1:0] slot_of;
  logic [NUM_REQ-1:0][OPEN_W-1:0]    job_slots_of;
  logic [SEQ_W-1:0]                  ahead_of_b;
  logic [TAG_PTR_W-1:0]              pick_slot_idx;
  logic [OPEN_W-1:0]                 job_slots;
  logic [OPEN_W-1:0]                 job_busy_count;

  assign job_busy_count = OPEN_W'(u_dut.busy_count_r[pick_job_r]);

  always_comb begin
    tag_total = 0;
    job_slots = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      slice_held[r] = OPEN_W'(u_dut.u_aw_slice.out_valid_r
                              && u_dut.u_aw_slice.out_data_r[AW_BITS-1-:AXI_ID_W] == AXI_ID_W'(r))
          + OPEN_W'(u_dut.u_aw_slice.skid_valid_r
                    && u_dut.u_aw_slice.skid_data_r[AW_BITS-1-:AXI_ID_W] == AXI_ID_W'(r));
      b_held[r] = u_dut.b_valid_r && u_dut.b_id_r == AXI_ID_W'(r);
      tag_total += 32'(u_dut.tag_count[r]);
      if (r >= REQ_CLANE0) begin
        job_slots += job_slots_of[r];
      end
    end
  end

  assign ahead_of_b = tracked_seq_r - b_seq_r;
  assign pick_slot_idx = rd_ptr_of[pick_req_r] + TAG_PTR_W'(ahead_of_b);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_slots
    logic [PER_REQ_MAX-1:0] hit;

    assign rd_ptr_of[r] = u_dut.g_tags[r].u_tags.rd_ptr_r;
    assign slot_of[r]   = u_dut.g_tags[r].u_tags.slots_r[pick_slot_idx];

    for (genvar i = 0; i < PER_REQ_MAX; i++) begin : g_slot
      assign hit[i] = (TAG_PTR_W'(i) - rd_ptr_of[r] < TAG_PTR_W'(u_dut.g_tags[r].u_tags.count_r)
                       || u_dut.g_tags[r].u_tags.count_r == 4'(PER_REQ_MAX))
          && u_dut.g_tags[r].u_tags.slots_r[i][BEAT_IDX_W+:JOB_W] == pick_job_r;
    end

    always_comb begin
      job_slots_of[r] = '0;
      for (int i = 0; i < PER_REQ_MAX; i++) begin
        job_slots_of[r] += OPEN_W'(hit[i]);
      end
    end
  end

  l_total :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_dut.total_r) == tag_total);

  l_total_cap :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_dut.total_r) <= MAX_WR_OUTSTANDING);

  l_slice :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_dut.u_aw_slice.skid_valid_r || u_dut.u_aw_slice.out_valid_r);

  l_slice_id :
  assert property (@(posedge i_clk)
    !i_rst_n || ((!u_dut.u_aw_slice.out_valid_r
                  || 32'(u_dut.u_aw_slice.out_data_r[AW_BITS-1-:AXI_ID_W]) < NUM_REQ)
                 && (!u_dut.u_aw_slice.skid_valid_r
                     || 32'(u_dut.u_aw_slice.skid_data_r[AW_BITS-1-:AXI_ID_W]) < NUM_REQ)));

  l_b_id :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.b_valid_r || 32'(u_dut.b_id_r) < NUM_REQ);

  l_pick_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(pick_req_r) < NUM_REQ);

  l_pick_open :
  assert property (@(posedge i_clk)
    !i_rst_n || grant_seq_r - b_seq_r == SEQ_W'(req_open_r[pick_req_r]));

  l_tracked_open :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r || ahead_of_b < SEQ_W'(req_open_r[pick_req_r]));

  l_tracked_tag :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r
    || slot_of[pick_req_r] == {tracked_req_r.job, tracked_req_r.beat_idx});

  l_busy :
  assert property (@(posedge i_clk)
    !i_rst_n || job_busy_count == job_open_r
    && job_open_r == job_slots);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_lemma
    l_tags :
    assert property (@(posedge i_clk) !i_rst_n || 32'(req_open_r[r]) == 32'(u_dut.tag_count[r]));

    l_flow :
    assert property (@(posedge i_clk)
      !i_rst_n || req_open_r[r] == slice_held[r] + bus_open_r[r] + OPEN_W'(b_held[r]));

    l_bus_open :
    assert property (@(posedge i_clk) !i_rst_n || 32'(bus_open_r[r]) <= PER_REQ_MAX);

    l_fifo :
    assert property (@(posedge i_clk)
      !i_rst_n || 32'(u_dut.g_tags[r].u_tags.count_r) <= PER_REQ_MAX);

    l_fifo_ptr :
    assert property (@(posedge i_clk)
      !i_rst_n || u_dut.g_tags[r].u_tags.wr_ptr_r - u_dut.g_tags[r].u_tags.rd_ptr_r
                  == 3'(u_dut.g_tags[r].u_tags.count_r));
  end

  c_tracked_b :
  cover property (@(posedge i_clk) i_rst_n && tracked_b && tracked_seq_r == 1);

  c_w_last :
  cover property (@(posedge i_clk)
    i_rst_n && bus_w_take && bus_beat_in_burst && wlast && w_final_r != w_first_r);
`else
  a_b_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_b |-> b_job == tracked_req_r.job);

  a_b_beat_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_b |-> b_beat_idx == tracked_req_r.beat_idx);

  a_b_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(b_valid));

  a_aw_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> 32'(awid) < NUM_REQ);

  a_w_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_beat_in_burst && w_take != '0 |-> w_take == w_tracked_req_r);

  a_w_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bus_beat_in_burst && bus_w_take |-> wlast == (bus_beats_r == w_final_r));

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_wr_busy[pick_job_r] == (job_open_r != '0));

  a_open_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_total <= MAX_WR_OUTSTANDING);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_open
    a_open_per_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(req_open_r[r]) <= PER_REQ_MAX);
  end
`endif

endmodule
