module tmc_ras
  import tmc_pkg::*;
  import tmc_sched_pkg::*;
#(
    parameter int unsigned CNT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [         31:0] i_cfg_wdog_limit,
    input logic [NUM_LANES-1:0] i_cfg_lane_oos,

    // register window
    input  logic                 i_err_clear,
    input  logic                 i_cnt_ecc_clear,
    input  logic                 i_cnt_parity_clear,
    input  logic                 i_log_ovf_clear,
    input  logic                 i_log_pop,
    output logic [NUM_LANES-1:0] o_lane_busy,
    output logic [NUM_LANES-1:0] o_lane_quiesced,
    output logic                 o_err_pending,
    output logic [         31:0] o_cnt_ecc,
    output logic [         31:0] o_cnt_parity,
    output logic [          4:0] o_log_count,
    output logic                 o_log_overflow,
    output logic [         31:0] o_log_data,

    // lane state and events
    input logic [NUM_CLANES-1:0] i_clane_idle,
    input logic [NUM_DLANES-1:0] i_dlane_idle,
    input logic [NUM_CLANES-1:0] i_cecc_corr,
    input logic [NUM_CLANES-1:0] i_cparity,
    input logic [NUM_DLANES-1:0] i_decc_corr,

    // control side events
    input logic      i_evt_desc_err_valid,
    input queue_id_t i_evt_desc_err_queue,
    input axi_resp_e i_evt_desc_err_resp,
    input logic      i_evt_cpl_err_valid,
    input queue_id_t i_evt_cpl_err_queue,
    input job_id_t   i_evt_cpl_err_job,
    input axi_resp_e i_evt_cpl_err_resp,

    // completions handed to the control side
    input logic           i_cpl_log_valid,
    // size and result are not logged
    // verilator lint_off UNUSEDSIGNAL
    input cpl_req_t       i_cpl,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [3:0] i_cpl_lane,

    // watchdog
    input  logic                   i_wdog_start_valid,
    input  job_id_t                i_wdog_start_slot,
    input  logic    [NUM_JOBS-1:0] i_job_active,
    output logic    [NUM_JOBS-1:0] o_wdog_expired,

    // verify scheduling
    input  logic    [NUM_JOBS-1:0] i_verify_wait,
    input  logic                   i_verify_take,
    output logic                   o_verify_req_valid,
    output job_id_t                o_verify_req_slot
);

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_PTR_W = 4;
  localparam int unsigned LOG_COUNT_W = 5;
  localparam int unsigned NUM_EVT = 3 + NUM_CLANES + NUM_LANES;
  localparam int unsigned EVT_CPL = 0;
  localparam int unsigned EVT_DESC = 1;
  localparam int unsigned EVT_JOB = 2;
  localparam int unsigned EVT_PARITY0 = 3;
  localparam int unsigned EVT_ECC0 = 3 + NUM_CLANES;
  localparam logic [CNT_W:0] CNT_MAX = {1'b0, {CNT_W{1'b1}}};

  // lane service state
  logic [NUM_LANES-1:0] lane_idle;

  assign lane_idle = {i_dlane_idle, i_clane_idle};
  assign o_lane_busy = ~lane_idle;
  assign o_lane_quiesced = i_cfg_lane_oos & lane_idle;

  // corrected error and parity counters
  logic [CNT_W-1:0] cnt_ecc_r;
  logic [CNT_W-1:0] cnt_ecc_nxt;
  logic [CNT_W-1:0] cnt_parity_r;
  logic [CNT_W-1:0] cnt_parity_nxt;
  logic [NUM_LANES-1:0] ecc_vec;

  assign ecc_vec = {i_decc_corr, i_cecc_corr};

  function automatic logic [CNT_W-1:0] sat_add(input logic [CNT_W-1:0] count,
                                               input logic [CNT_W:0] add);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + add;
    return (sum > CNT_MAX) ? CNT_MAX[CNT_W-1:0] : sum[CNT_W-1:0];
  endfunction

  // a clear in the cycle of an event wins and the event is lost
  always_comb begin
    cnt_ecc_nxt = sat_add(cnt_ecc_r, (CNT_W + 1)'($countones(ecc_vec)));
    cnt_parity_nxt = sat_add(cnt_parity_r, (CNT_W + 1)'($countones(i_cparity)));
    if (i_cnt_ecc_clear) begin
      cnt_ecc_nxt = '0;
    end
    if (i_cnt_parity_clear) begin
      cnt_parity_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ecc_r <= '0;
      cnt_parity_r <= '0;
    end else begin
      cnt_ecc_r <= cnt_ecc_nxt;
      cnt_parity_r <= cnt_parity_nxt;
    end
  end

  assign o_cnt_ecc = 32'(cnt_ecc_r);
  assign o_cnt_parity = 32'(cnt_parity_r);

  // event capture, one register stage in front of the log
  logic [    NUM_EVT-1:0] evt_valid_r;
  logic [    NUM_EVT-1:0] evt_valid_nxt;
  logic [LOG_COUNT_W-1:0] evt_rank_nxt     [NUM_EVT];
  logic [LOG_COUNT_W-1:0] evt_rank_r       [NUM_EVT];
  logic [LOG_COUNT_W-1:0] evt_total_nxt;
  logic [LOG_COUNT_W-1:0] evt_total_r;
  logic [           31:0] evt_cpl_entry_r;
  logic [           31:0] evt_desc_entry_r;
  logic [           31:0] evt_job_entry_r;
  logic                   job_err;

  assign job_err = i_cpl_log_valid && is_fault(i_cpl.status);

  always_comb begin
    evt_valid_nxt = '0;
    evt_valid_nxt[EVT_CPL] = i_evt_cpl_err_valid;
    evt_valid_nxt[EVT_DESC] = i_evt_desc_err_valid;
    evt_valid_nxt[EVT_JOB] = job_err;
    for (int l = 0; l < NUM_CLANES; l++) begin
      evt_valid_nxt[EVT_PARITY0+l] = i_cparity[l];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      evt_valid_nxt[EVT_ECC0+l] = ecc_vec[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= '0;
      evt_total_r <= '0;
    end else begin
      evt_valid_r <= evt_valid_nxt;
      evt_total_r <= evt_total_nxt;
    end
  end

  // Each event's rank among the events of its cycle is counted before the
  // capture register, so the log stage places all of them at once.
  always_comb begin
    logic [LOG_COUNT_W-1:0] rank;
    rank = '0;
    for (int k = 0; k < NUM_EVT; k++) begin
      evt_rank_nxt[k] = rank;
      rank = rank + LOG_COUNT_W'(evt_valid_nxt[k]);
    end
    evt_total_nxt = rank;
  end

  always_ff @(posedge i_clk) begin
    evt_rank_r <= evt_rank_nxt;
  end

  always_ff @(posedge i_clk) begin
    evt_cpl_entry_r <= {
      6'd0,
      i_evt_cpl_err_resp,
      7'd0,
      i_evt_cpl_err_job,
      i_evt_cpl_err_queue,
      LOG_NO_LANE,
      EVT_CPL_WR_ERR
    };
    evt_desc_entry_r <= {
      6'd0, i_evt_desc_err_resp, 7'd0, 5'd0, i_evt_desc_err_queue, LOG_NO_LANE, EVT_DESC_RD_ERR
    };
    evt_job_entry_r <= {
      i_cpl.status, i_cpl.detail, 7'd0, i_cpl.job, i_cpl.queue, i_cpl_lane, EVT_JOB_ERR
    };
  end

  // entries in the same-cycle logging order
  logic [31:0] evt_entry[NUM_EVT];

  always_comb begin
    evt_entry[EVT_CPL]  = evt_cpl_entry_r;
    evt_entry[EVT_DESC] = evt_desc_entry_r;
    evt_entry[EVT_JOB]  = evt_job_entry_r;
    for (int l = 0; l < NUM_CLANES; l++) begin
      evt_entry[EVT_PARITY0+l] = {24'd0, 4'(l), EVT_PARITY};
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      evt_entry[EVT_ECC0+l] = {24'd0, 4'(l), EVT_ECC_CORR};
    end
  end

  // error log
  logic [           31:0] log_mem_r     [LOG_DEPTH];
  logic [           31:0] log_mem_nxt   [LOG_DEPTH];
  logic [  LOG_PTR_W-1:0] log_rd_r;
  logic [  LOG_PTR_W-1:0] log_rd_nxt;
  logic [LOG_COUNT_W-1:0] log_count_r;
  logic [LOG_COUNT_W-1:0] log_count_nxt;
  logic                   log_ovf_r;
  logic                   log_ovf_nxt;
  logic                   err_r;
  logic                   err_nxt;
  logic                   log_drop;

  // A pop is applied before the new events, so its entry can take one of
  // them. Events beyond the free entries are dropped, the later ones first.
  always_comb begin
    logic [LOG_COUNT_W-1:0] fill;
    logic [  LOG_COUNT_W:0] slot_fill;
    logic [  LOG_COUNT_W:0] total_fill;
    log_mem_nxt = log_mem_r;
    log_rd_nxt = log_rd_r;
    fill = log_count_r;
    if (i_log_pop && log_count_r != '0) begin
      log_rd_nxt = log_rd_r + 1'b1;
      fill = log_count_r - 1'b1;
    end
    for (int k = 0; k < NUM_EVT; k++) begin
      slot_fill = {1'b0, fill} + {1'b0, evt_rank_r[k]};
      if (evt_valid_r[k] && slot_fill < (LOG_COUNT_W + 1)'(LOG_DEPTH)) begin
        log_mem_nxt[log_rd_nxt+LOG_PTR_W'(slot_fill)] = evt_entry[k];
      end
    end
    total_fill = {1'b0, fill} + {1'b0, evt_total_r};
    log_drop = total_fill > (LOG_COUNT_W + 1)'(LOG_DEPTH);
    log_count_nxt = log_drop ? LOG_COUNT_W'(LOG_DEPTH) : LOG_COUNT_W'(total_fill);
    log_ovf_nxt = (log_ovf_r && !i_log_ovf_clear) || log_drop;
    err_nxt = (err_r && !i_err_clear) || (|evt_valid_r[EVT_JOB:EVT_CPL]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_rd_r <= '0;
      log_count_r <= '0;
      log_ovf_r <= 1'b0;
      err_r <= 1'b0;
    end else begin
      log_rd_r <= log_rd_nxt;
      log_count_r <= log_count_nxt;
      log_ovf_r <= log_ovf_nxt;
      err_r <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    log_mem_r <= log_mem_nxt;
  end

  assign o_log_count = log_count_r;
  assign o_log_overflow = log_ovf_r;
  assign o_log_data = (log_count_r != '0) ? log_mem_r[log_rd_r] : '0;
  assign o_err_pending = err_r;

  // watchdog: a deadline per job against one free-running cycle counter
  logic [        31:0] now_r;
  logic [        31:0] deadline_r[NUM_JOBS];
  logic [NUM_JOBS-1:0] armed_r;
  logic [NUM_JOBS-1:0] armed_nxt;

  always_comb begin
    for (int s = 0; s < NUM_JOBS; s++) begin
      o_wdog_expired[s] = armed_r[s] && i_job_active[s] && (now_r == deadline_r[s]);
      armed_nxt[s] = armed_r[s] && i_job_active[s] && !o_wdog_expired[s];
      if (i_wdog_start_valid && i_wdog_start_slot == JOB_W'(s)) begin
        armed_nxt[s] = (i_cfg_wdog_limit != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r   <= '0;
      armed_r <= '0;
    end else begin
      now_r   <= now_r + 1'b1;
      armed_r <= armed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wdog_start_valid) begin
      deadline_r[i_wdog_start_slot] <= now_r + i_cfg_wdog_limit;
    end
  end

  // verify requests, round-robin over waiting jobs
  logic [NUM_JOBS-1:0] verify_grant;

  tmc_rr_arb #(
      .N(NUM_JOBS)
  ) u_verify_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_verify_wait),
      .i_advance  (i_verify_take),
      .o_grant    (verify_grant),
      .o_grant_idx(o_verify_req_slot)
  );

  assign o_verify_req_valid = |verify_grant;

`ifndef SYNTHESIS
  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(log_count_r) <= LOG_DEPTH);

  a_evt_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(evt_total_r) == $countones(
      evt_valid_r
  ));

  a_log_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_drop |-> log_count_nxt == LOG_COUNT_W'(LOG_DEPTH));

  a_err_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r && !i_err_clear |=> err_r);

  a_wdog_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wdog_expired & ~i_job_active) == '0);

  a_verify_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verify_take |-> o_verify_req_valid);

  a_cnt_ecc_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cnt_ecc_clear |=> cnt_ecc_r >= $past(
      cnt_ecc_r
  ));
`endif

endmodule
