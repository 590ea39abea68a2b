module tmc_rd_burst_fv
  import tmc_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic    [ NUM_REQ-1:0] i_req_valid,
    input rd_req_t [ NUM_REQ-1:0] i_req,
    input logic                   i_axi_arready,
    input logic                   i_axi_rvalid,
    input logic    [AXI_ID_W-1:0] i_axi_rid,
    input logic    [  DATA_W-1:0] i_axi_rdata,
    input logic    [         1:0] i_axi_rresp,
    input logic                   i_axi_rlast,
    input logic    [AXI_ID_W-1:0] i_pick_req,
    input logic                   i_pick
);

  localparam int unsigned SEQ_W = 6;
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned MEM_DEPTH = 8;
  localparam int unsigned MEM_PTR_W = $clog2(MEM_DEPTH);
  localparam int unsigned DELAY = 3;

  logic                     arvalid;
  logic     [ AXI_ID_W-1:0] arid;
  logic     [AXI_LEN_W-1:0] arlen;
  logic     [          2:0] arprot;
  logic                     armmussidv;
  logic     [  PASID_W-1:0] armmussid;
  logic                     rready;

  // requester ports: request taken, and beat delivered
  logic     [  NUM_REQ-1:0] port_take;
  rd_req_t  [  NUM_REQ-1:0] port_req;
  logic     [  NUM_REQ-1:0] port_beat_valid;
  rd_beat_t [  NUM_REQ-1:0] port_beat;

  // The top runs with every unit but the read engine cut away by the proof
  // script, so that the lanes' border registers and the beat register of the
  // decompression lanes are part of the path. The simulator cannot cut units,
  // so the simulation twin drives the read engine alone.
`ifdef FORMAL
  tmc_top u_top (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (1'b0),
      .i_penable       (1'b0),
      .i_pwrite        (1'b0),
      .i_paddr         ('0),
      .i_pwdata        ('0),
      .i_pstrb         ('0),
      .i_pprot         ('0),
      .o_prdata        (),
      .o_pready        (),
      .o_pslverr       (),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (),
      .o_axi_arburst   (),
      .o_axi_arlock    (),
      .o_axi_arcache   (),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (),
      .o_axi_armmussidv(armmussidv),
      .o_axi_armmussid (armmussid),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .o_axi_awvalid   (),
      .i_axi_awready   (1'b0),
      .o_axi_awid      (),
      .o_axi_awaddr    (),
      .o_axi_awlen     (),
      .o_axi_awsize    (),
      .o_axi_awburst   (),
      .o_axi_awlock    (),
      .o_axi_awcache   (),
      .o_axi_awprot    (),
      .o_axi_awqos     (),
      .o_axi_awmmussidv(),
      .o_axi_awmmussid (),
      .o_axi_wvalid    (),
      .i_axi_wready    (1'b0),
      .o_axi_wdata     (),
      .o_axi_wstrb     (),
      .o_axi_wlast     (),
      .i_axi_bvalid    (1'b0),
      .o_axi_bready    (),
      .i_axi_bid       ('0),
      .i_axi_bresp     ('0),
      .o_irq           (),
      .o_irq_err       ()
  );

  // fetcher on the engine itself, lanes at their own side of the borders
  always_comb begin
    port_take[REQ_CTL] = u_top.rd_req_valid[REQ_CTL] && u_top.rd_req_ready[REQ_CTL];
    port_req[REQ_CTL]  = u_top.rd_req[REQ_CTL];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      port_take[REQ_CLANE0+lane] = u_top.lane_ar_valid[lane] && u_top.lane_ar_ready[lane];
      port_req[REQ_CLANE0+lane]  = u_top.lane_ar[lane];
    end
    for (int r = 0; r < REQ_DLANE0; r++) begin
      port_beat_valid[r] = u_top.rd_beat_valid[r];
      port_beat[r] = u_top.rd_beat;
    end
    for (int lane = 0; lane < NUM_DLANES; lane++) begin
      port_beat_valid[REQ_DLANE0+lane] = !u_top.dlane_beat_valid_n_r[lane];
      port_beat[REQ_DLANE0+lane] = u_top.dlane_beat_r;
    end
  end
`else
  rd_req_t                req_unpacked[NUM_REQ];
  logic     [NUM_REQ-1:0] req_ready;
  logic     [NUM_REQ-1:0] beat_valid;
  rd_beat_t               beat;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      req_unpacked[r] = i_req[r];
    end
  end

  tmc_axi_rd u_axi_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .i_req           (req_unpacked),
      .o_req_ready     (req_ready),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .o_idle          (),
      .o_axi_arvalid   (arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (arid),
      .o_axi_araddr    (),
      .o_axi_arlen     (arlen),
      .o_axi_arsize    (),
      .o_axi_arburst   (),
      .o_axi_arlock    (),
      .o_axi_arcache   (),
      .o_axi_arprot    (arprot),
      .o_axi_arqos     (),
      .o_axi_armmussidv(armmussidv),
      .o_axi_armmussid (armmussid),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast)
  );

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      port_take[r] = i_req_valid[r] && req_ready[r];
      port_req[r] = i_req[r];
      port_beat_valid[r] = beat_valid[r];
      port_beat[r] = beat;
    end
  end
