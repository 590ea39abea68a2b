module tmc_secded_dec
  import tmc_secded_pkg::*;
(
    input  logic [SECDED_CODE_W-1:0] i_code,
    output logic [SECDED_DATA_W-1:0] o_data,
    output logic                     o_single_err,
    output logic                     o_double_err
);

  logic [SECDED_DATA_W-1:0] data_in;
  logic [SECDED_CHECK_W-1:0] check_in;
  logic [SECDED_CHECK_W-1:0] syndrome;
  logic [SECDED_DATA_W-1:0] flip;
  logic syndrome_odd;
  logic check_hit;

  assign data_in  = i_code[SECDED_DATA_W-1:0];
  assign check_in = i_code[SECDED_CODE_W-1:SECDED_DATA_W];

  // syndrome
  always_comb begin
    for (int row = 0; row < SECDED_CHECK_W; row++) begin
      syndrome[row] = check_in[row] ^ (^(data_in & SECDED_ROWS[row]));
    end
  end

  // locate a single flipped bit
  always_comb begin
    for (int bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == SECDED_COLUMNS[bit_index]);
    end
  end

  assign syndrome_odd = ^syndrome;
  assign check_hit = $onehot(syndrome);

  // An odd syndrome that matches no column comes from three or more flips. It
  // is reported as uncorrectable together with the even syndromes.
  assign o_data = data_in ^ flip;
  assign o_single_err = syndrome_odd && (check_hit || flip != '0);
  assign o_double_err = (syndrome != '0) && !o_single_err;

`ifndef SYNTHESIS
  always_comb begin
    a_flags_exclusive : assert final ($isunknown(i_code) || !(o_single_err && o_double_err));
    a_flip_onehot : assert final ($isunknown(i_code) || $onehot0(flip));
  end
`endif

endmodule
