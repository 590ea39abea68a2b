module tmc_axi_rd_fv
  import tmc_pkg::*;
#(
    parameter int unsigned ADDR_BITS = ADDR_W,
    parameter int unsigned DATA_BITS = DATA_W,
    parameter int unsigned SSID_BITS = PASID_W
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic    [NUM_REQ-1:0]               i_req_valid,
    input rd_req_t [NUM_REQ-1:0]               i_req,
    input logic                                i_axi_arready,
    input logic                                i_axi_rvalid,
    input logic    [AXI_ID_W-1:0]              i_axi_rid,
    input logic    [DATA_BITS-1:0]             i_axi_rdata,
    input logic    [         1:0]              i_axi_rresp,
    input logic                                i_axi_rlast,
    input logic    [AXI_ID_W-1:0]              i_pick_req,
    input logic                                i_pick
);

  localparam int unsigned PER_REQ_MAX = 8;
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned SEQ_W = 6;

  rd_req_t                  req_unpacked     [NUM_REQ];
  logic     [  NUM_REQ-1:0] req_ready;
  logic     [  NUM_REQ-1:0] beat_valid;
  rd_beat_t                 beat;
  logic     [  NUM_REQ-1:0] idle;
  logic                     arvalid;
  logic     [AXI_ID_W-1:0]  arid;
  logic     [  ADDR_W-1:0]  araddr;
  logic     [         7:0]  arlen;
  logic     [         2:0]  arsize;
  logic     [         1:0]  arburst;
  logic                     arlock;
  logic     [         3:0]  arcache;
  logic     [         2:0]  arprot;
  logic     [         3:0]  arqos;
  logic                     armmussidv;
  logic     [ PASID_W-1:0]  armmussid;
  logic                     rready;

  // Proofs run with narrow addresses and data, zero-extended here, to keep
  // the model small. The engine only moves these bits, so no case is lost.
  rd_req_t [NUM_REQ-1:0] req_narrow;
  logic    [ DATA_W-1:0] rdata_narrow;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      req_narrow[r] = i_req[r];
      req_narrow[r].addr = ADDR_W'(i_req[r].addr[ADDR_BITS-1:0]);
      req_narrow[r].pasid.pasid = PASID_W'(i_req[r].pasid.pasid[SSID_BITS-1:0]);
      req_unpacked[r] = req_narrow[r];
    end
  end

  assign rdata_narrow = DATA_W'(i_axi_rdata);

  tmc_axi_rd u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req        (req_unpacked),
      .o_req_ready  (req_ready),
      .o_beat_valid (beat_valid),
      .o_beat       (beat),
      .o_idle       (idle),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arlock (arlock),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arqos  (arqos),
      .o_axi_armmussidv(armmussidv),
      .o_axi_armmussid(armmussid),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (rdata_narrow),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast)
  );

  // handshakes
  logic [NUM_REQ-1:0] grant;
  logic [NUM_REQ-1:0] delivered_last;
  logic               ar_take;
  logic               r_take;

  assign grant = i_req_valid & req_ready;
  assign delivered_last = beat_valid & {NUM_REQ{beat.last}};
  assign ar_take = arvalid && i_axi_arready;
  assign r_take = i_axi_rvalid && rready;

  // bursts open on the bus per ID, and per requester from grant to last beat
  logic [NUM_REQ-1:0][OPEN_W-1:0] bus_open_r;
  logic [NUM_REQ-1:0][OPEN_W-1:0] req_open_r;
  logic [OPEN_W-1:0]              bus_open_rid;
  logic [      31:0]              open_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bus_open_r[r] <= '0;
        req_open_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        bus_open_r[r] <= bus_open_r[r] + OPEN_W'(ar_take && arid == AXI_ID_W'(r))
            - OPEN_W'(r_take && i_axi_rlast && i_axi_rid == AXI_ID_W'(r));
        req_open_r[r] <= req_open_r[r] + OPEN_W'(grant[r]) - OPEN_W'(delivered_last[r]);
      end
    end
  end

  always_comb begin
    bus_open_rid = '0;
    open_total   = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (i_axi_rid == AXI_ID_W'(r)) begin
        bus_open_rid = bus_open_r[r];
      end
      open_total += 32'(bus_open_r[r]);
    end
  end

  // bus R beat of two cycles back, the engine's latency to the requester
  logic                r_take_r;
  logic [AXI_ID_W-1:0] rid_r;
  logic [  DATA_W-1:0] rdata_r;
  logic [         1:0] rresp_r;
  logic                rlast_r;
  logic                r_take_rr;
  logic [AXI_ID_W-1:0] rid_rr;
  logic [  DATA_W-1:0] rdata_rr;
  logic [         1:0] rresp_rr;
  logic                rlast_rr;
  logic [ NUM_REQ-1:0] beat_expected;

  always_ff @(posedge i_clk) begin
    r_take_r  <= r_take && i_rst_n;
    rid_r     <= i_axi_rid;
    rdata_r   <= rdata_narrow;
    rresp_r   <= i_axi_rresp;
    rlast_r   <= i_axi_rlast;
    r_take_rr <= r_take_r && i_rst_n;
    rid_rr    <= rid_r;
    rdata_rr  <= rdata_r;
    rresp_rr  <= rresp_r;
    rlast_rr  <= rlast_r;
  end

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      beat_expected[r] = r_take_rr && (rid_rr == AXI_ID_W'(r));
    end
  end

  // one followed burst of one requester
  logic [AXI_ID_W-1:0] pick_req_r;
  logic [   SEQ_W-1:0] grant_seq_r;
  logic [   SEQ_W-1:0] ar_seq_r;
  logic [   SEQ_W-1:0] done_seq_r;
  logic                tracked_r;
  logic [   SEQ_W-1:0] tracked_seq_r;
  rd_req_t             tracked_req_r;
  logic                picked_grant;
  logic                picked_ar;
  logic                picked_beat;
  logic                tracked_ar;
  logic                tracked_beat;

  assign picked_grant = grant[pick_req_r];
  assign picked_ar = ar_take && (arid == pick_req_r);
  assign picked_beat = beat_valid[pick_req_r];
  assign tracked_ar = tracked_r && picked_ar && (ar_seq_r == tracked_seq_r);
  assign tracked_beat = tracked_r && picked_beat && (done_seq_r == tracked_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_req_r  <= i_pick_req;
      grant_seq_r <= '0;
      ar_seq_r    <= '0;
      done_seq_r  <= '0;
      tracked_r   <= 1'b0;
    end else begin
      grant_seq_r <= grant_seq_r + SEQ_W'(picked_grant);
      ar_seq_r    <= ar_seq_r + SEQ_W'(picked_ar);
      done_seq_r  <= done_seq_r + SEQ_W'(picked_beat && beat.last);
      if (picked_grant && i_pick && !tracked_r) begin
        tracked_r     <= 1'b1;
        tracked_seq_r <= grant_seq_r;
        tracked_req_r <= req_narrow[pick_req_r];
      end else if (tracked_beat && beat.last) begin
        tracked_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // the subordinate answers each ID in AR order, only for bursts it was given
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
  end

  a_ar_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_ar
    || (araddr == tracked_req_r.addr && arlen == 8'(tracked_req_r.beats_m1)
        && armmussidv == tracked_req_r.pasid.valid && armmussid == tracked_req_r.pasid.pasid
        && arprot == {2'b01, tracked_req_r.pasid.priv}));

  a_ar_id_range :
  assert property (@(posedge i_clk) !i_rst_n || !arvalid || 32'(arid) < NUM_REQ);

  a_beat_job :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_beat || beat.job == tracked_req_r.job);

  a_beat_route :
  assert property (@(posedge i_clk) !i_rst_n || init_r || beat_valid == beat_expected);

  a_beat_payload :
  assert property (@(posedge i_clk)
    !i_rst_n || init_r || beat_valid == '0
    || (beat.data == rdata_rr && beat.resp == axi_resp_e'(rresp_rr) && beat.last == rlast_rr));

  a_open_total :
  assert property (@(posedge i_clk) !i_rst_n || open_total <= MAX_RD_OUTSTANDING);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_open
    a_open_per_req :
    assert property (@(posedge i_clk) !i_rst_n || 32'(bus_open_r[r]) <= PER_REQ_MAX);
  end

  // Induction lemmas. They tie the counters above to the engine's own state,
  // so that k-induction needs no deep unrolling. Proved with the rest.
  localparam int unsigned AR_BITS = AXI_ID_W + $bits(pasid_t) + ADDR_W + BURST_BEATS_W;

  logic [NUM_REQ-1:0][OPEN_W-1:0] slice_held;
  logic [NUM_REQ-1:0]             last_held;
  logic [NUM_REQ-1:0]             out_last_held;
  logic [31:0]                    tag_total;

  always_comb begin
    tag_total = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      slice_held[r] = OPEN_W'(u_dut.u_ar_slice.out_valid_r
                              && u_dut.u_ar_slice.out_data_r[AR_BITS-1-:AXI_ID_W] == AXI_ID_W'(r))
          + OPEN_W'(u_dut.u_ar_slice.skid_valid_r
                    && u_dut.u_ar_slice.skid_data_r[AR_BITS-1-:AXI_ID_W] == AXI_ID_W'(r));
      last_held[r] = u_dut.r_valid_r && u_dut.r_last_r && u_dut.r_id_r == AXI_ID_W'(r);
      out_last_held[r] = u_dut.beat_valid_r[r] && u_dut.beat_r.last;
      tag_total += 32'(u_dut.tag_count[r]);
    end
  end

  // followed burst, in the AR slice or the tag fifo of its requester
  localparam int unsigned TAG_PTR_W = $clog2(PER_REQ_MAX);

  logic [SEQ_W-1:0]     ahead_of_ar;
  logic [SEQ_W-1:0]     ahead_of_done;
  logic                 out_is_pick;
  logic                 skid_is_pick;
  logic [AR_BITS-1:0]   pick_slice_entry;
  logic [TAG_PTR_W-1:0] pick_rd_ptr;
  logic [TAG_PTR_W-1:0] pick_slot_idx;
  job_id_t              pick_slot;
  logic [OPEN_W-1:0]    pick_open;
  logic [OPEN_W-1:0]    pick_slice_held;
  logic [OPEN_W-1:0]    pick_bus_open;
  logic                 pick_last_held;
  logic                 pick_out_last;

  assign ahead_of_ar = tracked_seq_r - ar_seq_r;
  assign ahead_of_done = tracked_seq_r - done_seq_r;
  assign out_is_pick = u_dut.u_ar_slice.out_valid_r
      && u_dut.u_ar_slice.out_data_r[AR_BITS-1-:AXI_ID_W] == pick_req_r;
  assign skid_is_pick = u_dut.u_ar_slice.skid_valid_r
      && u_dut.u_ar_slice.skid_data_r[AR_BITS-1-:AXI_ID_W] == pick_req_r;
  assign pick_slice_entry = (out_is_pick && ahead_of_ar == '0)
      ? u_dut.u_ar_slice.out_data_r : u_dut.u_ar_slice.skid_data_r;

  always_comb begin
    pick_open       = '0;
    pick_out_last   = 1'b0;
    pick_slice_held = '0;
    pick_bus_open   = '0;
    pick_last_held  = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (pick_req_r == AXI_ID_W'(r)) begin
        pick_open       = req_open_r[r];
        pick_slice_held = slice_held[r];
        pick_bus_open   = bus_open_r[r];
        pick_last_held  = last_held[r];
        pick_out_last   = out_last_held[r];
      end
    end
  end

  logic [NUM_REQ-1:0][TAG_PTR_W-1:0] rd_ptr_of;
  job_id_t [NUM_REQ-1:0]             slot_of;

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_pick_slot
    assign rd_ptr_of[r] = u_dut.g_tags[r].u_tags.rd_ptr_r;
    assign slot_of[r]   = u_dut.g_tags[r].u_tags.slots_r[pick_slot_idx];
  end

  always_comb begin
    pick_rd_ptr = rd_ptr_of[pick_req_r];
    pick_slot_idx = pick_rd_ptr + TAG_PTR_W'(ahead_of_done) - TAG_PTR_W'(pick_out_last);
    pick_slot = slot_of[pick_req_r];
  end

  l_pick_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(pick_req_r) < NUM_REQ);

  l_pick_ar :
  assert property (@(posedge i_clk)
    !i_rst_n || grant_seq_r - ar_seq_r == SEQ_W'(pick_slice_held));

  l_pick_done :
  assert property (@(posedge i_clk)
    !i_rst_n || ar_seq_r - done_seq_r
                == SEQ_W'(pick_bus_open) + SEQ_W'(pick_last_held) + SEQ_W'(pick_out_last));

  l_pick_open :
  assert property (@(posedge i_clk) !i_rst_n || grant_seq_r - done_seq_r == SEQ_W'(pick_open));

  l_tracked_open :
  assert property (@(posedge i_clk) !i_rst_n || !tracked_r || ahead_of_done < SEQ_W'(pick_open));

  l_tracked_tag :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r || (ahead_of_done == '0 && pick_out_last)
    || pick_slot == tracked_req_r.job);

  l_tracked_out :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r || ahead_of_done != '0 || !u_dut.beat_valid_r[pick_req_r]
    || u_dut.beat_r.job == tracked_req_r.job);

  l_out_id :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.beat_valid_r & (u_dut.beat_valid_r - 1'b1)) == '0);

  l_tracked_slice :
  assert property (@(posedge i_clk)
    !i_rst_n || !tracked_r || ahead_of_ar >= SEQ_W'(pick_slice_held)
    || (pick_slice_entry[AR_BITS-AXI_ID_W-1:0]
        == {tracked_req_r.pasid, tracked_req_r.addr, tracked_req_r.beats_m1}
        && (ahead_of_ar == '0 || (out_is_pick && skid_is_pick))));

  l_total :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_dut.total_r) == tag_total);

  l_total_cap :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_dut.total_r) <= MAX_RD_OUTSTANDING);

  l_slice :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_dut.u_ar_slice.skid_valid_r || u_dut.u_ar_slice.out_valid_r);

  l_r_known :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_dut.r_valid_r || u_dut.r_last_r || bus_open_r[u_dut.r_id_r] != '0);

  l_r_id :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.r_valid_r || 32'(u_dut.r_id_r) < NUM_REQ);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_lemma
    l_tags :
    assert property (@(posedge i_clk)
      !i_rst_n || 32'(req_open_r[r]) == 32'(u_dut.tag_count[r]) + 32'(out_last_held[r]));

    l_flow :
    assert property (@(posedge i_clk)
      !i_rst_n || req_open_r[r] == slice_held[r] + bus_open_r[r] + OPEN_W'(last_held[r])
                                   + OPEN_W'(out_last_held[r]));

    l_req_open :
    assert property (@(posedge i_clk) !i_rst_n || 32'(req_open_r[r]) <= PER_REQ_MAX + 1);

    l_fifo :
    assert property (@(posedge i_clk)
      !i_rst_n || 32'(u_dut.g_tags[r].u_tags.count_r) <= PER_REQ_MAX);

    l_fifo_ptr :
    assert property (@(posedge i_clk)
      !i_rst_n || u_dut.g_tags[r].u_tags.wr_ptr_r - u_dut.g_tags[r].u_tags.rd_ptr_r
                  == 3'(u_dut.g_tags[r].u_tags.count_r));
  end

  c_per_req_cap :
  cover property (@(posedge i_clk) i_rst_n && 32'(bus_open_r[1]) == PER_REQ_MAX);

  c_tracked_beat :
  cover property (@(posedge i_clk) i_rst_n && tracked_beat && beat.last && tracked_seq_r == 1);
`else
  a_ar_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_ar |-> araddr == tracked_req_r.addr && arlen == 8'(tracked_req_r.beats_m1)
                   && armmussidv == tracked_req_r.pasid.valid
                   && armmussid == tracked_req_r.pasid.pasid
                   && arprot == {2'b01, tracked_req_r.pasid.priv});

  a_ar_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> 32'(arid) < NUM_REQ);

  a_beat_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_beat |-> beat.job == tracked_req_r.job);

  a_beat_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid == beat_expected);

  a_beat_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid != '0 |-> beat.data == rdata_rr && beat.resp == axi_resp_e'(rresp_rr)
                         && beat.last == rlast_rr);

  a_open_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_total <= MAX_RD_OUTSTANDING);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_open
    a_open_per_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bus_open_r[r]) <= PER_REQ_MAX);
  end
`endif

endmodule