`endif

  // bus handshakes
  logic ar_take;
  logic r_take;

  assign ar_take = arvalid && i_axi_arready;
  assign r_take  = i_axi_rvalid && rready;

  // bursts open on the bus per ID
  logic [NUM_REQ-1:0][OPEN_W-1:0] bus_open_r;
  logic [ OPEN_W-1:0]             bus_open_rid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_open_r <= '0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bus_open_r[r] <= bus_open_r[r] + OPEN_W'(ar_take && arid == AXI_ID_W'(r))
            - OPEN_W'(r_take && i_axi_rlast && i_axi_rid == AXI_ID_W'(r));
      end
    end
  end

  always_comb begin
    bus_open_rid = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (i_axi_rid == AXI_ID_W'(r)) begin
        bus_open_rid = bus_open_r[r];
      end
    end
  end

  // followed requester
  logic     [AXI_ID_W-1:0] pick_req_r;
  logic                    pick_take;
  rd_req_t                 pick_req;
  logic                    pick_beat_valid;
  rd_beat_t                pick_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_req_r <= i_pick_req;
    end
  end

  assign pick_take = port_take[pick_req_r];
  assign pick_req = port_req[pick_req_r];
  assign pick_beat_valid = port_beat_valid[pick_req_r];
  assign pick_beat = port_beat[pick_req_r];

  // Memory side of the followed ID: the length of every accepted AR in
  // order, the bursts finished and the beat index inside the oldest one.
  logic [BURST_BEATS_W-1:0] mem_len_r [MEM_DEPTH];
  logic [        SEQ_W-1:0] ar_seq_r;
  logic [        SEQ_W-1:0] bus_seq_r;
  logic [    AXI_LEN_W-1:0] bus_idx_r;
  logic                     pick_ar;
  logic                     pick_r;
  logic [    AXI_LEN_W-1:0] bus_len;

  assign pick_ar = ar_take && arid == pick_req_r;
  assign pick_r  = r_take && i_axi_rid == pick_req_r;
  assign bus_len = AXI_LEN_W'(mem_len_r[bus_seq_r[MEM_PTR_W-1:0]]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_seq_r  <= '0;
      bus_seq_r <= '0;
      bus_idx_r <= '0;
    end else begin
      ar_seq_r <= ar_seq_r + SEQ_W'(pick_ar);
      if (pick_r && i_axi_rlast) begin
        bus_seq_r <= bus_seq_r + 1'b1;
        bus_idx_r <= '0;
      end else if (pick_r) begin
        bus_idx_r <= bus_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_ar) begin
      mem_len_r[ar_seq_r[MEM_PTR_W-1:0]] <= arlen[BURST_BEATS_W-1:0];
    end
  end

  // requester side: bursts taken and finished, beats of the oldest open one
  logic    [    SEQ_W-1:0] take_seq_r;
  logic    [    SEQ_W-1:0] done_seq_r;
  logic    [AXI_LEN_W-1:0] beat_idx_r;
  logic                    tracked_r;
  logic    [    SEQ_W-1:0] tracked_seq_r;
  rd_req_t                 tracked_req_r;
  logic                    tracked_beat;

  assign tracked_beat = tracked_r && pick_beat_valid && done_seq_r == tracked_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_seq_r <= '0;
      done_seq_r <= '0;
      beat_idx_r <= '0;
      tracked_r  <= 1'b0;
    end else begin
      take_seq_r <= take_seq_r + SEQ_W'(pick_take);
      if (pick_beat_valid && pick_beat.last) begin
        done_seq_r <= done_seq_r + 1'b1;
        beat_idx_r <= '0;
      end else if (pick_beat_valid) begin
        beat_idx_r <= beat_idx_r + 1'b1;
      end
      if (pick_take && i_pick && !tracked_r) begin
        tracked_r     <= 1'b1;
        tracked_seq_r <= take_seq_r;
        tracked_req_r <= pick_req;
      end else if (tracked_beat && pick_beat.last) begin
        tracked_r <= 1'b0;
      end
    end
  end

  // Every bus beat of the followed ID on its way to the port: its burst,
  // index, burst length, last flag and response. The port sees a beat two
  // cycles after the bus, or three behind the decompression lanes' register.
  typedef struct packed {
    logic                 valid;
    logic [SEQ_W-1:0]     seq;
    logic [AXI_LEN_W-1:0] idx;
    logic [AXI_LEN_W-1:0] len;
    logic                 last;
    axi_resp_e            resp;
  } trail_t;

  trail_t [DELAY-1:0] trail_r;
  trail_t             bus_beat;
  logic   [      1:0] port_stage;
  trail_t             port_trail;

  assign bus_beat = '{
          valid: pick_r && i_rst_n,
          seq: bus_seq_r,
          idx: bus_idx_r,
          len: bus_len,
          last: i_axi_rlast,
          resp: axi_resp_e'(i_axi_rresp)
      };

  always_ff @(posedge i_clk) begin
    trail_r <= {trail_r[DELAY-2:0], bus_beat};
    if (!i_rst_n) begin
      for (int k = 0; k < DELAY; k++) begin
        trail_r[k].valid <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  assign port_stage = (32'(pick_req_r) >= REQ_DLANE0) ? 2'd2 : 2'd1;
`else
  assign port_stage = 2'd1;
