module tmc_dcrc
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [BEAT_OFS_W-1:0] i_head,
    input logic [     LEN_W-1:0] i_src_len,

    input logic              i_beat_valid,
    input logic [DATA_W-1:0] i_beat_data,

    input logic              i_line_valid,
    input logic [LINE_W-1:0] i_line_data,

    output logic [31:0] o_stream_crc,
    output logic        o_stream_done,
    output logic [31:0] o_page_crc,
    output logic        o_page_busy
);

  typedef logic [31:0] head_table_t[BEAT_BYTES];

  // one zero byte of the raw register, run backwards
  function automatic logic [31:0] unstep_byte(input logic [31:0] crc);
    logic [31:0] value;
    logic        low;
    value = crc;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      low   = value[31];
      value = value ^ (low ? CRC32_POLY_REFLECTED : 32'h0);
      value = {value[30:0], low};
    end
    return value;
  endfunction

  // Start value for a first beat whose first bytes lie before the source.
  // Those bytes are zeroed, and from this value they bring the register to
  // the all-ones start value exactly at the first source byte.
  function automatic head_table_t head_table();
    head_table_t table_out;
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    for (int head = 0; head < BEAT_BYTES; head++) begin
      table_out[head] = value;
      value = unstep_byte(value);
    end
    return table_out;
  endfunction

  localparam head_table_t HEAD_TABLE = head_table();

  // stream
  logic [BEAT_OFS_W-1:0] head_r;
  logic [RD_BEATS_W-1:0] beats_total_r;
  logic [  BEAT_OFS_W:0] last_count_r;
  logic [RD_BEATS_W-1:0] beat_idx_r;
  logic                  mask_valid_r;
  logic                  mask_first_r;
  logic                  mask_last_r;
  logic [    DATA_W-1:0] mask_data_r;
  logic [          31:0] stream_r;
  logic                  tail_r;
  logic [  BEAT_OFS_W:0] unwind_r;
  logic [          31:0] stream_step;
  logic [    DATA_W-1:0] masked;
  logic [       LEN_W:0] end_coord;

  // page
  logic [          31:0] page_r;
  logic [    LINE_W-1:0] line_r;
  logic [           1:0] line_pend_r;
  logic [          31:0] page_step;

  assign end_coord = (LEN_W + 1)'(i_head) + (LEN_W + 1)'(i_src_len) - 1'b1;

  // bytes outside the source are zeroed
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      masked[8*b+:8] = i_beat_data[8*b+:8];
      if (beat_idx_r == '0 && BEAT_OFS_W'(b) < head_r) begin
        masked[8*b+:8] = '0;
      end
      if (beat_idx_r == beats_total_r - 1'b1 && (BEAT_OFS_W + 1)'(b) >= last_count_r) begin
        masked[8*b+:8] = '0;
      end
    end
  end

  tmc_crc32 #(
      .BYTES(BEAT_BYTES)
  ) u_stream_step (
      .i_crc (mask_first_r ? HEAD_TABLE[head_r] : stream_r),
      .i_data(mask_data_r),
      .o_crc (stream_step)
  );

  tmc_crc32 #(
      .BYTES(BEAT_BYTES)
  ) u_page_step (
      .i_crc (page_r),
      .i_data(line_pend_r[1] ? line_r[DATA_W-1:0] : line_r[LINE_W-1:DATA_W]),
      .o_crc (page_step)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      beats_total_r <= '0;
      last_count_r <= '0;
      beat_idx_r <= '0;
      mask_valid_r <= 1'b0;
      mask_first_r <= 1'b0;
      mask_last_r <= 1'b0;
      stream_r <= '1;
      tail_r <= 1'b0;
      unwind_r <= '0;
      page_r <= '1;
      line_pend_r <= '0;
    end else if (i_start) begin
      head_r <= i_head;
      beats_total_r <= RD_BEATS_W'(end_coord[LEN_W:BEAT_OFS_W]) + 1'b1;
      last_count_r <= (BEAT_OFS_W + 1)'(end_coord[BEAT_OFS_W-1:0]) + 1'b1;
      beat_idx_r <= '0;
      mask_valid_r <= 1'b0;
      mask_first_r <= 1'b0;
      mask_last_r <= 1'b0;
      stream_r <= '1;
      tail_r <= 1'b0;
      unwind_r <= '0;
      page_r <= '1;
      line_pend_r <= '0;
    end else begin
      // stream, mask stage then step stage
      mask_valid_r <= i_beat_valid;
      if (i_beat_valid) begin
        mask_first_r <= (beat_idx_r == '0);
        mask_last_r  <= (beat_idx_r == beats_total_r - 1'b1);
        beat_idx_r   <= beat_idx_r + 1'b1;
      end
      if (mask_valid_r) begin
        stream_r <= stream_step;
        if (mask_last_r) begin
          tail_r   <= 1'b1;
          unwind_r <= (BEAT_OFS_W + 1)'(BEAT_BYTES) - last_count_r;
        end
      end else if (tail_r && unwind_r != '0) begin
        // bytes zeroed past the end are taken back out one a cycle
        stream_r <= unstep_byte(stream_r);
        unwind_r <= unwind_r - 1'b1;
      end

      // page, two beats a line
      if (i_line_valid) begin
        line_pend_r <= 2'b10;
      end else if (line_pend_r != '0) begin
        page_r <= page_step;
        line_pend_r <= {1'b0, line_pend_r[1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      mask_data_r <= masked;
    end
    if (i_line_valid) begin
      line_r <= i_line_data;
    end
  end

  assign o_stream_crc = ~stream_r;
  assign o_stream_done = tail_r && (unwind_r == '0) && !mask_valid_r;
  assign o_page_crc = ~page_r;
  assign o_page_busy = (line_pend_r != '0);

`ifndef SYNTHESIS
  a_line_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid |-> line_pend_r == '0);

  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
    i_beat_valid |-> beat_idx_r < beats_total_r);
`endif

endmodule
