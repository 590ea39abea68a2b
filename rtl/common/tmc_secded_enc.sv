module tmc_secded_enc
  import tmc_secded_pkg::*;
(
    input  logic [SECDED_DATA_W-1:0] i_data,
    output logic [SECDED_CODE_W-1:0] o_code
);

  logic [SECDED_CHECK_W-1:0] check;

  always_comb begin
    for (int row = 0; row < SECDED_CHECK_W; row++) begin
      check[row] = ^(i_data & SECDED_ROWS[row]);
    end
  end

  assign o_code = {check, i_data};

`ifndef SYNTHESIS
  always_comb begin
    a_data_through : assert final ($isunknown(i_data) || o_code[SECDED_DATA_W-1:0] == i_data);
  end
`endif

endmodule
