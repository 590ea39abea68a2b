module tmc_clane_pack
  import tmc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // job control
    input logic                i_start,
    input job_id_t             i_job,
    input pasid_t              i_pasid,
    input addr_t               i_dst,
    input logic    [LEN_W-1:0] i_limit,
    input logic                i_release,
    input logic                i_kill,

    // compressed bytes
    input  logic                i_chunk_valid,
    output logic                o_chunk_ready,
    input  logic [  DATA_W-1:0] i_chunk_data,
    input  logic [BEAT_OFS_W:0] i_chunk_count,
    input  logic                i_chunk_end,

    // results
    output logic              o_over,
    output logic              o_stream_done,
    output logic [SIZE_W-1:0] o_size,
    output logic [      31:0] o_stream_crc,
    output logic              o_empty,

    // write bursts
    output logic     o_wr_aw_valid,
    input  logic     i_wr_aw_ready,
    output wr_req_t  o_wr_aw,
    output logic     o_wr_w_valid,
    input  logic     i_wr_w_ready,
    output wr_beat_t o_wr_w
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_OFS_W;
  localparam int unsigned FILL_W = BEAT_OFS_W + 1;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } qentry_t;

  // job state
  logic                         active_r;
  logic                         killed_r;
  logic                         over_r;
  logic                         end_seen_r;
  logic                         flush_pending_r;
  logic                         final_pushed_r;
  logic                         stream_done_r;
  job_id_t                      job_r;
  pasid_t                       pasid_r;
  logic     [        LEN_W-1:0] limit_r;
  logic     [          LEN_W:0] size_r;
  logic     [        LEN_W-1:0] room_r;

  // chunk stage
  logic                         chunk_valid_r;
  logic     [       DATA_W-1:0] chunk_data_r;
  logic     [       FILL_W-1:0] chunk_count_r;
  logic                         chunk_end_r;
  logic                         chunk_take;
  logic                         chunk_consume;
  logic                         chunk_over_r;
  logic                         need_push_r;

  // destination-aligned accumulator
  logic     [     2*DATA_W-1:0] dacc_data_r;
  logic     [     2*STRB_W-1:0] dacc_strb_r;
  logic     [       FILL_W-1:0] dacc_fill_r;
  logic     [  BEAT_ADDR_W-1:0] dacc_addr_r;

  // stream-aligned accumulator for the stream crc
  logic     [     2*DATA_W-1:0] cacc_data_r;
  logic     [       FILL_W-1:0] cacc_fill_r;

  // crc
  logic                         crc_data_valid_r;
  logic     [       DATA_W-1:0] crc_data_r;
  logic                         crc_beat_valid_r;
  logic     [             31:0] crc_beat_term_r;
  logic     [             31:0] crc_r;
  logic                         tail_active_r;
  logic     [              2:0] tail_step_r;
  logic     [       DATA_W-1:0] tail_data_r;
  logic     [   BEAT_OFS_W-1:0] tail_len_r;

  // output queue
  // data and strobes in separate arrays, each within the flop limit
  logic     [       DATA_W-1:0] queue_data_r     [QUEUE_DEPTH];
  logic     [         STRB_W:0] queue_ctrl_r     [QUEUE_DEPTH];
  logic     [          PTR_W:0] wr_ptr_r;
  logic     [          PTR_W:0] commit_ptr_r;
  logic     [          PTR_W:0] rd_ptr_r;
  logic                         aw_valid_r;
  logic     [BURST_BEATS_W-1:0] aw_beats_m1_r;
  logic     [          PTR_W:0] aw_beats_r;
  logic     [  BEAT_ADDR_W-1:0] dst_beat_r;
  logic     [   BEAT_IDX_W-1:0] aw_offset_r;
  logic     [   BEAT_IDX_W-1:0] aw_beat_idx_r;
  logic                         w_valid_r;
  (* keep *)
  wr_beat_t                     w_r;
  (* keep *)
  wr_beat_t                     w_port_r;
  logic     [          PTR_W:0] queue_count;
  logic     [          PTR_W:0] queue_pending;
  logic     [          PTR_W:0] queue_room;

  assign queue_count = wr_ptr_r - rd_ptr_r;
  assign queue_pending = wr_ptr_r - commit_ptr_r;
  assign queue_room = (PTR_W + 1)'(QUEUE_DEPTH) - queue_count;

  // chunk stage
  logic chunk_over;
  logic [LEN_W:0] size_nxt;
  logic [FILL_W:0] dacc_total;
  logic [FILL_W:0] cacc_total;
  logic need_push;
  logic push_two;

  assign size_nxt = size_r + (LEN_W + 1)'(chunk_count_r);
  assign chunk_over = chunk_over_r;
  assign dacc_total = (FILL_W + 1)'(dacc_fill_r) + (FILL_W + 1)'(chunk_count_r);
  assign cacc_total = (FILL_W + 1)'(cacc_fill_r) + (FILL_W + 1)'(chunk_count_r);
  assign push_two = chunk_end_r && (dacc_total > (FILL_W + 1)'(BEAT_BYTES));
  assign need_push = need_push_r;

  // a chunk waits for queue room
  assign chunk_consume = chunk_valid_r && active_r && !flush_pending_r &&
                         (killed_r || over_r || chunk_over ||
                          ((!need_push || queue_room != '0) && !tail_active_r));
  assign chunk_take = chunk_consume && !killed_r && !over_r && !chunk_over;
  assign o_chunk_ready = (!chunk_valid_r || chunk_consume) && active_r && !end_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      chunk_data_r  <= '0;
      chunk_count_r <= '0;
      chunk_end_r   <= 1'b0;
    end else if (i_start || i_kill) begin
      chunk_valid_r <= 1'b0;
    end else if (o_chunk_ready) begin
      chunk_valid_r <= i_chunk_valid;
      chunk_data_r  <= i_chunk_data;
      chunk_count_r <= i_chunk_count;
      chunk_end_r   <= i_chunk_end;
    end else if (chunk_consume) begin
      chunk_valid_r <= 1'b0;
    end
  end

  // chunk bytes placed at the fill point of each accumulator
  logic [2*DATA_W-1:0] dacc_place;
  logic [2*STRB_W-1:0] dacc_place_strb;
  logic [2*DATA_W-1:0] cacc_place;
  logic [2*STRB_W-1:0] cacc_place_strb;
  logic [2*DATA_W-1:0] dacc_merged;
  logic [2*STRB_W-1:0] dacc_merged_strb;
  logic [2*DATA_W-1:0] cacc_merged;
  logic [2*STRB_W-1:0] count_mask;

  assign count_mask = (2 * STRB_W)'((64'd1 << chunk_count_r) - 64'd1);
  assign dacc_place = {{DATA_W{1'b0}}, chunk_data_r} << (8 * dacc_fill_r);
  assign dacc_place_strb = count_mask << dacc_fill_r;
  assign cacc_place = {{DATA_W{1'b0}}, chunk_data_r} << (8 * cacc_fill_r);
  assign cacc_place_strb = count_mask << cacc_fill_r;

  always_comb begin
    for (int lane = 0; lane < 2 * STRB_W; lane++) begin
      dacc_merged[8*lane+:8] = dacc_place_strb[lane] ? dacc_place[8*lane+:8] :
                               dacc_data_r[8*lane+:8];
      cacc_merged[8*lane+:8] = cacc_place_strb[lane] ? cacc_place[8*lane+:8] :
                               cacc_data_r[8*lane+:8];
    end
  end

  assign dacc_merged_strb = dacc_strb_r | dacc_place_strb;

  // queue push
  logic push_valid;
  qentry_t push_entry;

  always_comb begin
    push_valid = 1'b0;
    push_entry.data = dacc_merged[DATA_W-1:0];
    push_entry.strb = dacc_merged_strb[STRB_W-1:0];
    push_entry.last = (dacc_addr_r[BURST_BEATS_W-1:0] == '1);
    if (flush_pending_r) begin
      push_valid = (queue_room != '0) && !killed_r;
      push_entry.data = dacc_data_r[DATA_W-1:0];
      push_entry.strb = dacc_strb_r[STRB_W-1:0];
      push_entry.last = 1'b1;
    end else if (chunk_take && need_push) begin
      push_valid = 1'b1;
      if (chunk_end_r && !push_two) begin
        push_entry.last = 1'b1;
      end
    end
  end

  // accumulators and job state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      killed_r <= 1'b0;
      over_r <= 1'b0;
      end_seen_r <= 1'b0;
      flush_pending_r <= 1'b0;
      final_pushed_r <= 1'b0;
      job_r <= '0;
      pasid_r <= '0;
      limit_r <= '0;
      size_r <= '0;
      room_r <= '0;
      dacc_data_r <= '0;
      dacc_strb_r <= '0;
      dacc_fill_r <= '0;
      dacc_addr_r <= '0;
      cacc_data_r <= '0;
      cacc_fill_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      killed_r <= 1'b0;
      over_r <= 1'b0;
      end_seen_r <= 1'b0;
      flush_pending_r <= 1'b0;
      final_pushed_r <= 1'b0;
      job_r <= i_job;
      pasid_r <= i_pasid;
      limit_r <= i_limit;
      size_r <= '0;
      room_r <= i_limit;
      dacc_data_r <= '0;
      dacc_strb_r <= '0;
      dacc_fill_r <= FILL_W'(i_dst[BEAT_OFS_W-1:0]);
      dacc_addr_r <= i_dst[ADDR_W-1:BEAT_OFS_W];
      cacc_data_r <= '0;
      cacc_fill_r <= '0;
    end else if (i_kill) begin
      killed_r <= 1'b1;
      flush_pending_r <= 1'b0;
    end else begin
      if (chunk_consume && !killed_r && !over_r && chunk_over) begin
        over_r <= 1'b1;
      end
      if (chunk_take) begin
        size_r <= size_nxt;
        room_r <= room_r - LEN_W'(chunk_count_r);
        end_seen_r <= chunk_end_r;
        if (dacc_total >= (FILL_W + 1)'(BEAT_BYTES)) begin
          dacc_data_r <= {{DATA_W{1'b0}}, dacc_merged[2*DATA_W-1:DATA_W]};
          dacc_strb_r <= {{STRB_W{1'b0}}, dacc_merged_strb[2*STRB_W-1:STRB_W]};
          dacc_fill_r <= FILL_W'(dacc_total - (FILL_W + 1)'(BEAT_BYTES));
          dacc_addr_r <= dacc_addr_r + 1'b1;
        end else begin
          dacc_data_r <= dacc_merged;
          dacc_strb_r <= dacc_merged_strb;
          dacc_fill_r <= FILL_W'(dacc_total);
        end
        if (cacc_total >= (FILL_W + 1)'(BEAT_BYTES)) begin
          cacc_data_r <= {{DATA_W{1'b0}}, cacc_merged[2*DATA_W-1:DATA_W]};
          cacc_fill_r <= FILL_W'(cacc_total - (FILL_W + 1)'(BEAT_BYTES));
        end else begin
          cacc_data_r <= cacc_merged;
          cacc_fill_r <= FILL_W'(cacc_total);
        end
        if (chunk_end_r) begin
          flush_pending_r <= push_two;
          final_pushed_r  <= !push_two;
        end
      end
      if (flush_pending_r && push_valid) begin
        flush_pending_r <= 1'b0;
        final_pushed_r <= 1'b1;
        dacc_addr_r <= dacc_addr_r + 1'b1;
      end
    end
  end

  // stream crc: full beats through a three-stage step, then the tail in halving pieces
  logic [31:0] beat_data_term;
  logic [31:0] beat_state_term;
  logic        crc_beat_in;
  logic        tail_start;

  assign crc_beat_in = chunk_take && (cacc_total >= (FILL_W + 1)'(BEAT_BYTES));
  assign tail_start = end_seen_r && !tail_active_r && !stream_done_r && !crc_data_valid_r &&
                      !crc_beat_valid_r && !killed_r;

  tmc_clane_crc #(
      .BYTES(BEAT_BYTES)
  ) u_crc_beat (
      .i_data      (crc_data_r),
      .i_state     (crc_r),
      .o_data_term (beat_data_term),
      .o_state_term(beat_state_term)
  );

  logic [31:0] tail_data_term [5];
  logic [31:0] tail_state_term[5];

  tmc_clane_crc #(
      .BYTES(16)
  ) u_crc_16 (
      .i_data      (tail_data_r[127:0]),
      .i_state     (crc_r),
      .o_data_term (tail_data_term[4]),
      .o_state_term(tail_state_term[4])
  );

  tmc_clane_crc #(
      .BYTES(8)
  ) u_crc_8 (
      .i_data      (tail_data_r[63:0]),
      .i_state     (crc_r),
      .o_data_term (tail_data_term[3]),
      .o_state_term(tail_state_term[3])
  );

  tmc_clane_crc #(
      .BYTES(4)
  ) u_crc_4 (
      .i_data      (tail_data_r[31:0]),
      .i_state     (crc_r),
      .o_data_term (tail_data_term[2]),
      .o_state_term(tail_state_term[2])
  );

  tmc_clane_crc #(
      .BYTES(2)
  ) u_crc_2 (
      .i_data      (tail_data_r[15:0]),
      .i_state     (crc_r),
      .o_data_term (tail_data_term[1]),
      .o_state_term(tail_state_term[1])
  );

  tmc_clane_crc #(
      .BYTES(1)
  ) u_crc_1 (
      .i_data      (tail_data_r[7:0]),
      .i_state     (crc_r),
      .o_data_term (tail_data_term[0]),
      .o_state_term(tail_state_term[0])
  );

  logic        tail_take;
  logic [31:0] tail_crc;

  always_comb begin
    tail_take = 1'b0;
    tail_crc  = crc_r;
    case (tail_step_r)
      3'd4: begin
        tail_take = tail_len_r[4];
        tail_crc  = tail_state_term[4] ^ tail_data_term[4];
      end
      3'd3: begin
        tail_take = tail_len_r[3];
        tail_crc  = tail_state_term[3] ^ tail_data_term[3];
      end
      3'd2: begin
        tail_take = tail_len_r[2];
        tail_crc  = tail_state_term[2] ^ tail_data_term[2];
      end
      3'd1: begin
        tail_take = tail_len_r[1];
        tail_crc  = tail_state_term[1] ^ tail_data_term[1];
      end
      3'd0: begin
        tail_take = tail_len_r[0];
        tail_crc  = tail_state_term[0] ^ tail_data_term[0];
      end
      default: begin
        tail_take = 1'b0;
        tail_crc  = crc_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_data_valid_r <= 1'b0;
      crc_data_r <= '0;
      crc_beat_valid_r <= 1'b0;
      crc_beat_term_r <= '0;
      crc_r <= CRC_INIT;
      tail_active_r <= 1'b0;
      tail_step_r <= '0;
      tail_data_r <= '0;
      tail_len_r <= '0;
      stream_done_r <= 1'b0;
    end else if (i_start) begin
      crc_data_valid_r <= 1'b0;
      crc_beat_valid_r <= 1'b0;
      crc_r <= CRC_INIT;
      tail_active_r <= 1'b0;
      stream_done_r <= 1'b0;
    end else if (i_kill) begin
      crc_data_valid_r <= 1'b0;
      crc_beat_valid_r <= 1'b0;
      tail_active_r <= 1'b0;
    end else begin
      crc_data_valid_r <= crc_beat_in;
      if (crc_beat_in) begin
        crc_data_r <= cacc_merged[DATA_W-1:0];
      end
      crc_beat_valid_r <= crc_data_valid_r;
      crc_beat_term_r  <= beat_data_term;
      if (crc_beat_valid_r) begin
        crc_r <= beat_state_term ^ crc_beat_term_r;
      end
      if (tail_start) begin
        tail_active_r <= 1'b1;
        tail_step_r <= 3'd4;
        tail_data_r <= cacc_data_r[DATA_W-1:0];
        tail_len_r <= cacc_fill_r[BEAT_OFS_W-1:0];
      end else if (tail_active_r) begin
        if (tail_take) begin
          crc_r <= tail_crc;
          tail_data_r <= tail_data_r >> (8 << tail_step_r);
        end
        if (tail_step_r == '0) begin
          tail_active_r <= 1'b0;
          stream_done_r <= 1'b1;
        end else begin
          tail_step_r <= tail_step_r - 1'b1;
        end
      end
    end
  end

  // bursts end at a 256-byte boundary or at the last beat
  logic [PTR_W:0] block_left;
  logic [PTR_W:0] burst_beats;
  logic offer;
  logic [BURST_BEATS_W-1:0] aw_block_beat;

  assign aw_block_beat = dst_beat_r[BURST_BEATS_W-1:0] + aw_offset_r[BURST_BEATS_W-1:0];
  assign block_left = (PTR_W + 1)'(MAX_BURST_BEATS) - (PTR_W + 1)'(aw_block_beat);
  assign burst_beats = (queue_pending < block_left) ? queue_pending : block_left;
  assign offer = active_r && i_release && !killed_r && !over_r && !aw_valid_r &&
                 queue_pending != '0 && (queue_pending >= block_left || final_pushed_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_beats_m1_r <= '0;
      aw_beats_r <= '0;
      dst_beat_r <= '0;
      aw_offset_r <= '0;
      aw_beat_idx_r <= '0;
      commit_ptr_r <= '0;
    end else begin
      if (i_start) begin
        dst_beat_r  <= i_dst[ADDR_W-1:BEAT_OFS_W];
        aw_offset_r <= '0;
      end
      if (aw_valid_r && i_wr_aw_ready) begin
        aw_valid_r   <= 1'b0;
        commit_ptr_r <= commit_ptr_r + aw_beats_r;
        aw_offset_r  <= aw_offset_r + BEAT_IDX_W'(aw_beats_r);
      end else if (offer && !i_start && !i_kill) begin
        aw_valid_r <= 1'b1;
        aw_beat_idx_r <= aw_offset_r;
        aw_beats_r <= burst_beats;
        aw_beats_m1_r <= BURST_BEATS_W'(burst_beats - 1'b1);
      end
    end
  end

  // queue pointers and w register
  // The w register is loaded ahead of the burst's grant, so the first beat is
  // ready in the cycle the write engine starts pulling. A preloaded beat stays
  // hidden until its burst is committed, and a kill drops it unless its burst
  // was already offered, in which case it goes out with no strobes.
  logic           w_committed;
  logic           w_take;
  logic           w_load;
  logic [PTR_W:0] keep_ptr;
  logic [PTR_W:0] load_limit;

  assign w_committed = w_valid_r && (rd_ptr_r != commit_ptr_r + 1'b1);
  assign w_take = w_committed && i_wr_w_ready;
  assign keep_ptr = commit_ptr_r + (aw_valid_r ? aw_beats_r : '0);
  assign load_limit = i_kill ? keep_ptr : wr_ptr_r;
  assign w_load = (rd_ptr_r != load_limit) && (!w_valid_r || w_take);

  wr_beat_t w_nxt;

  always_comb begin
    w_nxt = w_r;
    if (w_load) begin
      w_nxt.data = queue_data_r[rd_ptr_r[PTR_W-1:0]];
      w_nxt.strb = (killed_r || i_kill) ? '0 : queue_ctrl_r[rd_ptr_r[PTR_W-1:0]][STRB_W:1];
      w_nxt.last = queue_ctrl_r[rd_ptr_r[PTR_W-1:0]][0];
    end else if (i_kill && w_valid_r && !w_committed && aw_valid_r) begin
      w_nxt.strb = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      w_valid_r <= 1'b0;
    end else begin
      if (i_kill) begin
        wr_ptr_r <= keep_ptr;
      end else if (push_valid && !i_start) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (w_load) begin
        rd_ptr_r  <= rd_ptr_r + 1'b1;
        w_valid_r <= 1'b1;
      end else if (i_kill && w_valid_r && !w_committed) begin
        if (!aw_valid_r) begin
          rd_ptr_r  <= rd_ptr_r - 1'b1;
          w_valid_r <= 1'b0;
        end
      end else if (w_take) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  // The port copy holds through its twin, so its flops drive the port
  // inverter alone. The attributes on both keep synthesis from joining them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_r <= '0;
      w_port_r <= '0;
    end else begin
      w_r <= w_nxt;
      w_port_r <= w_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_valid && !i_start && !i_kill) begin
      queue_data_r[wr_ptr_r[PTR_W-1:0]] <= push_entry.data;
      queue_ctrl_r[wr_ptr_r[PTR_W-1:0]] <= {push_entry.strb, push_entry.last};
    end
  end

  assign o_over = over_r;
  assign o_stream_done = stream_done_r;
  assign o_size = SIZE_W'(size_r);
  assign o_stream_crc = ~crc_r;
  assign o_empty = (rd_ptr_r == wr_ptr_r) && !w_valid_r && !aw_valid_r;

  assign o_wr_aw_valid = aw_valid_r;
  // The address sum is registered every cycle. A burst is offered at the
  // earliest two cycles after the offset last moved, so the sum is current.
  logic [BEAT_ADDR_W-1:0] aw_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_addr_r <= '0;
    end else begin
      aw_addr_r <= dst_beat_r + BEAT_ADDR_W'(aw_offset_r);
    end
  end

  assign o_wr_aw.job = job_r;
  assign o_wr_aw.pasid = pasid_r;
  assign o_wr_aw.addr = {aw_addr_r, BEAT_OFS_W'(0)};
  assign o_wr_aw.beats_m1 = aw_beats_m1_r;
  assign o_wr_aw.beat_idx = aw_beat_idx_r;
  assign o_wr_w_valid = w_committed;
  assign o_wr_w = w_port_r;

  // The room and push checks of a chunk are worked out as it is loaded, from
  // the room and fill that the chunk before leaves, to keep them off the ready
  // path back into the encoder.
  logic [LEN_W-1:0] room_after;
  logic [ FILL_W:0] dacc_fill_after;

  assign room_after = chunk_take ? room_r - LEN_W'(chunk_count_r) : room_r;
  assign dacc_fill_after = !chunk_take ? (FILL_W + 1)'(dacc_fill_r) :
      (dacc_total >= (FILL_W + 1)'(BEAT_BYTES)) ? dacc_total - (FILL_W + 1)'(BEAT_BYTES) : dacc_total;

  always_ff @(posedge i_clk) begin
    if (o_chunk_ready) begin
      chunk_over_r <= LEN_W'(i_chunk_count) > room_after;
      need_push_r  <= (dacc_fill_after + (FILL_W + 1)'(i_chunk_count) >= (FILL_W + 1)'(BEAT_BYTES)) ||
                      i_chunk_end;
    end
  end

`ifndef SYNTHESIS
  a_chunk_checks_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_valid_r |->
    chunk_over_r == (LEN_W'(chunk_count_r) > room_r) &&
    need_push_r == ((dacc_total >= (FILL_W + 1)'(BEAT_BYTES)) || chunk_end_r));

  addr_t                   check_dst_r;
  logic  [BEAT_ADDR_W-1:0] check_next_r;
  logic  [BEAT_ADDR_W-1:0] check_beat_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      check_dst_r  <= i_dst;
      check_next_r <= i_dst[ADDR_W-1:BEAT_OFS_W];
    end else if (w_load) begin
      check_beat_r <= check_next_r;
      check_next_r <= check_next_r + 1'b1;
    end else if (i_kill && w_valid_r && !w_committed && !aw_valid_r) begin
      check_next_r <= check_beat_r;
    end
  end

  function automatic logic strobes_inside(input logic [STRB_W-1:0] strb,
                                          input logic [BEAT_ADDR_W-1:0] beat, input addr_t dst,
                                          input logic [LEN_W-1:0] limit);
    logic [ADDR_W:0] byte_addr;
    for (int lane = 0; lane < STRB_W; lane++) begin
      byte_addr = {1'b0, beat, BEAT_OFS_W'(lane)};
      if (strb[lane] && (byte_addr < {1'b0, dst} || byte_addr >= {1'b0, dst} + (ADDR_W + 1)'(limit))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_strobes_inside_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_w_valid |-> strobes_inside(
      o_wr_w.strb, check_beat_r, check_dst_r, limit_r
  ));

  a_aw_addr_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> aw_addr_r == dst_beat_r + BEAT_ADDR_W'(aw_offset_r));

  a_aw_beat_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> aw_beat_idx_r == aw_offset_r &&
    BEAT_ADDR_W'(aw_beat_idx_r) == aw_addr_r - dst_beat_r);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid && !i_wr_aw_ready |=> o_wr_aw_valid && $stable(
      o_wr_aw
  ));

  a_w_port_twin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_port_r == w_r);

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_w_valid && !i_wr_w_ready |=> o_wr_w_valid && $stable(
      o_wr_w
  ));

  a_aw_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> 32'(o_wr_aw.addr[7:5]) + 32'(o_wr_aw.beats_m1) < MAX_BURST_BEATS);

  a_aw_beats_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> aw_beats_r <= queue_pending);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= QUEUE_DEPTH);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && !i_kill && !i_start |-> queue_room != '0);

  a_size_in_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    size_r <= {1'b0, limit_r} && size_r + (LEN_W + 1)'(room_r) == {1'b0, limit_r});
`endif

endmodule
