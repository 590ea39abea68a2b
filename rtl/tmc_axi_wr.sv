module tmc_axi_wr
  import tmc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [   NUM_REQ-1:0] i_aw_valid,
    input  wr_req_t                    i_aw            [NUM_REQ],
    output logic      [   NUM_REQ-1:0] o_aw_ready,
    input  logic      [   NUM_REQ-1:0] i_w_valid,
    input  wr_beat_t                   i_w             [NUM_REQ],
    output logic      [   NUM_REQ-1:0] o_w_ready,
    output logic      [   NUM_REQ-1:0] o_b_valid,
    output job_id_t                    o_b_job,
    output axi_resp_e                  o_b_resp,
    output logic      [BEAT_IDX_W-1:0] o_b_beat_idx,
    output logic      [  NUM_JOBS-1:0] o_job_wr_busy,
    output logic      [   NUM_REQ-1:0] o_idle,
    output logic                       o_axi_awvalid,
    input  logic                       i_axi_awready,
    output logic      [  AXI_ID_W-1:0] o_axi_awid,
    output logic      [    ADDR_W-1:0] o_axi_awaddr,
    output logic      [           7:0] o_axi_awlen,
    output logic      [           2:0] o_axi_awsize,
    output logic      [           1:0] o_axi_awburst,
    output logic                       o_axi_awlock,
    output logic      [           3:0] o_axi_awcache,
    output logic      [           2:0] o_axi_awprot,
    output logic      [           3:0] o_axi_awqos,
    output logic                       o_axi_awmmussidv,
    output logic      [   PASID_W-1:0] o_axi_awmmussid,
    output logic                       o_axi_wvalid,
    input  logic                       i_axi_wready,
    output logic      [    DATA_W-1:0] o_axi_wdata,
    output logic      [    STRB_W-1:0] o_axi_wstrb,
    output logic                       o_axi_wlast,
    input  logic                       i_axi_bvalid,
    output logic                       o_axi_bready,
    input  logic      [  AXI_ID_W-1:0] i_axi_bid,
    input  logic      [           1:0] i_axi_bresp
);

  localparam int unsigned PER_ID_MAX = 8;
  localparam int unsigned PER_ID_COUNT_W = $clog2(PER_ID_MAX + 1);
  localparam int unsigned TOTAL_COUNT_W = $clog2(MAX_WR_OUTSTANDING + 1);
  localparam int unsigned REQ_IDX_W = $clog2(NUM_REQ);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned W_ORDER_DEPTH = 8;
  localparam int unsigned ORDER_COUNT_W = $clog2(W_ORDER_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    pasid_t                   pasid;
    addr_t                    addr;
    logic [BURST_BEATS_W-1:0] beats_m1;
  } aw_t;

  typedef struct packed {
    logic [REQ_IDX_W-1:0]     requester;
    logic [BURST_BEATS_W-1:0] beats_m1;
  } w_order_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_out_t;

  typedef struct packed {
    job_id_t               job;
    logic [BEAT_IDX_W-1:0] beat_idx;
  } tag_t;

  logic                           run_r;
  logic      [       NUM_REQ-1:0] eligible;
  logic      [     NUM_LANES-1:0] lane_grant;
  logic      [    LANE_IDX_W-1:0] lane_grant_idx;
  logic      [       NUM_REQ-1:0] grant;
  logic      [     REQ_IDX_W-1:0] grant_idx;
  logic                           issue;
  logic                           total_room;
  logic      [ TOTAL_COUNT_W-1:0] total_r;
  logic      [ TOTAL_COUNT_W-1:0] total_nxt;
  aw_t                            aw_in;
  aw_t                            aw_out;
  logic                           aw_slice_ready;
  w_order_t                       order_in;
  w_order_t                       order_head;
  logic                           order_room;
  logic                           order_valid;
  logic                           order_pop;
  logic      [ ORDER_COUNT_W-1:0] order_count;
  logic      [ BURST_BEATS_W-1:0] w_beat_r;
  logic      [ BURST_BEATS_W-1:0] w_beat_nxt;
  logic                           w_slice_ready;
  logic                           w_take;
  logic                           w_last;
  w_out_t                         w_in;
  w_out_t                         w_out;
  logic      [       NUM_REQ-1:0] w_select;
  logic      [       NUM_REQ-1:0] tag_pop;
  logic      [       NUM_REQ-1:0] tag_room;
  logic      [       NUM_REQ-1:0] tag_held;
  tag_t                           tag_in         [ NUM_REQ];
  tag_t                           tag_head       [ NUM_REQ];
  logic      [PER_ID_COUNT_W-1:0] tag_count      [ NUM_REQ];
  logic                           b_valid_r;
  logic      [      AXI_ID_W-1:0] b_id_r;
  axi_resp_e                      b_resp_r;
  job_id_t                        b_job;
  logic      [    BEAT_IDX_W-1:0] b_beat_idx;
  logic                           busy_inc;
  logic                           busy_dec;
  job_id_t                        busy_inc_job;
  logic      [ TOTAL_COUNT_W-1:0] busy_count_r   [NUM_JOBS];
  logic      [ TOTAL_COUNT_W-1:0] busy_count_nxt [NUM_JOBS];

  // out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // AW eligibility and arbitration, completion writer first
  assign total_room = (total_r < TOTAL_COUNT_W'(MAX_WR_OUTSTANDING));
  assign eligible = i_aw_valid & tag_room
      & {NUM_REQ{run_r && total_room && aw_slice_ready && order_room}};

  tmc_rr_arb #(
      .N(NUM_LANES)
  ) u_lane_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible[NUM_REQ-1:REQ_CLANE0]),
      .i_advance  (!eligible[REQ_CTL]),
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

  assign issue = (eligible != '0);
  assign o_aw_ready = grant;

  assign aw_in.id = AXI_ID_W'(grant_idx);
  assign aw_in.pasid = i_aw[grant_idx].pasid;
  assign aw_in.addr = i_aw[grant_idx].addr;
  assign aw_in.beats_m1 = i_aw[grant_idx].beats_m1;

  // registered AW channel
  tmc_reg_slice #(
      .WIDTH($bits(aw_t))
  ) u_aw_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (issue),
      .o_in_ready (aw_slice_ready),
      .i_in_data  (aw_in),
      .o_out_valid(o_axi_awvalid),
      .i_out_ready(i_axi_awready),
      .o_out_data (aw_out)
  );

  assign o_axi_awid = aw_out.id;
  assign o_axi_awaddr = aw_out.addr;
  assign o_axi_awlen = AXI_LEN_W'(aw_out.beats_m1);
  assign o_axi_awsize = 3'd5;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awlock = 1'b0;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot = {2'b01, aw_out.pasid.priv};
  assign o_axi_awqos = 4'd0;
  assign o_axi_awmmussidv = aw_out.pasid.valid;
  assign o_axi_awmmussid = aw_out.pasid.pasid;

  // W order, one entry per granted burst
  assign order_in.requester = grant_idx;
  assign order_in.beats_m1 = i_aw[grant_idx].beats_m1;

  tmc_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (issue),
      .o_in_ready (order_room),
      .i_in_data  (order_in),
      .o_out_valid(order_valid),
      .i_out_ready(order_pop),
      .o_out_data (order_head),
      .o_count    (order_count)
  );

  // W beats pulled from the requester at the head of the order
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      w_select[r] = order_valid && (order_head.requester == REQ_IDX_W'(r));
    end
  end

  assign o_w_ready = w_select & {NUM_REQ{w_slice_ready}};
  assign w_take = ((i_w_valid & o_w_ready) != '0);
  assign w_last = (w_beat_r == order_head.beats_m1);
  assign order_pop = w_take && w_last;

  always_comb begin
    w_in = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (w_select[r]) begin
        w_in.data = i_w[r].data;
        w_in.strb = i_w[r].strb;
      end
    end
    w_in.last = w_last;
  end

  always_comb begin
    w_beat_nxt = w_beat_r;
    if (w_take) begin
      w_beat_nxt = w_last ? '0 : w_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else begin
      w_beat_r <= w_beat_nxt;
    end
  end

  // registered W channel
  tmc_reg_slice #(
      .WIDTH($bits(w_out_t))
  ) u_w_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (w_take),
      .o_in_ready (w_slice_ready),
      .i_in_data  (w_in),
      .o_out_valid(o_axi_wvalid),
      .i_out_ready(i_axi_wready),
      .o_out_data (w_out)
  );

  assign o_axi_wdata = w_out.data;
  assign o_axi_wstrb = w_out.strb;
  assign o_axi_wlast = w_out.last;

  // B input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) begin
      b_id_r   <= i_axi_bid;
      b_resp_r <= axi_resp_e'(i_axi_bresp);
    end
  end

  assign o_axi_bready = run_r;

  // per-ID job and beat index tags, pushed at grant and popped by the response
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_tags
    assign tag_pop[r] = b_valid_r && (b_id_r == AXI_ID_W'(r));
    assign tag_in[r].job = i_aw[r].job;
    assign tag_in[r].beat_idx = i_aw[r].beat_idx;

    tmc_fifo #(
        .WIDTH($bits(tag_t)),
        .DEPTH(PER_ID_MAX)
    ) u_tags (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (1'b0),
        .i_in_valid (grant[r]),
        .o_in_ready (tag_room[r]),
        .i_in_data  (tag_in[r]),
        .o_out_valid(tag_held[r]),
        .i_out_ready(tag_pop[r]),
        .o_out_data (tag_head[r]),
        .o_count    (tag_count[r])
    );

    assign o_idle[r] = !tag_held[r];
  end

  always_comb begin
    b_job = '0;
    b_beat_idx = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      b_job |= tag_head[r].job & {JOB_W{tag_pop[r]}};
      b_beat_idx |= tag_head[r].beat_idx & {BEAT_IDX_W{tag_pop[r]}};
    end
  end

  assign o_b_valid = tag_pop;
  assign o_b_job = b_job;
  assign o_b_resp = b_resp_r;
  assign o_b_beat_idx = b_beat_idx;

  // bursts granted and not yet answered
  always_comb begin
    total_nxt = total_r;
    if (issue && !b_valid_r) begin
      total_nxt = total_r + 1'b1;
    end else if (b_valid_r && !issue) begin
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

  // per-job write bursts of the lanes, from grant to response
  assign busy_inc = issue && !eligible[REQ_CTL];
  assign busy_inc_job = i_aw[grant_idx].job;
  assign busy_dec = b_valid_r && (b_id_r != AXI_ID_W'(REQ_CTL));

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      busy_count_nxt[j] = busy_count_r[j]
          + TOTAL_COUNT_W'(busy_inc && busy_inc_job == JOB_W'(j))
          - TOTAL_COUNT_W'(busy_dec && b_job == JOB_W'(j));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        busy_count_r[j] <= '0;
      end
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        busy_count_r[j] <= busy_count_nxt[j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      o_job_wr_busy[j] = (busy_count_r[j] != '0);
    end
  end

`ifndef SYNTHESIS
  // the grant vector places the lanes right above the controller
  initial begin
    assert (REQ_CTL == 0 && REQ_CLANE0 == 1)
    else $fatal(1, "requester numbering changed");
  end

  logic        [TOTAL_COUNT_W-1:0] aw_issued_r   [NUM_REQ];
  logic        [TOTAL_COUNT_W-1:0] issued_at_bid;
  int unsigned                     count_sum;
  int unsigned                     busy_sum;
  wr_req_t     [      NUM_REQ-1:0] aw_packed;
  wr_beat_t    [      NUM_REQ-1:0] w_packed;

  // A packed copy of the requests, because $stable on a net declared inside a
  // generate block misbehaves in one of the simulators.
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      aw_packed[r] = i_aw[r];
      w_packed[r]  = i_w[r];
    end
  end

  // bursts seen on AW and not yet answered on B, for the ID checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        aw_issued_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        aw_issued_r[r] <= aw_issued_r[r]
            + TOTAL_COUNT_W'(o_axi_awvalid && i_axi_awready && o_axi_awid == AXI_ID_W'(r))
            - TOTAL_COUNT_W'(i_axi_bvalid && o_axi_bready && i_axi_bid == AXI_ID_W'(r));
      end
    end
  end

  always_comb begin
    issued_at_bid = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (i_axi_bid == AXI_ID_W'(r)) begin
        issued_at_bid = aw_issued_r[r];
      end
    end
  end

  always_comb begin
    count_sum = 0;
    busy_sum  = 0;
    for (int r = 0; r < NUM_REQ; r++) begin
      count_sum += 32'(tag_count[r]);
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      busy_sum += 32'(busy_count_r[j]);
    end
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req_checks
    a_aw_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_valid[r] && !o_aw_ready[r] |=> i_aw_valid[r] && $stable(
        aw_packed[r]
    ));

    a_w_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_valid[r] && !o_w_ready[r] |=> i_w_valid[r] && $stable(
        w_packed[r]
    ));

    a_aw_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_valid[r] |-> i_aw[r].addr[BEAT_OFS_W-1:0] == '0);

    a_aw_pasid_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_valid[r] && !i_aw[r].pasid.valid |-> i_aw[r].pasid.pasid == '0);

    a_aw_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_valid[r] |-> 4'(i_aw[r].addr[BEAT_OFS_W+:BURST_BEATS_W]) + 4'(i_aw[r].beats_m1)
                        < 4'(MAX_BURST_BEATS));

    a_w_ready_when_pulled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_ready[r] |-> i_w_valid[r]);

    a_w_last_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_valid[r] && o_w_ready[r] |-> i_w[r].last == w_last);

    a_per_id_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tag_count[r]) <= PER_ID_MAX);

    a_no_tag_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop[r] |-> tag_held[r]);

    a_no_tag_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[r] |-> tag_room[r]);
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      aw_out
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      w_out
  ));

  a_aw_in_block_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> o_axi_awaddr[BEAT_OFS_W-1:0] == '0
                      && 9'(o_axi_awaddr[7:0]) + 9'((32'(o_axi_awlen) + 1) * BEAT_BYTES) <= 9'd256);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_aw_ready));

  a_w_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_w_ready));

  a_no_order_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> order_room);

  a_order_within_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= 32'(total_r));

  a_no_order_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_pop |-> order_valid);

  a_total_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_r) <= MAX_WR_OUTSTANDING && 32'(total_r) == count_sum);

  a_busy_matches_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_sum == count_sum - 32'(tag_count[REQ_CTL]));

  a_b_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> issued_at_bid != '0);

  a_no_valid_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |=> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready && o_b_valid == '0
                 && o_aw_ready == '0 && o_w_ready == '0);
`endif

endmodule
