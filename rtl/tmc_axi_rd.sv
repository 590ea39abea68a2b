module tmc_axi_rd
  import tmc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic     [ NUM_REQ-1:0] i_req_valid,
    input  rd_req_t                 i_req           [NUM_REQ],
    output logic     [ NUM_REQ-1:0] o_req_ready,
    output logic     [ NUM_REQ-1:0] o_beat_valid,
    output rd_beat_t                o_beat,
    output logic     [ NUM_REQ-1:0] o_idle,
    output logic                    o_axi_arvalid,
    input  logic                    i_axi_arready,
    output logic     [AXI_ID_W-1:0] o_axi_arid,
    output logic     [  ADDR_W-1:0] o_axi_araddr,
    output logic     [         7:0] o_axi_arlen,
    output logic     [         2:0] o_axi_arsize,
    output logic     [         1:0] o_axi_arburst,
    output logic                    o_axi_arlock,
    output logic     [         3:0] o_axi_arcache,
    output logic     [         2:0] o_axi_arprot,
    output logic     [         3:0] o_axi_arqos,
    output logic                    o_axi_armmussidv,
    output logic     [ PASID_W-1:0] o_axi_armmussid,
    input  logic                    i_axi_rvalid,
    output logic                    o_axi_rready,
    input  logic     [AXI_ID_W-1:0] i_axi_rid,
    input  logic     [  DATA_W-1:0] i_axi_rdata,
    input  logic     [         1:0] i_axi_rresp,
    input  logic                    i_axi_rlast
);

  localparam int unsigned PER_ID_MAX = 8;
  localparam int unsigned PER_ID_COUNT_W = $clog2(PER_ID_MAX + 1);
  localparam int unsigned TOTAL_COUNT_W = $clog2(MAX_RD_OUTSTANDING + 1);
  localparam int unsigned REQ_IDX_W = $clog2(NUM_REQ);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);

  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    pasid_t                   pasid;
    addr_t                    addr;
    logic [BURST_BEATS_W-1:0] beats_m1;
  } ar_t;

  logic                           run_r;
  logic      [       NUM_REQ-1:0] eligible;
  logic      [     NUM_LANES-1:0] lane_eligible;
  logic      [     NUM_LANES-1:0] lane_grant;
  logic      [    LANE_IDX_W-1:0] lane_grant_idx;
  logic                           lane_advance;
  logic      [       NUM_REQ-1:0] grant;
  logic      [     REQ_IDX_W-1:0] grant_idx;
  logic                           issue;
  logic                           total_room;
  logic      [ TOTAL_COUNT_W-1:0] total_r;
  logic      [ TOTAL_COUNT_W-1:0] total_nxt;
  ar_t                            ar_in;
  ar_t                            ar_out;
  logic                           slice_ready;
  logic      [       NUM_REQ-1:0] tag_push;
  logic      [       NUM_REQ-1:0] tag_pop;
  logic      [       NUM_REQ-1:0] tag_room;
  logic      [       NUM_REQ-1:0] tag_held;
  job_id_t                        tag_head       [NUM_REQ];
  logic      [PER_ID_COUNT_W-1:0] tag_count      [NUM_REQ];
  logic                           r_valid_r;
  logic      [      AXI_ID_W-1:0] r_id_r;
  logic      [        DATA_W-1:0] r_data_r;
  axi_resp_e                      r_resp_r;
  logic                           r_last_r;
  logic                           retire;
  job_id_t                        beat_job;
  logic      [       NUM_REQ-1:0] beat_valid_nxt;
  logic      [       NUM_REQ-1:0] beat_valid_r;
  rd_beat_t                       beat_r;

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // burst credits, the requester reserves its own data room
  assign total_room = (total_r < TOTAL_COUNT_W'(MAX_RD_OUTSTANDING));
  assign eligible = i_req_valid & tag_room & {NUM_REQ{run_r && total_room && slice_ready}};
  assign lane_eligible = eligible[NUM_REQ-1:REQ_CLANE0];

  // fetcher first, then round robin over the lanes
  tmc_rr_arb #(
      .N(NUM_LANES)
  ) u_lane_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (lane_eligible),
      .i_advance  (lane_advance),
      .o_grant    (lane_grant),
      .o_grant_idx(lane_grant_idx)
  );

  always_comb begin
    if (eligible[REQ_CTL]) begin
      grant = NUM_REQ'(1) << REQ_CTL;
      grant_idx = REQ_IDX_W'(REQ_CTL);
    end else begin
      grant = {lane_grant, 1'b0};
      grant_idx = REQ_IDX_W'(lane_grant_idx) + REQ_IDX_W'(REQ_CLANE0);
    end
  end

  assign lane_advance = !eligible[REQ_CTL];
  assign issue = (eligible != '0);
  assign o_req_ready = grant;

  assign ar_in.id = AXI_ID_W'(grant_idx);
  assign ar_in.pasid = i_req[grant_idx].pasid;
  assign ar_in.addr = i_req[grant_idx].addr;
  assign ar_in.beats_m1 = i_req[grant_idx].beats_m1;

  // registered AR channel
  tmc_reg_slice #(
      .WIDTH($bits(ar_t))
  ) u_ar_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (issue),
      .o_in_ready (slice_ready),
      .i_in_data  (ar_in),
      .o_out_valid(o_axi_arvalid),
      .i_out_ready(i_axi_arready),
      .o_out_data (ar_out)
  );

  assign o_axi_arid = ar_out.id;
  assign o_axi_araddr = ar_out.addr;
  assign o_axi_arlen = AXI_LEN_W'(ar_out.beats_m1);
  assign o_axi_arsize = 3'd5;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arlock = 1'b0;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot = {2'b01, ar_out.pasid.priv};
  assign o_axi_arqos = 4'd0;
  assign o_axi_armmussidv = ar_out.pasid.valid;
  assign o_axi_armmussid = ar_out.pasid.pasid;

  // R input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid && run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_resp_r <= axi_resp_e'(i_axi_rresp);
      r_last_r <= i_axi_rlast;
    end
  end

  assign o_axi_rready = run_r;
  assign retire = r_valid_r && r_last_r;

  // per-ID job tags, pushed at grant and popped by the last beat
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_tags
    assign tag_push[r] = grant[r];
    assign tag_pop[r]  = retire && (r_id_r == AXI_ID_W'(r));

    tmc_fifo #(
        .WIDTH(JOB_W),
        .DEPTH(PER_ID_MAX)
    ) u_tags (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (1'b0),
        .i_in_valid (tag_push[r]),
        .o_in_ready (tag_room[r]),
        .i_in_data  (i_req[r].job),
        .o_out_valid(tag_held[r]),
        .i_out_ready(tag_pop[r]),
        .o_out_data (tag_head[r]),
        .o_count    (tag_count[r])
    );

    assign beat_valid_nxt[r] = r_valid_r && (r_id_r == AXI_ID_W'(r));
    assign o_idle[r] = !tag_held[r] && !beat_valid_r[r];
  end

  // beat tag, and-or over the decoded ID
  always_comb begin
    beat_job = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      beat_job |= tag_head[r] & {JOB_W{beat_valid_nxt[r]}};
    end
  end

  // The beat is registered once more because the tag mux ends too late in the
  // cycle for the lanes' job compare. The tag is popped a cycle before its last
  // beat leaves, so idle waits for the output register too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
    end else begin
      beat_valid_r <= beat_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      beat_r.job  <= beat_job;
      beat_r.data <= r_data_r;
      beat_r.resp <= r_resp_r;
      beat_r.last <= r_last_r;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;

  // bursts granted and not yet retired
  always_comb begin
    total_nxt = total_r;
    if (issue && !retire) begin
      total_nxt = total_r + 1'b1;
    end else if (retire && !issue) begin
      total_nxt = total_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r <= '0;
    end else begin
      total_r <= total_nxt;
    end
  end

`ifndef SYNTHESIS
  // the grant vector places the lanes right above the controller
  initial begin
    assert (REQ_CTL == 0 && REQ_CLANE0 == 1)
    else $fatal(1, "requester numbering changed");
  end

  logic [TOTAL_COUNT_W-1:0] issued_r[NUM_REQ];
  logic [TOTAL_COUNT_W-1:0] issued_at_rid;
  int unsigned count_sum;

  // bursts seen on AR and not yet finished on R, for the ID checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        issued_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        issued_r[r] <= issued_r[r]
            + TOTAL_COUNT_W'(o_axi_arvalid && i_axi_arready && o_axi_arid == AXI_ID_W'(r))
            - TOTAL_COUNT_W'(i_axi_rvalid && o_axi_rready && i_axi_rlast
                             && i_axi_rid == AXI_ID_W'(r));
      end
    end
  end

  always_comb begin
    issued_at_rid = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (i_axi_rid == AXI_ID_W'(r)) begin
        issued_at_rid = issued_r[r];
      end
    end
  end

  always_comb begin
    count_sum = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      count_sum += 32'(tag_count[r]);
    end
  end

  // A packed copy of the requests, because $stable on a net declared inside a
  // generate block misbehaves in one of the simulators.
  rd_req_t [NUM_REQ-1:0] req_packed;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      req_packed[r] = i_req[r];
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req_checks
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] && !o_req_ready[r] |=> i_req_valid[r] && $stable(
        req_packed[r]
    ));

    a_req_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] |-> i_req[r].addr[BEAT_OFS_W-1:0] == '0);

    a_req_pasid_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] && !i_req[r].pasid.valid |-> i_req[r].pasid.pasid == '0);

    a_req_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] |-> 4'(i_req[r].addr[BEAT_OFS_W+:BURST_BEATS_W]) + 4'(i_req[r].beats_m1)
                         < 4'(MAX_BURST_BEATS));

    a_per_id_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count[r]) <= PER_ID_MAX);

    a_no_tag_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop[r] |-> tag_held[r]);

    a_no_tag_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push[r] |-> tag_room[r]);
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      ar_out
  ));

  a_ar_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_araddr[BEAT_OFS_W-1:0] == '0
                      && 9'(o_axi_araddr[7:0]) + 9'((32'(o_axi_arlen) + 1) * BEAT_BYTES) <= 9'd256);

  a_beat_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_beat_valid));

  a_beat_from_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |=> o_beat_valid[$past(
      r_id_r
  )] && o_beat.last == $past(
      r_last_r
  ));

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));

  a_total_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_r) <= MAX_RD_OUTSTANDING && 32'(total_r) == count_sum);

  a_r_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> issued_at_rid != '0);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |=> !o_axi_arvalid && !o_axi_rready && o_beat_valid == '0 && o_req_ready == '0);
`endif

endmodule