`endif
  assign port_trail = trail_r[port_stage];

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Memory rules of AXI4. The memory is reset with the engine, and a beat
  // belongs to an accepted AR of its ID that has not had its last beat. On
  // the followed ID every burst returns in AR order with exactly ARLEN+1
  // beats and RLAST on the last one only. Timing, interleaving across IDs,
  // data and responses are free.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assume (32'(i_pick_req) < NUM_REQ);
    end
    if (i_axi_rvalid) begin
      assume (32'(i_axi_rid) < NUM_REQ && bus_open_rid != '0);
    end
    if (i_axi_rvalid && i_axi_rid == pick_req_r) begin
      assume (i_axi_rlast == (bus_idx_r == bus_len));
    end
  end

  a_ar_len :
  assert property (@(posedge i_clk) !i_rst_n || !arvalid || 32'(arlen) < MAX_BURST_BEATS);

  a_beat_open :
  assert property (@(posedge i_clk) !i_rst_n || !pick_beat_valid || take_seq_r != done_seq_r);

  a_beat_last :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_beat || pick_beat.last == (beat_idx_r == AXI_LEN_W'(tracked_req_r.beats_m1)));

  a_beat_job :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_beat || pick_beat.job == tracked_req_r.job);

  a_beat_resp :
  assert property (@(posedge i_clk) !i_rst_n || !pick_beat_valid || pick_beat.resp == port_trail.resp);

  a_ar_pasid :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r || !pick_ar || ar_seq_r != tracked_seq_r
    || (armmussidv == tracked_req_r.pasid.valid && armmussid == tracked_req_r.pasid.pasid
        && arprot == {2'b01, tracked_req_r.pasid.priv}));

  c_long_burst :
  cover property (@(posedge i_clk)
    i_rst_n && tracked_beat && pick_beat.last && tracked_req_r.beats_m1 == 3'd7
    && tracked_seq_r != '0);

  c_dlane_error :
  cover property (@(posedge i_clk)
    i_rst_n && tracked_beat && pick_beat.last && 32'(pick_req_r) >= REQ_DLANE0
    && pick_beat.resp == RESP_SLVERR);

  c_clane_border :
  cover property (@(posedge i_clk)
    i_rst_n && tracked_beat && pick_beat.last && 32'(pick_req_r) == REQ_CLANE0 + 1
    && tracked_seq_r == 6'd2);

  // Induction lemmas, proved with the properties. They place the followed
  // burst in the border register, the AR slice, the memory or the beat
  // pipeline, and tie the harness counters to the engine's own state.
  localparam int unsigned AR_BITS = AXI_ID_W + $bits(pasid_t) + ADDR_W + BURST_BEATS_W;
  localparam int unsigned TAG_PTR_W = $clog2(MAX_BURST_BEATS);

  logic    [  NUM_REQ-1:0]                border_valid;
  rd_req_t [  NUM_REQ-1:0]                border_req;
  logic    [  NUM_REQ-1:0][   OPEN_W-1:0] tag_count_of;
  logic    [  NUM_REQ-1:0][TAG_PTR_W-1:0] tag_rd_of;
  logic    [  NUM_REQ-1:0][TAG_PTR_W-1:0] tag_wr_of;
  job_id_t [  NUM_REQ-1:0]                tag_slot_of;
  logic    [TAG_PTR_W-1:0]                tag_slot_idx;

  assign border_valid[REQ_CTL] = 1'b0;
  assign border_req[REQ_CTL]   = '0;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_border_of
    assign border_valid[REQ_CLANE0+lane] = u_top.g_rd_border[lane].ar_valid_r;
    assign border_req[REQ_CLANE0+lane]   = u_top.g_rd_border[lane].ar_r;
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_tags_of
    assign tag_count_of[r] = OPEN_W'(u_top.u_axi_rd.g_tags[r].u_tags.count_r);
    assign tag_rd_of[r]    = u_top.u_axi_rd.g_tags[r].u_tags.rd_ptr_r;
    assign tag_wr_of[r]    = u_top.u_axi_rd.g_tags[r].u_tags.wr_ptr_r;
    assign tag_slot_of[r]  = u_top.u_axi_rd.g_tags[r].u_tags.slots_r[tag_slot_idx];
  end

  // beat pipeline of the followed ID
  logic      [DELAY-1:0] stage_valid;
  logic      [DELAY-1:0] stage_last;
  axi_resp_e [DELAY-1:0] stage_resp;

  always_comb begin
    stage_valid[0] = u_top.u_axi_rd.r_valid_r && u_top.u_axi_rd.r_id_r == pick_req_r;
    stage_last[0]  = u_top.u_axi_rd.r_last_r;
    stage_resp[0]  = u_top.u_axi_rd.r_resp_r;
    stage_valid[1] = u_top.u_axi_rd.beat_valid_r[pick_req_r];
    stage_last[1]  = u_top.u_axi_rd.beat_r.last;
    stage_resp[1]  = u_top.u_axi_rd.beat_r.resp;
    stage_valid[2] = pick_beat_valid;
    stage_last[2]  = pick_beat.last;
    stage_resp[2]  = pick_beat.resp;
  end

  // followed requester's border, slice entries and tags
  logic                  pick_border;
  rd_req_t               pick_border_req;
  logic                  out_is_pick;
  logic                  skid_is_pick;
  logic    [ OPEN_W-1:0] pick_slice_held;
  logic    [AR_BITS-1:0] pick_slice_entry;
  logic    [ OPEN_W-1:0] pick_bus_open;
  logic    [ OPEN_W-1:0] pick_tag_count;
  logic                  stage0_last;
  logic    [  SEQ_W-1:0] pre_ar;
  logic    [  SEQ_W-1:0] on_bus;
  logic    [  SEQ_W-1:0] in_tags;

  assign pick_border = border_valid[pick_req_r];
  assign pick_border_req = border_req[pick_req_r];
  assign out_is_pick = u_top.u_axi_rd.u_ar_slice.out_valid_r
      && u_top.u_axi_rd.u_ar_slice.out_data_r[AR_BITS-1-:AXI_ID_W] == pick_req_r;
  assign skid_is_pick = u_top.u_axi_rd.u_ar_slice.skid_valid_r
      && u_top.u_axi_rd.u_ar_slice.skid_data_r[AR_BITS-1-:AXI_ID_W] == pick_req_r;
  assign pick_slice_held = OPEN_W'(out_is_pick) + OPEN_W'(skid_is_pick);
  assign pre_ar = tracked_seq_r - ar_seq_r;
  assign pick_slice_entry = (out_is_pick && pre_ar == '0)
      ? u_top.u_axi_rd.u_ar_slice.out_data_r : u_top.u_axi_rd.u_ar_slice.skid_data_r;
  assign pick_bus_open = bus_open_r[pick_req_r];
  assign pick_tag_count = tag_count_of[pick_req_r];
  assign stage0_last = stage_valid[0] && stage_last[0];
  assign on_bus = tracked_seq_r - bus_seq_r;
  assign in_tags = tracked_seq_r - bus_seq_r + SEQ_W'(stage0_last);
  assign tag_slot_idx = tag_rd_of[pick_req_r] + TAG_PTR_W'(in_tags);

  // port position walked through the pipeline up to the bus position
  logic [    SEQ_W-1:0] walk_seq;
  logic [AXI_LEN_W-1:0] walk_idx;
  logic                 walk_ok;

  always_comb begin
    walk_seq = done_seq_r;
    walk_idx = beat_idx_r;
    walk_ok  = 1'b1;
    for (int k = DELAY - 1; k >= 0; k--) begin
      if (k <= 32'(port_stage) && trail_r[k].valid) begin
        walk_ok = walk_ok && trail_r[k].seq == walk_seq && trail_r[k].idx == walk_idx;
        if (trail_r[k].last) begin
          walk_seq = walk_seq + 1'b1;
          walk_idx = '0;
        end else begin
          walk_idx = walk_idx + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      l_pick_range : assert (32'(pick_req_r) < NUM_REQ);
      l_walk : assert (walk_ok && walk_seq == bus_seq_r && walk_idx == bus_idx_r);
      l_bus_idx : assert (bus_idx_r == '0 || (pick_bus_open != '0 && bus_idx_r <= bus_len));
      l_ar_seq : assert (take_seq_r - ar_seq_r == SEQ_W'(pick_border) + SEQ_W'(pick_slice_held));
      l_bus_seq : assert (ar_seq_r - bus_seq_r == SEQ_W'(pick_bus_open));
      l_bus_open : assert (32'(pick_bus_open) <= MAX_BURST_BEATS);
      l_tag_count :
      assert (pick_tag_count == pick_slice_held + pick_bus_open + OPEN_W'(stage0_last));
      l_slice :
      assert (!u_top.u_axi_rd.u_ar_slice.skid_valid_r || u_top.u_axi_rd.u_ar_slice.out_valid_r);
      l_tracked_open : assert (!tracked_r || tracked_seq_r - done_seq_r < take_seq_r - done_seq_r);
      l_tracked_border :
      assert (!tracked_r || !pick_border || tracked_seq_r != take_seq_r - 1'b1
          || (pick_border_req.beats_m1 == tracked_req_r.beats_m1
              && pick_border_req.job == tracked_req_r.job
              && pick_border_req.pasid == tracked_req_r.pasid));
      l_tracked_slice :
      assert (!tracked_r || pre_ar >= SEQ_W'(pick_slice_held)
          || (pick_slice_entry[BURST_BEATS_W-1:0] == tracked_req_r.beats_m1
              && pick_slice_entry[ADDR_W+BURST_BEATS_W+:$bits(
          pasid_t
      )] == tracked_req_r.pasid && (pre_ar == '0 || (out_is_pick && skid_is_pick))));
      l_tracked_mem :
      assert (!tracked_r || on_bus >= SEQ_W'(pick_bus_open)
          || mem_len_r[tracked_seq_r[MEM_PTR_W-1:0]] == tracked_req_r.beats_m1);
      l_tracked_tag :
      assert (!tracked_r || in_tags >= SEQ_W'(pick_tag_count)
          || tag_slot_of[pick_req_r] == tracked_req_r.job);
      l_tracked_beat :
      assert (!tracked_r || !stage_valid[1] || trail_r[1].seq != tracked_seq_r
          || u_top.u_axi_rd.beat_r.job == tracked_req_r.job);
      l_tracked_dlane :
      assert (!tracked_r || port_stage != 2'd2 || !stage_valid[2] || trail_r[2].seq != tracked_seq_r
          || pick_beat.job == tracked_req_r.job);
    end
  end

  for (genvar k = 0; k < DELAY; k++) begin : g_trail
    always_comb begin
      if (i_rst_n && k <= 32'(port_stage)) begin
        l_stage :
        assert (stage_valid[k] == trail_r[k].valid && (!trail_r[k].valid
            || (stage_last[k] == trail_r[k].last && stage_resp[k] == trail_r[k].resp)));
        l_trail_last :
        assert (!trail_r[k].valid || (trail_r[k].last == (trail_r[k].idx == trail_r[k].len)
            && trail_r[k].idx <= trail_r[k].len && 32'(trail_r[k].len) < MAX_BURST_BEATS));
        l_trail_len :
        assert (!tracked_r || !trail_r[k].valid || trail_r[k].seq != tracked_seq_r
            || trail_r[k].len == AXI_LEN_W'(tracked_req_r.beats_m1));
      end
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_fifo
    always_comb begin
      if (i_rst_n) begin
        l_fifo : assert (32'(tag_count_of[r]) <= MAX_BURST_BEATS);
        l_fifo_ptr : assert (tag_wr_of[r] - tag_rd_of[r] == TAG_PTR_W'(tag_count_of[r]));
      end
    end
  end
`else
  m_rid_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> 32'(i_axi_rid) < NUM_REQ && bus_open_rid != '0);

  m_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid && i_axi_rid == pick_req_r |-> i_axi_rlast == (bus_idx_r == bus_len));

  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> 32'(arlen) < MAX_BURST_BEATS);

  a_beat_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_beat_valid |-> take_seq_r != done_seq_r);

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_beat |-> pick_beat.last == (beat_idx_r == AXI_LEN_W'(tracked_req_r.beats_m1)));

  a_beat_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_beat |-> pick_beat.job == tracked_req_r.job);

  a_beat_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_beat_valid |-> pick_beat.resp == port_trail.resp);

  a_ar_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_r && pick_ar && ar_seq_r == tracked_seq_r
    |-> armmussidv == tracked_req_r.pasid.valid && armmussid == tracked_req_r.pasid.pasid
        && arprot == {2'b01, tracked_req_r.pasid.priv});
`endif

endmodule
