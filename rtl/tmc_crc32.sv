module tmc_crc32
  import tmc_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic [       31:0] i_crc,
    input  logic [8*BYTES-1:0] i_data,
    output logic [       31:0] o_crc
);

  localparam int unsigned DATA_BITS = 8 * BYTES;
  localparam int unsigned IN_BITS = DATA_BITS + 32;

  typedef logic [32*IN_BITS-1:0] rows_t;

  // raw register update without inversion, byte 0 first and lsb first
  function automatic logic [31:0] step(input logic [31:0] crc, input logic [DATA_BITS-1:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      value = (value >> 1) ^ ((value[0] ^ data[bit_index]) ? CRC32_POLY_REFLECTED : 32'h0);
    end
    return value;
  endfunction

  // the step is linear, so each output bit is the parity of a fixed set of
  // input bits, data bits low and register bits high
  function automatic rows_t row_table();
    rows_t        rows_out;
    logic  [31:0] column;
    for (int in_bit = 0; in_bit < IN_BITS; in_bit++) begin
      if (in_bit < DATA_BITS) begin
        column = step('0, DATA_BITS'(1) << in_bit);
      end else begin
        column = step(32'(1) << (in_bit - DATA_BITS), '0);
      end
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        rows_out[IN_BITS*out_bit+in_bit] = column[out_bit];
      end
    end
    return rows_out;
  endfunction

  localparam rows_t ROWS = row_table();

  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      o_crc[out_bit] = ^({i_crc, i_data} & ROWS[IN_BITS*out_bit+:IN_BITS]);
    end
  end

endmodule
