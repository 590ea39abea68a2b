module tmc_dlane
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
#(
    // the lane number is set by the top level and not needed inside
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_job_valid,
    input  djob_t   i_job,
    output logic    o_job_ready,
    output logic    o_idle,
    input  logic    i_stop_valid,
    input  job_id_t i_stop_job,

    output logic       o_err_valid,
    output job_err_t   o_err,
    output logic       o_done_valid,
    output lane_done_t o_done,

    output logic     o_rd_req_valid,
    output rd_req_t  o_rd_req,
    input  logic     i_rd_req_ready,
    input  logic     i_rd_beat_valid,
    input  rd_beat_t i_rd_beat,

    output logic     o_wr_aw_valid,
    output wr_req_t  o_wr_aw,
    input  logic     i_wr_aw_ready,
    output logic     o_wr_w_valid,
    output wr_beat_t o_wr_w,
    input  logic     i_wr_w_ready,

    output logic o_ecc_corr,
    output logic o_dict_drop
);

  typedef enum logic [2:0] {
    LS_IDLE       = 3'd0,
    LS_START      = 3'd1,
    LS_RUN        = 3'd2,
    LS_CHECK      = 3'd3,
    LS_DRAIN      = 3'd4,
    LS_DONE       = 3'd5,
    LS_LOAD_START = 3'd6,
    LS_LOAD       = 3'd7
  } lstate_e;

  lstate_e                         state_r;
  djob_t                           job_r;
  logic       [        SIZE_W-1:0] page_size;
  logic                            stop_hit;
  logic                            stopped_r;
  logic                            err_seen_r;
  status_e                         err_status_r;
  logic       [               3:0] err_detail_r;
  status_e                         done_status;
  lane_done_t                      done_r;
  logic                            done_valid_r;
  logic       [              31:0] progress_r;
  logic                            start;
  logic                            drain;

  // dictionary held in copy A and its load
  logic                            held_r;
  dict_cfg_t                       held_cfg_r;
  logic                            need_load;
  logic                            load_r;
  logic                            load_job_r;
  logic                            load_start;
  logic                            loading;
  logic                            load_take;
  logic                            load_done;
  logic       [    RD_BEATS_W-1:0] load_beats_r;
  logic                            load_wr;
  logic       [    LINE_IDX_W-1:0] load_line;
  logic       [    LINE_IDX_W-1:0] load_first;
  logic       [    RD_BEATS_W-1:0] load_total;
  logic       [        SIZE_W-1:0] dict_bytes;
  addr_t                           dict_addr;
  addr_t                           rd_src_addr;
  logic       [         LEN_W-1:0] rd_src_len;
  logic                            dict_drop_r;
  logic                            drop_nxt;
  logic                            ecc_dict;

  // unit wiring
  logic                            arrive_valid;
  logic       [        DATA_W-1:0] arrive_data;
  logic                            rd_err_valid;
  axi_resp_e                       rd_err_resp;
  addr_t                           rd_err_addr;
  logic                            ibuf_valid;
  logic       [        DATA_W-1:0] ibuf_data;
  logic                            ibuf_ready;
  logic                            parse_ready;
  logic                            waiting_memory;
  logic                            rd_idle;
  logic                            seg_room;
  logic                            seg_empty;
  logic       [  PUSH_COUNT_W-1:0] push_count;
  dseg_t                           push_seg        [     SLOTS];
  logic       [         SLOTS-1:0] late_mark;
  logic                            parse_done;
  logic                            parse_err_valid;
  cause_e                          parse_err_cause;
  logic                            parse_starved;
  logic       [         LEN_W-1:0] parse_ip;
  logic                            parse_retract;
  logic       [  SEGQ_COUNT_W-1:0] seg_count;
  dseg_t                           seg_head        [     SLOTS];
  logic       [  PUSH_COUNT_W-1:0] pop_count;
  logic       [WLINES_COUNT_W-1:0] line_free;
  logic       [WLINES_COUNT_W-1:0] wr_line_free;
  logic                            rd_en           [FAR_READS];
  logic       [   BANK_ADDR_W-1:0] rd_even_addr    [FAR_READS];
  logic       [   BANK_ADDR_W-1:0] rd_odd_addr     [FAR_READS];
  logic       [        PAIR_W-1:0] rd_data         [FAR_READS];
  logic       [    PAIR_WORDS-1:0] rd_single       [FAR_READS];
  logic       [    PAIR_WORDS-1:0] rd_double       [FAR_READS];
  logic                            line_valid;
  logic       [    LINE_IDX_W-1:0] line_idx;
  logic       [        LINE_W-1:0] line_data;
  logic       [        PAIR_W-1:0] line_pair;
  logic                            replica;
  logic                            ecc_corr;
  logic                            ecc_corr_r;
  logic                            ecc_err;
  logic                            copy_blocked;
  logic                            copy_idle;
  logic       [        SIZE_W-1:0] copy_op;
  logic                            wr_idle;
  logic       [              31:0] stream_crc;
  logic                            stream_done;
  logic       [              31:0] page_crc;
  logic                            page_busy;

  logic                            new_err;
  status_e                         new_status;
  logic       [               3:0] new_detail;
  logic                            decoded;

  assign page_size = SIZE_W'(page_bytes(job_r.page));
  assign start = (state_r == LS_START);
  assign drain = (state_r == LS_DRAIN);

  // A job with the dictionary flag loads it first when asked to, or when the
  // lane's own copy was dropped or holds another dictionary.
  assign need_load = i_job.dict && (i_job.dict_load || !held_r || held_cfg_r != i_job.dict_cfg);
  assign load_start = (state_r == LS_LOAD_START);
  assign loading = (state_r == LS_LOAD);
  assign dict_bytes = job_r.dict ? SIZE_W'(job_r.dict_cfg.size) << $clog2(DICT_UNIT) : '0;
  assign dict_addr = {job_r.dict_cfg.base, {$clog2(DICT_UNIT) {1'b0}}};
  assign rd_src_addr = load_r ? dict_addr : job_r.src_addr;
  assign rd_src_len = load_r ? LEN_W'(dict_bytes) : job_r.src_len;
  assign load_first = LINE_IDX_W'(0) - LINE_IDX_W'(job_r.dict_cfg.size);
  assign load_total = RD_BEATS_W'(job_r.dict_cfg.size) << 1;
  assign load_take = loading && ibuf_valid;
  assign load_done = loading && (load_beats_r == load_total) && !load_wr && rd_idle;
  assign load_line = load_first + LINE_IDX_W'(load_beats_r >> 1);
  assign stop_hit = i_stop_valid && (i_stop_job == job_r.job) && (state_r != LS_IDLE)
                 && (state_r != LS_DONE);

  // first error of the job, same-cycle errors ranked by status code
  always_comb begin
    new_err = 1'b0;
    new_status = ST_SUCCESS;
    new_detail = '0;
    if (loading && !stopped_r) begin
      if (rd_err_valid) begin
        new_err = 1'b1;
        new_status = ST_RD_ERR;
        new_detail = {2'b00, rd_err_resp};
      end
    end else if (state_r == LS_RUN && !stopped_r) begin
      if (rd_err_valid) begin
        new_err = 1'b1;
        new_status = ST_RD_ERR;
        new_detail = {2'b00, rd_err_resp};
      end else if (ecc_err) begin
        new_err = 1'b1;
        new_status = ST_ECC_ERR;
      end else if (parse_err_valid) begin
        new_err = 1'b1;
        new_status = ST_DECODE_ERR;
        new_detail = parse_err_cause;
      end
    end
  end

  assign decoded = parse_done && seg_empty && copy_idle && (copy_op == page_size) && wr_idle;

  // crc checks after the last byte
  always_comb begin
    if (job_r.stream_crc_en && stream_crc != job_r.stream_crc) begin
      done_status = ST_STREAM_CRC_ERR;
    end else if (page_crc != job_r.page_crc) begin
      done_status = ST_CRC_ERR;
    end else begin
      done_status = ST_SUCCESS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_IDLE;
      job_r <= '0;
      stopped_r <= 1'b0;
      err_seen_r <= 1'b0;
      err_status_r <= ST_SUCCESS;
      err_detail_r <= '0;
      done_r <= '0;
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= 1'b0;
      if (new_err) begin
        err_seen_r   <= 1'b1;
        err_status_r <= new_status;
        err_detail_r <= new_detail;
      end
      if (stop_hit) begin
        stopped_r <= 1'b1;
      end
      case (state_r)
        LS_IDLE: begin
          if (i_job_valid) begin
            job_r <= i_job;
            stopped_r <= 1'b0;
            err_seen_r <= 1'b0;
            state_r <= need_load ? LS_LOAD_START : LS_START;
          end
        end
        LS_LOAD_START: begin
          state_r <= stop_hit ? LS_DRAIN : LS_LOAD;
        end
        LS_LOAD: begin
          if (new_err || stop_hit) begin
            state_r <= LS_DRAIN;
          end else if (load_done) begin
            state_r <= LS_START;
          end
        end
        LS_START: begin
          state_r <= stop_hit ? LS_DRAIN : LS_RUN;
        end
        LS_RUN: begin
          if (new_err || stop_hit) begin
            state_r <= LS_DRAIN;
          end else if (decoded) begin
            state_r <= LS_CHECK;
          end
        end
        LS_CHECK: begin
          if (stop_hit) begin
            state_r <= LS_DRAIN;
          end else if (stream_done && !page_busy) begin
            done_r.job <= job_r.job;
            done_r.status <= done_status;
            done_r.detail <= '0;
            done_r.out_size <= page_size;
            done_r.result <= {stream_crc, page_crc};
            done_valid_r <= 1'b1;
            state_r <= LS_DONE;
          end
        end
        LS_DRAIN: begin
          if (rd_idle && wr_idle) begin
            done_r.job <= job_r.job;
            done_r.status <= err_seen_r ? err_status_r : ST_ABORTED;
            done_r.detail <= err_seen_r ? err_detail_r : '0;
            done_r.out_size <= '0;
            done_r.result <= (err_seen_r && err_status_r == ST_RD_ERR) ? 64'(rd_err_addr) : '0;
            done_valid_r <= 1'b1;
            state_r <= LS_DONE;
          end
        end
        default: begin
          state_r <= LS_IDLE;
        end
      endcase
    end
  end

  // The held flag is cleared when a load starts, because the load overwrites
  // the dictionary lines, and set again only when the load is complete.
  assign drop_nxt = (state_r == LS_IDLE && i_job_valid && i_job.page == PG_64K)
                 || ((load_start || loading) && (new_err || stop_hit))
                 || (new_err && new_status == ST_ECC_ERR && ecc_dict && job_r.dict);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_cfg_r <= '0;
      load_r <= 1'b0;
      load_job_r <= 1'b0;
      load_beats_r <= '0;
      dict_drop_r <= 1'b0;
    end else begin
      dict_drop_r <= drop_nxt;
      if (state_r == LS_IDLE && i_job_valid) begin
        load_r <= need_load;
        load_job_r <= need_load;
        if (need_load || i_job.page == PG_64K) begin
          held_r <= 1'b0;
        end
      end
      if (load_start) begin
        load_beats_r <= '0;
      end else if (load_take) begin
        load_beats_r <= load_beats_r + 1'b1;
      end
      if (load_done) begin
        load_r <= 1'b0;
        held_r <= 1'b1;
        held_cfg_r <= job_r.dict_cfg;
      end
      if (drop_nxt) begin
        held_r <= 1'b0;
      end
    end
  end

  assign o_dict_drop = dict_drop_r;

  assign o_job_ready = (state_r == LS_IDLE);
  assign o_idle = (state_r == LS_IDLE);
  logic     err_valid_r;
  job_err_t err_r;

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  // A corrected error only counts, so its pulse is registered to keep the
  // history RAM and the SECDED decode off the path into the error log.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r <= 1'b0;
    end else begin
      ecc_corr_r <= ecc_corr && (state_r == LS_RUN);
    end
  end

  assign o_ecc_corr = ecc_corr_r;

  // The error report leaves a cycle after the error, to keep the lane's error
  // sources off the path into the job table. The done report follows at
  // least a cycle later, from the drain state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= new_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_err) begin
      err_r.job <= job_r.job;
      err_r.status <= new_status;
      err_r.detail <= new_detail;
    end
  end

  tmc_dibuf u_dibuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start || load_start),
      .i_job           (job_r.job),
      .i_pasid         (job_r.pasid),
      .i_src_addr      (rd_src_addr),
      .i_src_len       (rd_src_len),
      .i_drain         (drain),
      .i_out_always    (loading),
      .o_rd_req_valid  (o_rd_req_valid),
      .o_rd_req        (o_rd_req),
      .i_rd_req_ready  (i_rd_req_ready),
      .i_rd_beat_valid (i_rd_beat_valid),
      .i_rd_beat       (i_rd_beat),
      .o_arrive_valid  (arrive_valid),
      .o_arrive_data   (arrive_data),
      .o_rd_err_valid  (rd_err_valid),
      .o_rd_err_resp   (rd_err_resp),
      .o_rd_err_addr   (rd_err_addr),
      .o_out_valid     (ibuf_valid),
      .o_out_data      (ibuf_data),
      .i_out_ready     (ibuf_ready),
      .o_waiting_memory(waiting_memory),
      .o_rd_idle       (rd_idle)
  );

  assign ibuf_ready = loading || parse_ready;

  tmc_dparse u_dparse (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_halt      (drain || state_r == LS_DONE || load_start || loading),
      .i_head      (job_r.src_addr[BEAT_OFS_W-1:0]),
      .i_src_len   (job_r.src_len),
      .i_page_size (page_size),
      .i_dict_bytes(dict_bytes),
      .i_beat_valid(ibuf_valid && !loading),
      .i_beat_data (ibuf_data),
      .o_beat_ready(parse_ready),
      .i_seg_room  (seg_room),
      .o_push_count(push_count),
      .o_push_seg  (push_seg),
      .o_late_mark (late_mark),
      .o_done      (parse_done),
      .o_err_valid (parse_err_valid),
      .o_err_cause (parse_err_cause),
      .o_starved   (parse_starved),
      .o_ip        (parse_ip),
      .o_retract   (parse_retract)
  );

  tmc_dsegq u_dsegq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (start || drain),
      .i_push_count(push_count),
      .i_push_seg  (push_seg),
      .i_late_mark (late_mark),
      .i_retract   (parse_retract),
      .o_room      (seg_room),
      .o_empty     (seg_empty),
      .o_count     (seg_count),
      .o_head      (seg_head),
      .i_pop_count (pop_count)
  );

  // a verify job writes nothing, so its lines need no room
  assign line_free = job_r.verify ? WLINES_COUNT_W'(WLINES) : wr_line_free;

  tmc_dcopy u_dcopy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_flush       (drain),
      .i_page_size   (page_size),
      .i_dict        (job_r.dict),
      .i_dict_bytes  (dict_bytes),
      .i_seg_count   (seg_count),
      .i_seg         (seg_head),
      .o_pop_count   (pop_count),
      .i_line_free   (line_free),
      .o_replica     (replica),
      .o_rd_en       (rd_en),
      .o_rd_even_addr(rd_even_addr),
      .o_rd_odd_addr (rd_odd_addr),
      .i_rd_data     (rd_data),
      .i_rd_single   (rd_single),
      .i_rd_double   (rd_double),
      .o_line_valid  (line_valid),
      .o_line_idx    (line_idx),
      .o_line_data   (line_data),
      .o_line_pair   (line_pair),
      .o_ecc_corr    (ecc_corr),
      .o_ecc_err     (ecc_err),
      .o_ecc_dict    (ecc_dict),
      .i_load_valid  (load_take),
      .i_load_high   (load_beats_r[0]),
      .i_load_line   (load_line),
      .i_load_data   (ibuf_data),
      .o_load_wr     (load_wr),
      .o_blocked     (copy_blocked),
      .o_idle        (copy_idle),
      .o_op          (copy_op)
  );

  tmc_dobuf u_dobuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (line_valid || load_wr),
      .i_wr_line     (line_idx),
      .i_wr_pair     (line_pair),
      .i_replica     (replica),
      .i_rd_en       (rd_en),
      .i_rd_even_addr(rd_even_addr),
      .i_rd_odd_addr (rd_odd_addr),
      .o_rd_data     (rd_data),
      .o_rd_single   (rd_single),
      .o_rd_double   (rd_double)
  );

  tmc_dwrite u_dwrite (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_job       (job_r.job),
      .i_pasid     (job_r.pasid),
      .i_dst_addr  (job_r.dst_addr),
      .i_drain     (drain),
      .i_line_valid(line_valid && !job_r.verify),
      .i_line_data (line_data),
      .o_line_free (wr_line_free),
      .o_aw_valid  (o_wr_aw_valid),
      .o_aw        (o_wr_aw),
      .i_aw_ready  (i_wr_aw_ready),
      .o_w_valid   (o_wr_w_valid),
      .o_w         (o_wr_w),
      .i_w_ready   (i_wr_w_ready),
      .o_idle      (wr_idle)
  );

  tmc_dcrc u_dcrc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_head       (job_r.src_addr[BEAT_OFS_W-1:0]),
      .i_src_len    (job_r.src_len),
      .i_beat_valid (arrive_valid && !load_r),
      .i_beat_data  (arrive_data),
      .i_line_valid (line_valid),
      .i_line_data  (line_data),
      .o_stream_crc (stream_crc),
      .o_stream_done(stream_done),
      .o_page_crc   (page_crc),
      .o_page_busy  (page_busy)
  );

  // Cycles of the job that do not wait on memory. The parser takes a byte, or
  // the copy engine writes one, in every other cycle, so the count stays
  // within the input length plus the page size plus the pipeline depth. A
  // load counts from its own start and waits on memory whenever no beat is
  // there to take and reads are still out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_start || (start && !load_job_r)) begin
      progress_r <= '0;
    end else if (state_r != LS_IDLE && state_r != LS_DONE
                 && !(parse_starved && waiting_memory)
                 && !(loading && !ibuf_valid && !rd_idle)
                 && !(copy_blocked && !i_wr_w_ready)
                 && !(drain && !rd_idle)) begin
      progress_r <= progress_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [ADDR_W-1:0] page_base;
  assign page_base = job_r.dst_addr;

  // the scheduler hands over only the three page sizes
  a_page_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != LS_IDLE |-> job_r.page inside {PG_4K, PG_16K, PG_64K});

  // in the start cycle the count still holds the last job's cycles, which a
  // 64 KB job can take past the bound of the small job that follows it
  a_cycle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != LS_START && state_r != LS_LOAD_START
    |-> progress_r <= 32'(job_r.src_len) + 32'(page_size) + LANE_DEPTH
                      + (job_r.dict ? 32'(dict_bytes) / BEAT_BYTES + DICT_DEPTH : 0));

  a_input_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != LS_IDLE && state_r != LS_START && !load_r |-> parse_ip <= job_r.src_len);

  a_write_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> (o_wr_aw.addr >= page_base)
                      && (49'(o_wr_aw.addr) + 49'(BURST_BYTES) <= 49'(page_base) + 49'(page_size)));

  a_verify_writes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_r.verify && state_r != LS_IDLE |-> !o_wr_aw_valid && !o_wr_w_valid);

  a_aw_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> o_wr_aw.addr[7:0] == '0 && o_wr_aw.beats_m1 == 3'd7);

  a_done_after_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> rd_idle && wr_idle);

  a_success_reads_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == LS_CHECK |-> rd_idle);

  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_err |-> !err_seen_r);

  a_error_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> !o_done_valid);

  a_rd_req_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid |-> o_rd_req.pasid == job_r.pasid);

  a_wr_aw_pasid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> o_wr_aw.pasid == job_r.pasid);

  a_wr_aw_beat_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_aw_valid |-> (ADDR_W - BEAT_OFS_W)'(o_wr_aw.beat_idx)
                      == o_wr_aw.addr[ADDR_W-1:BEAT_OFS_W] - page_base[ADDR_W-1:BEAT_OFS_W]);

  a_rd_err_addr_in_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && o_done.status == ST_RD_ERR
    |-> o_done.result[63:ADDR_W] == '0
        && o_done.result[ADDR_W-1:0] >= {rd_src_addr[ADDR_W-1:BEAT_OFS_W], {BEAT_OFS_W{1'b0}}}
        && 49'(o_done.result[ADDR_W-1:0]) < 49'(rd_src_addr) + 49'(rd_src_len));

  // the dictionary is read only for a job with the flag, and only its bytes
  a_dict_load_needs_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_r |-> job_r.dict && job_r.dict_cfg.size != '0 && 32'(job_r.dict_cfg.size) <= DICT_UNITS_MAX
               && job_r.page != PG_64K);

  a_dict_read_in_dict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req_valid && load_r
    |-> o_rd_req.addr >= dict_addr
        && 49'(o_rd_req.addr) + 49'(32'(o_rd_req.beats_m1) * BEAT_BYTES + BEAT_BYTES)
           <= 49'(dict_addr) + 49'(dict_bytes));

  a_load_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == LS_START && job_r.dict && job_r.dict_load |-> load_job_r);

  a_dict_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_wr |-> line_idx >= load_first && !line_valid);

  a_load_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading |-> load_beats_r <= load_total);

  a_dict_held_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == LS_RUN && job_r.dict |-> held_r && held_cfg_r == job_r.dict_cfg && !load_r);

  a_job_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && o_job_ready |=> state_r == LS_START || state_r == LS_LOAD_START);
`endif

endmodule
