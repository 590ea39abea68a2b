module tmc_classify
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
    output logic              o_done_valid,
    output logic              o_done_slot,
    output logic              o_done_pattern,
    output logic [      63:0] o_done_word,
    output logic [      31:0] o_done_crc
);

  localparam int unsigned WORDS = DATA_W / 64;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  logic [     63:0] ref_word;
  logic [WORDS-1:0] word_equal;
  logic [     31:0] data_term;
  logic [     31:0] state_term;
  logic [     31:0] crc_nxt;
  logic             differ_nxt;

  logic             stage_valid_r;
  logic             stage_first_r;
  logic             stage_last_r;
  logic             stage_slot_r;
  logic             stage_equal_r;
  logic [     31:0] stage_term_r;
  logic [     63:0] ref_word_r;
  logic [     31:0] crc_r;
  logic             differ_r;
  logic             differ_valid_r;
  logic             differ_slot_r;
  logic             done_valid_r;
  logic             done_slot_r;
  logic [     63:0] done_word_r;

  // word compare against the first word of the page
  assign ref_word = i_beat_first ? i_beat_data[63:0] : ref_word_r;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      word_equal[word] = (i_beat_data[64*word+:64] == ref_word);
    end
  end

  // data term one stage ahead of the state loop
  tmc_clane_crc #(
      .BYTES(BEAT_BYTES)
  ) u_crc (
      .i_data      (i_beat_data),
      .i_state     (stage_first_r ? CRC_INIT : crc_r),
      .o_data_term (data_term),
      .o_state_term(state_term)
  );

  assign crc_nxt = state_term ^ stage_term_r;
  assign differ_nxt = (stage_first_r ? 1'b0 : differ_r) | !stage_equal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      stage_first_r <= 1'b0;
      stage_last_r <= 1'b0;
      stage_slot_r <= 1'b0;
      stage_equal_r <= 1'b0;
      stage_term_r <= '0;
      ref_word_r <= '0;
      crc_r <= '0;
      differ_r <= 1'b0;
      differ_valid_r <= 1'b0;
      differ_slot_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_slot_r <= 1'b0;
      done_word_r <= '0;
    end else begin
      stage_valid_r <= i_beat_valid;
      if (i_beat_valid) begin
        stage_first_r <= i_beat_first;
        stage_last_r <= i_beat_last;
        stage_slot_r <= i_beat_slot;
        stage_equal_r <= &word_equal;
        stage_term_r <= data_term;
        ref_word_r <= ref_word;
      end
      differ_valid_r <= 1'b0;
      done_valid_r   <= 1'b0;
      if (stage_valid_r) begin
        crc_r <= crc_nxt;
        differ_r <= differ_nxt;
        differ_valid_r <= differ_nxt && (stage_first_r || !differ_r);
        differ_slot_r <= stage_slot_r;
        done_valid_r <= stage_last_r;
        done_slot_r <= stage_slot_r;
        done_word_r <= ref_word_r;
      end
    end
  end

  assign o_differ_valid = differ_valid_r;
  assign o_differ_slot = differ_slot_r;
  assign o_done_valid = done_valid_r;
  assign o_done_slot = done_slot_r;
  assign o_done_pattern = !differ_r;
  assign o_done_word = done_word_r;
  assign o_done_crc = ~crc_r;

`ifndef SYNTHESIS
  a_first_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> !$isunknown(
      {i_beat_first, i_beat_last, i_beat_slot}
  ));
`endif

endmodule
