package tmc_secded_pkg;

  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;
  localparam int unsigned SECDED_CODE_W = SECDED_DATA_W + SECDED_CHECK_W;

  typedef logic [SECDED_CHECK_W-1:0] secded_column_t;
  typedef logic [SECDED_DATA_W-1:0] secded_row_t;

  // Hsiao columns: all 56 weight-3 patterns in ascending order, then the
  // first eight weight-5 patterns
  function automatic secded_column_t secded_column(input int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == weight) begin
          if (found == index) begin
            return secded_column_t'(value);
          end
          found++;
        end
      end
    end
    return '0;
  endfunction

  typedef secded_column_t secded_columns_t[SECDED_DATA_W];
  typedef secded_row_t secded_rows_t[SECDED_CHECK_W];

  function automatic secded_columns_t secded_column_table();
    secded_columns_t table_out;
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      table_out[bit_index] = secded_column(bit_index);
    end
    return table_out;
  endfunction

  function automatic secded_rows_t secded_row_table();
    secded_rows_t table_out;
    secded_row_t mask;
    secded_column_t column;
    for (int unsigned row = 0; row < SECDED_CHECK_W; row++) begin
      for (int unsigned bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
        column = secded_column(bit_index);
        mask[bit_index] = column[row];
      end
      table_out[row] = mask;
    end
    return table_out;
  endfunction

  localparam secded_columns_t SECDED_COLUMNS = secded_column_table();
  localparam secded_rows_t SECDED_ROWS = secded_row_table();

endpackage
