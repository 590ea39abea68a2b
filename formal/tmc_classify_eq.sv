module tmc_classify_eq
  import tmc_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_beat_valid,
    input  logic              i_beat_first,
    input  logic              i_beat_last,
    input  logic              i_beat_slot,
    input  logic [DATA_W-1:0] i_beat_data,
    output logic              o_differ_valid,
    output logic              o_differ_slot,
    output logic [       1:0] o_done_for_slot,
    output logic              o_done_pattern,
    output logic [      63:0] o_done_word,
    output logic [      31:0] o_done_crc
);

  logic done_valid;
  logic done_slot;

  tmc_classify u_classify (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat_first  (i_beat_first),
      .i_beat_last   (i_beat_last),
      .i_beat_slot   (i_beat_slot),
      .i_beat_data   (i_beat_data),
      .o_differ_valid(o_differ_valid),
      .o_differ_slot (o_differ_slot),
      .o_done_valid  (done_valid),
      .o_done_slot   (done_slot),
      .o_done_pattern(o_done_pattern),
      .o_done_word   (o_done_word),
      .o_done_crc    (o_done_crc)
  );

  // the lane reads the done slot only as one compare per page slot under done valid
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign o_done_for_slot[slot] = done_valid && done_slot == 1'(slot);
  end

endmodule
