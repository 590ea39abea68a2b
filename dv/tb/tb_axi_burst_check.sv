module tb_axi_burst_check (
  tb_axi_if axi
);
  import tmc_pkg::*;

  localparam int ID_COUNT = 2 ** AXI_ID_W;
  localparam int LAST_ID = 8;
  localparam int MAX_LEN = 7;
  localparam int MAX_OUTSTANDING = 32;
  localparam int MAX_PER_ID = 8;
  localparam int SLOTS = 32;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SEQ_W = 32;
  localparam int RING = 64;
  localparam int RING_W = $clog2(RING);
  localparam int COUNT_W = SLOT_W + 1;
  localparam int TOTAL_W = SLOT_W + 2;
  localparam logic signed [SEQ_W-1:0] MOST_AHEAD = SEQ_W'(-RING);

  logic clk;
  logic rst_n;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign clk = axi.clk;
  assign rst_n = axi.rst_n;
  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire = axi.rvalid && axi.rready;
  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign b_fire = axi.bvalid && axi.bready;

  // open reads per id
  logic [7:0] rd_len[ID_COUNT][SLOTS];
  logic [SLOT_W-1:0] rd_head[ID_COUNT];
  logic [SLOT_W-1:0] rd_tail[ID_COUNT];
  logic [COUNT_W-1:0] rd_open[ID_COUNT];
  logic [7:0] rd_beat[ID_COUNT];
  logic [TOTAL_W-1:0] rd_total;

  // write bursts are numbered in AW order, and W bursts in WLAST order
  logic [SEQ_W-1:0] aw_seq;
  logic [SEQ_W-1:0] w_seq;
  logic [7:0] w_beat;
  logic [7:0] aw_len_ring[RING];
  logic [7:0] w_len_ring[RING];

  // open writes per id, by AW number
  logic [SEQ_W-1:0] wr_number[ID_COUNT][SLOTS];
  logic [SLOT_W-1:0] wr_head[ID_COUNT];
  logic [SLOT_W-1:0] wr_tail[ID_COUNT];
  logic [COUNT_W-1:0] wr_open[ID_COUNT];
  logic [TOTAL_W-1:0] wr_total;

  // read bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < ID_COUNT; id++) begin
        rd_head[id] <= '0;
        rd_tail[id] <= '0;
        rd_open[id] <= '0;
        rd_beat[id] <= '0;
      end
      rd_total <= '0;
    end else begin
      if (ar_fire) begin
        rd_len[axi.arid][rd_tail[axi.arid]] <= axi.arlen;
        rd_tail[axi.arid] <= rd_tail[axi.arid] + 1'b1;
      end

      if (r_fire && rd_open[axi.rid] != 0) begin
        if (axi.rlast) begin
          rd_head[axi.rid] <= rd_head[axi.rid] + 1'b1;
          rd_beat[axi.rid] <= '0;
        end else begin
          rd_beat[axi.rid] <= rd_beat[axi.rid] + 1'b1;
        end
      end

      for (int id = 0; id < ID_COUNT; id++) begin
        rd_open[id] <= rd_open[id] + COUNT_W'(ar_fire && axi.arid == AXI_ID_W'(id))
                       - COUNT_W'(r_fire && axi.rlast && axi.rid == AXI_ID_W'(id)
                                  && rd_open[id] != 0);
      end
      rd_total <= rd_total + TOTAL_W'(ar_fire)
                  - TOTAL_W'(r_fire && axi.rlast && rd_open[axi.rid] != 0);
    end
  end

  // write bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seq <= '0;
      w_seq <= '0;
      w_beat <= '0;
      for (int id = 0; id < ID_COUNT; id++) begin
        wr_head[id] <= '0;
        wr_tail[id] <= '0;
        wr_open[id] <= '0;
      end
      wr_total <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_ring[aw_seq[RING_W-1:0]] <= axi.awlen;
        aw_seq <= aw_seq + 1'b1;
        wr_number[axi.awid][wr_tail[axi.awid]] <= aw_seq;
        wr_tail[axi.awid] <= wr_tail[axi.awid] + 1'b1;
      end

      if (w_fire) begin
        if (axi.wlast) begin
          w_len_ring[w_seq[RING_W-1:0]] <= w_beat;
          w_seq <= w_seq + 1'b1;
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end

      if (b_fire && wr_open[axi.bid] != 0) begin
        wr_head[axi.bid] <= wr_head[axi.bid] + 1'b1;
      end

      for (int id = 0; id < ID_COUNT; id++) begin
        wr_open[id] <= wr_open[id] + COUNT_W'(aw_fire && axi.awid == AXI_ID_W'(id))
                       - COUNT_W'(b_fire && axi.bid == AXI_ID_W'(id) && wr_open[id] != 0);
      end
      wr_total <= wr_total + TOTAL_W'(aw_fire)
                  - TOTAL_W'(b_fire && wr_open[axi.bid] != 0);
    end
  end

  // views for the properties
  logic r_open;
  logic r_last_due;
  logic signed [SEQ_W-1:0] aw_ahead;
  logic w_has_aw;
  logic [7:0] w_len;
  logic aw_w_done;
  logic aw_w_started;
  logic b_open;
  logic b_w_done;

  always_comb begin
    r_open = rd_open[axi.rid] != 0;
    r_last_due = rd_beat[axi.rid] == rd_len[axi.rid][rd_head[axi.rid]];

    // AWs still waiting for their last W beat, or W bursts ahead of their AW when negative
    aw_ahead = $signed(aw_seq - w_seq);
    w_has_aw = aw_ahead > 0 || aw_ahead == 0 && aw_fire;
    w_len = aw_ahead > 0 ? aw_len_ring[w_seq[RING_W-1:0]] : axi.awlen;
    aw_w_done = aw_ahead < 0;
    aw_w_started = aw_ahead == 0;

    b_open = wr_open[axi.bid] != 0;
    b_w_done = $signed(w_seq - wr_number[axi.bid][wr_head[axi.bid]]) > 0;
  end

  // memory side
  property r_on_open_burst;
    @(posedge clk) disable iff (!rst_n) r_fire |-> r_open;
  endproperty

  property r_last_on_last_beat;
    @(posedge clk) disable iff (!rst_n) r_fire && r_open |-> axi.rlast == r_last_due;
  endproperty

  property b_on_open_burst;
    @(posedge clk) disable iff (!rst_n) b_fire |-> b_open;
  endproperty

  property b_after_last_w;
    @(posedge clk) disable iff (!rst_n) b_fire && b_open |-> b_w_done;
  endproperty

  // responses stop from the second edge of reset, as the engine's requests do
  property responses_quiet_in_reset;
    @(posedge clk) !rst_n && axi.reset_edges != 0 |-> !axi.rvalid && !axi.bvalid;
  endproperty

  // engine side
  property ar_id_assigned;
    @(posedge clk) disable iff (!rst_n) axi.arvalid |-> axi.arid <= AXI_ID_W'(LAST_ID);
  endproperty

  property aw_id_assigned;
    @(posedge clk) disable iff (!rst_n) axi.awvalid |-> axi.awid <= AXI_ID_W'(LAST_ID);
  endproperty

  property reads_in_limit;
    @(posedge clk) disable iff (!rst_n)
      ar_fire |-> rd_total < TOTAL_W'(MAX_OUTSTANDING) && rd_open[axi.arid] < COUNT_W'(MAX_PER_ID);
  endproperty

  property writes_in_limit;
    @(posedge clk) disable iff (!rst_n)
      aw_fire |-> wr_total < TOTAL_W'(MAX_OUTSTANDING) && wr_open[axi.awid] < COUNT_W'(MAX_PER_ID);
  endproperty

  property w_last_on_aw_length;
    @(posedge clk) disable iff (!rst_n) w_fire && w_has_aw |-> axi.wlast == (w_beat == w_len);
  endproperty

  // W may lead its AW, but never past the longest burst the engine issues
  property w_ahead_in_length;
    @(posedge clk) disable iff (!rst_n)
      w_fire && !w_has_aw |-> w_beat < 8'(MAX_LEN) || w_beat == 8'(MAX_LEN) && axi.wlast;
  endproperty

  property aw_matches_w_ahead;
    @(posedge clk) disable iff (!rst_n)
      aw_fire && aw_w_done |-> axi.awlen == w_len_ring[aw_seq[RING_W-1:0]];
  endproperty

  property aw_covers_w_started;
    @(posedge clk) disable iff (!rst_n) aw_fire && aw_w_started |-> axi.awlen >= w_beat;
  endproperty

  // a limit of this checker, not of AXI: W bursts ahead of their AW are kept in the ring
  property w_ahead_tracked;
    @(posedge clk) disable iff (!rst_n) aw_ahead > MOST_AHEAD;
  endproperty

  a_r_on_open_burst: assert property (r_on_open_burst);
  a_r_last_on_last_beat: assert property (r_last_on_last_beat);
  a_b_on_open_burst: assert property (b_on_open_burst);
  a_b_after_last_w: assert property (b_after_last_w);
  a_responses_quiet_in_reset: assert property (responses_quiet_in_reset);
  a_ar_id_assigned: assert property (ar_id_assigned);
  a_aw_id_assigned: assert property (aw_id_assigned);
  a_reads_in_limit: assert property (reads_in_limit);
  a_writes_in_limit: assert property (writes_in_limit);
  a_w_last_on_aw_length: assert property (w_last_on_aw_length);
  a_w_ahead_in_length: assert property (w_ahead_in_length);
  a_aw_matches_w_ahead: assert property (aw_matches_w_ahead);
  a_aw_covers_w_started: assert property (aw_covers_w_started);
  a_w_ahead_tracked: assert property (w_ahead_tracked);

endmodule
