module tmc_secded_tb;

  import tmc_secded_pkg::*;

  localparam int unsigned NUM_WORDS = 200;
  localparam int unsigned PAIRS_PER_WORD = 100;
  localparam int unsigned SEED = 5;

  logic [SECDED_DATA_W-1:0] data;
  logic [SECDED_CODE_W-1:0] code;
  logic [SECDED_CODE_W-1:0] received;
  logic [SECDED_DATA_W-1:0] corrected;
  logic single_err;
  logic double_err;
  logic [SECDED_CHECK_W-1:0] column;
  logic [SECDED_CHECK_W-1:0] expected_check;
  int unsigned errors;
  int unsigned singles;
  int unsigned doubles;
  int unsigned first;
  int unsigned second;

  tmc_secded_enc u_enc (
      .i_data(data),
      .o_code(code)
  );

  tmc_secded_dec u_dec (
      .i_code      (received),
      .o_data      (corrected),
      .o_single_err(single_err),
      .o_double_err(double_err)
  );

  task automatic check(input string what, input logic want_single, input logic want_double,
                       input logic want_data);
    #1;
    if (single_err !== want_single || double_err !== want_double) begin
      $error("%s: data %h single %b double %b", what, data, single_err, double_err);
      errors = errors + 1;
    end
    if (want_data && corrected !== data) begin
      $error("%s: data %h corrected to %h", what, data, corrected);
      errors = errors + 1;
    end
  endtask

  initial begin
    void'($urandom(SEED));
    errors  = 0;
    singles = 0;
    doubles = 0;

    // code properties, checked independently of the package functions
    for (int i = 0; i < SECDED_DATA_W; i++) begin
      data = SECDED_DATA_W'(1) << i;
      #1;
      column = code[SECDED_CODE_W-1:SECDED_DATA_W];
      if ($countones(column) % 2 != 1 || $countones(column) < 3) begin
        $error("column %0d is %b, not odd weight of at least 3", i, column);
        errors = errors + 1;
      end
      for (int j = 0; j < i; j++) begin
        data = SECDED_DATA_W'(1) << j;
        #1;
        if (code[SECDED_CODE_W-1:SECDED_DATA_W] == column) begin
          $error("columns %0d and %0d are equal", i, j);
          errors = errors + 1;
        end
      end
    end

    for (int word = 0; word < NUM_WORDS; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = {$urandom(), $urandom()};
      endcase
      #1;

      // linearity of the check bits
      expected_check = '0;
      for (int i = 0; i < SECDED_DATA_W; i++) begin
        if (data[i]) begin
          expected_check = expected_check ^ tmc_secded_pkg::SECDED_COLUMNS[i];
        end
      end
      if (code[SECDED_CODE_W-1:SECDED_DATA_W] !== expected_check) begin
        $error("check bits %h for data %h, expected %h", code[SECDED_CODE_W-1:SECDED_DATA_W], data,
               expected_check);
        errors = errors + 1;
      end

      received = code;
      check("clean", 1'b0, 1'b0, 1'b1);

      // every single flip
      for (int i = 0; i < SECDED_CODE_W; i++) begin
        received = code;
        received[i] = ~received[i];
        check("single", 1'b1, 1'b0, 1'b1);
        singles = singles + 1;
      end

      // random distinct pairs
      for (int k = 0; k < PAIRS_PER_WORD; k++) begin
        first  = $urandom_range(SECDED_CODE_W - 1);
        second = $urandom_range(SECDED_CODE_W - 2);
        if (second >= first) begin
          second = second + 1;
        end
        received = code;
        received[first] = ~received[first];
        received[second] = ~received[second];
        check("double", 1'b0, 1'b1, 1'b0);
        doubles = doubles + 1;
      end
    end

    if (errors != 0) begin
      $fatal(1, "TEST FAILED tmc_secded_tb, %0d errors", errors);
    end
    $display("TEST PASSED tmc_secded_tb, %0d words, %0d single and %0d double flips", NUM_WORDS,
             singles, doubles);
    $finish;
  end

endmodule
