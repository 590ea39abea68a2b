module tmc_clane_crc
  import tmc_pkg::*;
#(
    parameter int unsigned BYTES = 32
) (
    input  logic [8*BYTES-1:0] i_data,
    input  logic [       31:0] i_state,
    output logic [       31:0] o_data_term,
    output logic [       31:0] o_state_term
);

  localparam int unsigned DATA_BITS = 8 * BYTES;

  typedef logic [DATA_BITS-1:0] data_mask_t[32];
  typedef logic [31:0] state_mask_t[32];

  // bit-serial reflected crc, used only to build the masks
  function automatic logic [31:0] serial_step(input logic [31:0] state,
                                              input logic [DATA_BITS-1:0] data);
    logic [31:0] crc;
    crc = state;
    for (int unsigned bit_index = 0; bit_index < DATA_BITS; bit_index++) begin
      if (crc[0] ^ data[bit_index]) begin
        crc = (crc >> 1) ^ CRC32_POLY_REFLECTED;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  function automatic data_mask_t data_masks();
    data_mask_t masks;
    logic [31:0] columns[DATA_BITS];
    logic [DATA_BITS-1:0] row;
    for (int unsigned in_bit = 0; in_bit < DATA_BITS; in_bit++) begin
      columns[in_bit] = serial_step('0, DATA_BITS'(1) << in_bit);
    end
    for (int unsigned out_bit = 0; out_bit < 32; out_bit++) begin
      for (int unsigned in_bit = 0; in_bit < DATA_BITS; in_bit++) begin
        row[in_bit] = columns[in_bit][out_bit];
      end
      masks[out_bit] = row;
    end
    return masks;
  endfunction

  function automatic state_mask_t state_masks();
    state_mask_t masks;
    logic [31:0] columns[32];
    logic [31:0] row;
    for (int unsigned in_bit = 0; in_bit < 32; in_bit++) begin
      columns[in_bit] = serial_step(32'(1) << in_bit, '0);
    end
    for (int unsigned out_bit = 0; out_bit < 32; out_bit++) begin
      for (int unsigned in_bit = 0; in_bit < 32; in_bit++) begin
        row[in_bit] = columns[in_bit][out_bit];
      end
      masks[out_bit] = row;
    end
    return masks;
  endfunction

  localparam data_mask_t DATA_MASKS = data_masks();
  localparam state_mask_t STATE_MASKS = state_masks();

  // the crc is linear, so the data and state terms are formed apart and xored by the user
  always_comb begin
    for (int unsigned out_bit = 0; out_bit < 32; out_bit++) begin
      o_data_term[out_bit]  = ^(i_data & DATA_MASKS[out_bit]);
      o_state_term[out_bit] = ^(i_state & STATE_MASKS[out_bit]);
    end
  end

endmodule
