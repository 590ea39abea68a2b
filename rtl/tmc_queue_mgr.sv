module tmc_queue_mgr
  import tmc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register access for one queue
    input  logic             i_reg_valid,
    input  logic             i_reg_write,
    input  queue_id_t        i_reg_queue,
    input  logic      [ 3:0] i_reg_index,
    input  logic      [31:0] i_reg_wdata,
    input  logic      [ 3:0] i_reg_strb,
    output logic      [31:0] o_reg_rdata,
    output logic             o_reg_err,

    // fetcher events
    input logic                       i_reserve_valid,
    input queue_id_t                  i_reserve_queue,
    input logic      [           2:0] i_reserve_count,
    input logic                       i_accept_valid,
    input queue_id_t                  i_accept_queue,
    input logic                       i_discard_valid,
    input queue_id_t                  i_discard_queue,
    input logic                       i_rd_err_valid,
    input queue_id_t                  i_rd_err_queue,
    input logic      [NUM_QUEUES-1:0] i_fetch_busy,
    input logic      [NUM_QUEUES-1:0] i_pf_held,
    input logic                       i_pf_pop_valid,
    input queue_id_t                  i_pf_pop_queue,

    // completion writer events
    input logic      i_publish_valid,
    input queue_id_t i_publish_queue,
    input logic      i_cpl_err_valid,
    input queue_id_t i_cpl_err_queue,

    input logic [NUM_QUEUES-1:0] i_q_jobs_busy,

    // queue state
    output logic [NUM_QUEUES-1:0] o_q_restart,
    output logic [NUM_QUEUES-1:0] o_q_fetch_allowed,
    output logic [NUM_QUEUES-1:0] o_q_aborting,
    output logic [NUM_QUEUES-1:0] o_q_halting,
    output logic [   ADDR_W-13:0] o_sq_base        [NUM_QUEUES],
    output logic [           3:0] o_sq_log2        [NUM_QUEUES],
    output logic [RING_IDX_W-1:0] o_sq_tail        [NUM_QUEUES],
    output logic [RING_IDX_W-1:0] o_sq_head        [NUM_QUEUES],
    output logic [   ADDR_W-13:0] o_cq_base        [NUM_QUEUES],
    output logic [RING_IDX_W-1:0] o_cq_tail        [NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] o_cq_phase,
    output logic [  RING_IDX_W:0] o_credits        [NUM_QUEUES],
    output logic [           7:0] o_weight         [NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] o_irq
);

  localparam int unsigned BASE_W = ADDR_W - 12;
  localparam int unsigned CREDIT_W = RING_IDX_W + 1;

  typedef enum logic [3:0] {
    REG_SQ_BASE_LO = 4'd0,
    REG_SQ_BASE_HI = 4'd1,
    REG_CQ_BASE_LO = 4'd2,
    REG_CQ_BASE_HI = 4'd3,
    REG_RING_SIZE  = 4'd4,
    REG_CTRL       = 4'd5,
    REG_STATUS     = 4'd6,
    REG_WEIGHT     = 4'd7,
    REG_SQ_TAIL    = 4'd8,
    REG_SQ_HEAD    = 4'd9,
    REG_CQ_HEAD    = 4'd10,
    REG_CQ_TAIL    = 4'd11,
    REG_IRQ_COUNT  = 4'd12,
    REG_IRQ_TIME   = 4'd13,
    REG_IRQ_STATUS = 4'd14,
    REG_UNMAPPED   = 4'd15
  } qreg_e;

  localparam logic [1:0] CAUSE_DESC_RD = 2'd1;
  localparam logic [1:0] CAUSE_CPL_WR = 2'd2;

  // configuration
  logic      [    BASE_W-1:0] sq_base_r      [NUM_QUEUES];
  logic      [    BASE_W-1:0] cq_base_r      [NUM_QUEUES];
  logic      [           3:0] sq_log2_r      [NUM_QUEUES];
  logic      [           3:0] cq_log2_r      [NUM_QUEUES];
  logic      [           7:0] weight_r       [NUM_QUEUES];
  logic      [           7:0] irq_count_r    [NUM_QUEUES];
  logic      [          23:0] irq_time_r     [NUM_QUEUES];

  // ring pointers
  logic      [RING_IDX_W-1:0] sq_tail_r      [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] sq_head_r      [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_head_r      [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_tail_r      [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] phase_r;
  logic      [  CREDIT_W-1:0] credits_r      [NUM_QUEUES];

  // queue state
  logic      [NUM_QUEUES-1:0] enabled_r;
  logic      [NUM_QUEUES-1:0] draining_r;
  logic      [NUM_QUEUES-1:0] aborting_r;
  logic      [NUM_QUEUES-1:0] halting_r;
  logic      [NUM_QUEUES-1:0] drained_r;
  logic      [NUM_QUEUES-1:0] abort_done_r;
  logic      [NUM_QUEUES-1:0] halted_r;
  logic      [           1:0] cause_r        [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] popped_r;

  logic      [    BASE_W-1:0] sq_base_nxt    [NUM_QUEUES];
  logic      [    BASE_W-1:0] cq_base_nxt    [NUM_QUEUES];
  logic      [           3:0] sq_log2_nxt    [NUM_QUEUES];
  logic      [           3:0] cq_log2_nxt    [NUM_QUEUES];
  logic      [           7:0] weight_nxt     [NUM_QUEUES];
  logic      [           7:0] irq_count_nxt  [NUM_QUEUES];
  logic      [          23:0] irq_time_nxt   [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] sq_tail_nxt    [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] sq_head_nxt    [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_head_nxt    [NUM_QUEUES];
  logic      [RING_IDX_W-1:0] cq_tail_nxt    [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] phase_nxt;
  logic      [  CREDIT_W-1:0] credits_nxt    [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] enabled_nxt;
  logic      [NUM_QUEUES-1:0] draining_nxt;
  logic      [NUM_QUEUES-1:0] aborting_nxt;
  logic      [NUM_QUEUES-1:0] halting_nxt;
  logic      [NUM_QUEUES-1:0] drained_nxt;
  logic      [NUM_QUEUES-1:0] abort_done_nxt;
  logic      [NUM_QUEUES-1:0] halted_nxt;
  logic      [           1:0] cause_nxt      [NUM_QUEUES];
  logic      [NUM_QUEUES-1:0] popped_nxt;

  // accepted write, applied in the next cycle
  logic                       wr_valid_r;
  queue_id_t                  wr_queue_r;
  qreg_e                      wr_index_r;
  logic      [          31:0] wr_value_r;
  logic                       wr_clear_r;
  logic                       wr_enabled_r;
  logic      [  CREDIT_W-1:0] wr_advance_r;

  logic      [NUM_QUEUES-1:0] busy;
  logic      [NUM_QUEUES-1:0] done;
  logic      [NUM_QUEUES-1:0] restart;
  logic      [NUM_QUEUES-1:0] irq_clear;
  logic      [NUM_QUEUES-1:0] publish;

  // selected queue for the register access
  logic      [RING_IDX_W-1:0] sel_sq_mask;
  logic      [RING_IDX_W-1:0] sel_cq_mask;
  logic      [          31:0] sel_rdata;
  logic      [          31:0] byte_mask;
  logic      [          31:0] merged;
  logic                       wr_fire;
  logic                       wr_refused;
  logic                       sel_config_ok;
  logic      [RING_IDX_W-1:0] cq_written;
  logic      [RING_IDX_W-1:0] cq_advance;
  logic                       log2_sq_ok;
  logic                       log2_cq_ok;

  function automatic logic [RING_IDX_W-1:0] ring_mask(input logic [3:0] log2);
    return RING_IDX_W'((32'd1 << log2) - 32'd1);
  endfunction

  assign busy = i_fetch_busy | i_pf_held | i_q_jobs_busy | popped_r;

  // drain, abort and halt finish once nothing of the queue is left
  assign done = enabled_r & (draining_r | aborting_r | halting_r) & ~busy;

  // register read, selected queue
  always_comb begin
    sel_rdata = '0;
    unique case (qreg_e'(i_reg_index))
      REG_SQ_BASE_LO: sel_rdata = {sq_base_r[i_reg_queue][19:0], 12'h000};
      REG_SQ_BASE_HI: sel_rdata = {16'h0000, sq_base_r[i_reg_queue][BASE_W-1:20]};
      REG_CQ_BASE_LO: sel_rdata = {cq_base_r[i_reg_queue][19:0], 12'h000};
      REG_CQ_BASE_HI: sel_rdata = {16'h0000, cq_base_r[i_reg_queue][BASE_W-1:20]};
      REG_RING_SIZE:  sel_rdata = {20'h00000, cq_log2_r[i_reg_queue], 4'h0, sq_log2_r[i_reg_queue]};
      REG_CTRL:       sel_rdata = {31'h0, enabled_r[i_reg_queue]};
      REG_STATUS: begin
        sel_rdata = {
          22'h0,
          cause_r[i_reg_queue],
          busy[i_reg_queue],
          halted_r[i_reg_queue],
          abort_done_r[i_reg_queue],
          drained_r[i_reg_queue],
          halting_r[i_reg_queue],
          aborting_r[i_reg_queue],
          draining_r[i_reg_queue],
          enabled_r[i_reg_queue]
        };
      end
      REG_WEIGHT:     sel_rdata = {24'h0, weight_r[i_reg_queue]};
      REG_SQ_TAIL:    sel_rdata = {20'h0, sq_tail_r[i_reg_queue]};
      REG_SQ_HEAD:    sel_rdata = {20'h0, sq_head_r[i_reg_queue]};
      REG_CQ_HEAD:    sel_rdata = {20'h0, cq_head_r[i_reg_queue]};
      REG_CQ_TAIL:    sel_rdata = {15'h0, phase_r[i_reg_queue], 4'h0, cq_tail_r[i_reg_queue]};
      REG_IRQ_COUNT:  sel_rdata = {24'h0, irq_count_r[i_reg_queue]};
      REG_IRQ_TIME:   sel_rdata = {8'h0, irq_time_r[i_reg_queue]};
      REG_IRQ_STATUS: sel_rdata = {31'h0, o_irq[i_reg_queue]};
      default:        sel_rdata = '0;
    endcase
  end

  assign o_reg_rdata = (i_reg_valid && !i_reg_write) ? sel_rdata : '0;

  // write checks on the merged value
  assign byte_mask = {
    {8{i_reg_strb[3]}}, {8{i_reg_strb[2]}}, {8{i_reg_strb[1]}}, {8{i_reg_strb[0]}}
  };
  assign merged = (sel_rdata & ~byte_mask) | (i_reg_wdata & byte_mask);

  assign sel_sq_mask = ring_mask(sq_log2_r[i_reg_queue]);
  assign sel_cq_mask = ring_mask(cq_log2_r[i_reg_queue]);
  assign sel_config_ok = !enabled_r[i_reg_queue] && !busy[i_reg_queue];
  assign cq_written = (cq_tail_r[i_reg_queue] - cq_head_r[i_reg_queue]) & sel_cq_mask;
  assign cq_advance = (merged[RING_IDX_W-1:0] - cq_head_r[i_reg_queue]) & sel_cq_mask;
  assign log2_sq_ok = (merged[3:0] >= 4'(RING_LOG2_MIN)) && (merged[3:0] <= 4'(RING_LOG2_MAX));
  assign log2_cq_ok = (merged[11:8] >= 4'(RING_LOG2_MIN)) && (merged[11:8] <= 4'(RING_LOG2_MAX));

  always_comb begin
    wr_refused = 1'b0;
    unique case (qreg_e'(i_reg_index))
      REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI: begin
        wr_refused = !sel_config_ok;
      end
      REG_RING_SIZE: wr_refused = !sel_config_ok || !log2_sq_ok || !log2_cq_ok;
      REG_CTRL: begin
        wr_refused = merged[0] && !enabled_r[i_reg_queue] && busy[i_reg_queue];
      end
      REG_STATUS, REG_SQ_HEAD, REG_CQ_TAIL, REG_UNMAPPED: wr_refused = 1'b1;
      REG_SQ_TAIL: begin
        wr_refused = !enabled_r[i_reg_queue] || (merged > {20'h0, sel_sq_mask});
      end
      REG_CQ_HEAD: begin
        wr_refused = (merged > {20'h0, sel_cq_mask}) || (cq_advance > cq_written);
      end
      default: wr_refused = 1'b0;
    endcase
  end

  assign wr_fire = i_reg_valid && i_reg_write && !wr_refused;
  assign o_reg_err = i_reg_valid &&
                     (i_reg_write ? wr_refused : (qreg_e'(i_reg_index) == REG_UNMAPPED));

  // per-queue next state
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic sel;
      logic [CREDIT_W-1:0] credit_add;
      logic [CREDIT_W-1:0] credit_sub;

      sel               = wr_valid_r && (wr_queue_r == queue_id_t'(q));

      sq_base_nxt[q]    = sq_base_r[q];
      cq_base_nxt[q]    = cq_base_r[q];
      sq_log2_nxt[q]    = sq_log2_r[q];
      cq_log2_nxt[q]    = cq_log2_r[q];
      weight_nxt[q]     = weight_r[q];
      irq_count_nxt[q]  = irq_count_r[q];
      irq_time_nxt[q]   = irq_time_r[q];
      sq_tail_nxt[q]    = sq_tail_r[q];
      sq_head_nxt[q]    = sq_head_r[q];
      cq_head_nxt[q]    = cq_head_r[q];
      cq_tail_nxt[q]    = cq_tail_r[q];
      phase_nxt[q]      = phase_r[q];
      credits_nxt[q]    = credits_r[q];
      enabled_nxt[q]    = enabled_r[q];
      draining_nxt[q]   = draining_r[q];
      aborting_nxt[q]   = aborting_r[q];
      halting_nxt[q]    = halting_r[q];
      drained_nxt[q]    = drained_r[q];
      abort_done_nxt[q] = abort_done_r[q];
      halted_nxt[q]     = halted_r[q];
      cause_nxt[q]      = cause_r[q];
      restart[q]        = 1'b0;
      irq_clear[q]      = 1'b0;
      popped_nxt[q]     = i_pf_pop_valid && (i_pf_pop_queue == queue_id_t'(q));

      // configuration writes
      if (sel) begin
        unique case (wr_index_r)
          REG_SQ_BASE_LO: sq_base_nxt[q][19:0] = wr_value_r[31:12];
          REG_SQ_BASE_HI: sq_base_nxt[q][BASE_W-1:20] = wr_value_r[15:0];
          REG_CQ_BASE_LO: cq_base_nxt[q][19:0] = wr_value_r[31:12];
          REG_CQ_BASE_HI: cq_base_nxt[q][BASE_W-1:20] = wr_value_r[15:0];
          REG_RING_SIZE: begin
            sq_log2_nxt[q] = wr_value_r[3:0];
            cq_log2_nxt[q] = wr_value_r[11:8];
          end
          REG_WEIGHT:     weight_nxt[q] = wr_value_r[7:0];
          REG_SQ_TAIL:    sq_tail_nxt[q] = wr_value_r[RING_IDX_W-1:0];
          REG_CQ_HEAD:    cq_head_nxt[q] = wr_value_r[RING_IDX_W-1:0];
          REG_IRQ_COUNT:  irq_count_nxt[q] = wr_value_r[7:0];
          REG_IRQ_TIME:   irq_time_nxt[q] = wr_value_r[23:0];
          REG_IRQ_STATUS: irq_clear[q] = wr_clear_r;
          default:        ;
        endcase
      end

      // enable, drain and abort
      // the state at the check decides between enable and stop
      if (sel && wr_index_r == REG_CTRL) begin
        if (!wr_enabled_r) begin
          if (wr_value_r[0]) begin
            restart[q]        = 1'b1;
            enabled_nxt[q]    = 1'b1;
            drained_nxt[q]    = 1'b0;
            abort_done_nxt[q] = 1'b0;
            halted_nxt[q]     = 1'b0;
            cause_nxt[q]      = '0;
            sq_tail_nxt[q]    = '0;
            sq_head_nxt[q]    = '0;
            cq_head_nxt[q]    = '0;
            cq_tail_nxt[q]    = '0;
            phase_nxt[q]      = 1'b1;
          end
        end else if (enabled_r[q] && !done[q]) begin
          if (wr_value_r[2]) begin
            aborting_nxt[q] = 1'b1;
            draining_nxt[q] = 1'b0;
          end else if ((wr_value_r[1] || !wr_value_r[0]) && !aborting_r[q]) begin
            draining_nxt[q] = 1'b1;
          end
        end
      end

      // acceptance and publication
      if (i_accept_valid && i_accept_queue == queue_id_t'(q)) begin
        sq_head_nxt[q] = (sq_head_r[q] + 1'b1) & ring_mask(sq_log2_r[q]);
      end
      if (publish[q]) begin
        cq_tail_nxt[q] = (cq_tail_r[q] + 1'b1) & ring_mask(cq_log2_r[q]);
        if (cq_tail_r[q] == ring_mask(cq_log2_r[q])) begin
          phase_nxt[q] = !phase_r[q];
        end
      end

      // credits: doorbell, returns and reservation in one step
      credit_add = '0;
      credit_sub = '0;
      if (sel && wr_index_r == REG_CQ_HEAD) begin
        credit_add = wr_advance_r;
      end
      if (i_discard_valid && i_discard_queue == queue_id_t'(q)) begin
        credit_add = credit_add + 1'b1;
      end
      if (i_cpl_err_valid && i_cpl_err_queue == queue_id_t'(q)) begin
        credit_add = credit_add + 1'b1;
      end
      if (i_reserve_valid && i_reserve_queue == queue_id_t'(q)) begin
        credit_sub = CREDIT_W'(i_reserve_count);
      end
      credits_nxt[q] = credits_r[q] + credit_add - credit_sub;
      if (restart[q]) begin
        credits_nxt[q] = CREDIT_W'(ring_mask(cq_log2_r[q]));
      end

      // halts, a completion write error ranks first
      if (!halting_r[q]) begin
        if (i_cpl_err_valid && i_cpl_err_queue == queue_id_t'(q)) begin
          halting_nxt[q] = 1'b1;
          cause_nxt[q]   = CAUSE_CPL_WR;
        end else if (i_rd_err_valid && i_rd_err_queue == queue_id_t'(q)) begin
          halting_nxt[q] = 1'b1;
          cause_nxt[q]   = CAUSE_DESC_RD;
        end
      end

      if (done[q]) begin
        enabled_nxt[q]    = 1'b0;
        draining_nxt[q]   = 1'b0;
        aborting_nxt[q]   = 1'b0;
        halting_nxt[q]    = 1'b0;
        drained_nxt[q]    = !aborting_r[q] && !halting_r[q];
        abort_done_nxt[q] = aborting_r[q];
        halted_nxt[q]     = halting_r[q];
      end
    end
  end

  // The write is checked in its access phase, which drives PSLVERR, and applied at the end
  // of the next cycle. The checked state cannot change in between except by a drain, abort
  // or halt completing, which the apply step tests again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      wr_queue_r   <= '0;
      wr_index_r   <= REG_UNMAPPED;
      wr_value_r   <= '0;
      wr_clear_r   <= 1'b0;
      wr_advance_r <= '0;
      wr_enabled_r <= 1'b0;
    end else begin
      wr_valid_r   <= wr_fire;
      wr_queue_r   <= i_reg_queue;
      wr_index_r   <= qreg_e'(i_reg_index);
      wr_value_r   <= merged;
      wr_clear_r   <= i_reg_strb[0] && i_reg_wdata[0];
      wr_advance_r <= CREDIT_W'(cq_advance);
      wr_enabled_r <= enabled_r[i_reg_queue];
    end
  end

  always_comb begin
    publish = '0;
    if (i_publish_valid) begin
      publish[i_publish_queue] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sq_base_r[q]   <= '0;
        cq_base_r[q]   <= '0;
        sq_log2_r[q]   <= 4'(RING_LOG2_MIN);
        cq_log2_r[q]   <= 4'(RING_LOG2_MIN);
        weight_r[q]    <= 8'd1;
        irq_count_r[q] <= '0;
        irq_time_r[q]  <= '0;
        sq_tail_r[q]   <= '0;
        sq_head_r[q]   <= '0;
        cq_head_r[q]   <= '0;
        cq_tail_r[q]   <= '0;
        credits_r[q]   <= '0;
        cause_r[q]     <= '0;
      end
      phase_r      <= '1;
      enabled_r    <= '0;
      draining_r   <= '0;
      aborting_r   <= '0;
      halting_r    <= '0;
      drained_r    <= '0;
      abort_done_r <= '0;
      halted_r     <= '0;
      popped_r     <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sq_base_r[q]   <= sq_base_nxt[q];
        cq_base_r[q]   <= cq_base_nxt[q];
        sq_log2_r[q]   <= sq_log2_nxt[q];
        cq_log2_r[q]   <= cq_log2_nxt[q];
        weight_r[q]    <= weight_nxt[q];
        irq_count_r[q] <= irq_count_nxt[q];
        irq_time_r[q]  <= irq_time_nxt[q];
        sq_tail_r[q]   <= sq_tail_nxt[q];
        sq_head_r[q]   <= sq_head_nxt[q];
        cq_head_r[q]   <= cq_head_nxt[q];
        cq_tail_r[q]   <= cq_tail_nxt[q];
        credits_r[q]   <= credits_nxt[q];
        cause_r[q]     <= cause_nxt[q];
      end
      phase_r      <= phase_nxt;
      enabled_r    <= enabled_nxt;
      draining_r   <= draining_nxt;
      aborting_r   <= aborting_nxt;
      halting_r    <= halting_nxt;
      drained_r    <= drained_nxt;
      abort_done_r <= abort_done_nxt;
      halted_r     <= halted_nxt;
      popped_r     <= popped_nxt;
    end
  end

  // interrupt coalescing
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_coalesce
    tmc_qm_coalesce u_coalesce (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_restart    (restart[q]),
        .i_publish    (publish[q]),
        .i_count_limit(irq_count_r[q]),
        .i_time_limit (irq_time_r[q]),
        .i_clear      (irq_clear[q]),
        .o_irq        (o_irq[q])
    );
  end

  // outputs
  assign o_q_restart = restart;
  assign o_q_fetch_allowed = enabled_r & ~draining_r & ~aborting_r & ~halting_r;
  assign o_q_aborting = aborting_r;
  assign o_q_halting = halting_r;
  assign o_cq_phase = phase_r;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_sq_base[q] = sq_base_r[q];
      o_sq_log2[q] = sq_log2_r[q];
      o_sq_tail[q] = sq_tail_r[q];
      o_sq_head[q] = sq_head_r[q];
      o_cq_base[q] = cq_base_r[q];
      o_cq_tail[q] = cq_tail_r[q];
      o_credits[q] = credits_r[q];
      o_weight[q]  = weight_r[q];
    end
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert
    a_credits_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enabled_r[q] |-> credits_r[q] <= CREDIT_W'(ring_mask(
        cq_log2_r[q]
    )));

    a_credits_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_reserve_valid && i_reserve_queue == queue_id_t'(q)) |->
        CREDIT_W'(i_reserve_count) <= credits_r[q]);

    a_pointers_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enabled_r[q] |-> (sq_tail_r[q] & ~ring_mask(
        sq_log2_r[q]
    )) == '0 && (sq_head_r[q] & ~ring_mask(
        sq_log2_r[q]
    )) == '0 && (cq_head_r[q] & ~ring_mask(
        cq_log2_r[q]
    )) == '0 && (cq_tail_r[q] & ~ring_mask(
        cq_log2_r[q]
    )) == '0);

    a_disabled_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enabled_r[q] |-> !draining_r[q] && !aborting_r[q] && !halting_r[q]);

    a_no_reserve_when_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_reserve_valid && i_reserve_queue == queue_id_t'(q)) |-> o_q_fetch_allowed[q]);

    a_no_accept_when_stopping :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_accept_valid && i_accept_queue == queue_id_t'(q)) |->
        enabled_r[q] && !aborting_r[q] && !halting_r[q]);

    a_publish_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (publish[q] || (i_cpl_err_valid && i_cpl_err_queue == queue_id_t'(q))) |-> enabled_r[q]);
  end
`endif

endmodule
