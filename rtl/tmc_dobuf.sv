module tmc_dobuf
  import tmc_pkg::*;
  import tmc_dlane_pkg::*;
(
    input logic i_clk,
    // used by the assertions only
    input logic i_rst_n,

    input logic                  i_wr_en,
    input logic [LINE_IDX_W-1:0] i_wr_line,
    input logic [    PAIR_W-1:0] i_wr_pair,

    input logic i_replica,

    input  logic                   i_rd_en       [FAR_READS],
    input  logic [BANK_ADDR_W-1:0] i_rd_even_addr[FAR_READS],
    input  logic [BANK_ADDR_W-1:0] i_rd_odd_addr [FAR_READS],
    output logic [     PAIR_W-1:0] o_rd_data     [FAR_READS],
    output logic [ PAIR_WORDS-1:0] o_rd_single   [FAR_READS],
    output logic [ PAIR_WORDS-1:0] o_rd_double   [FAR_READS]
);

  localparam int unsigned ROW_DEPTH = 64;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam int unsigned ROWS_A = BANK_DEPTH / ROW_DEPTH;
  localparam int unsigned ROW_SEL_W = BANK_ADDR_W - ROW_ADDR_W;

  logic [BANK_W-1:0] wr_code   [         2];
  logic [BANK_W-1:0] rd_code   [ FAR_READS] [2];
  logic [       1:0] bank_wr_en[FAR_COPIES];

  // An even line is always in the lower half of the pair and an odd line in
  // the upper half, so each bank encodes its own half and the line select of
  // the write side stays off the RAM inputs.
  for (genvar bank = 0; bank < 2; bank++) begin : g_enc
    for (genvar word = 0; word < LINE_WORDS; word++) begin : g_word
      tmc_secded_enc u_enc (
          .i_data(i_wr_pair[LINE_W*bank+ECC_DATA_W*word+:ECC_DATA_W]),
          .o_code(wr_code[bank][ECC_CODE_W*word+:ECC_CODE_W])
      );
    end
  end

  // Every line is written to copy A, and the lines below 16 KB to copy B as
  // well, so that two far matches can read in the same cycle. Each copy is
  // split by line parity, so a 16-byte source range that crosses a line
  // boundary is one read of each bank.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_write
    assign bank_wr_en[COPY_A][bank] = i_wr_en && (i_wr_line[0] == 1'(bank));
    assign bank_wr_en[COPY_B][bank] = i_wr_en && (i_wr_line[0] == 1'(bank))
                                   && (i_wr_line[LINE_IDX_W-1:BANK_B_ADDR_W+1] == '0);
  end

  // A far read takes a line of each bank, and one of the two may be a line
  // that the copy does not use. That line can be the one being written, a
  // read that the macros leave undefined, so the RAM skips the read and its
  // output keeps the earlier line.

  // copy A
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_a
    logic [BANK_ADDR_W-1:0]             wr_addr;
    logic [BANK_ADDR_W-1:0]             rd_addr;
    logic                               rd_en;
    logic [     ROWS_A-1:0]             rd_hot_r;
    logic [     ROWS_A-1:0][BANK_W-1:0] row_code;
    logic [     BANK_W-1:0]             rd_data;

    assign wr_addr = i_wr_line[LINE_IDX_W-1:1];
    assign rd_addr = (bank == 0) ? i_rd_even_addr[READ_A] : i_rd_odd_addr[READ_A];
    assign rd_en   = i_rd_en[READ_A] && !(bank_wr_en[COPY_A][bank] && wr_addr == rd_addr);

    // In a 4 KB job rows 1 and 2 hold the lines of row 0 again, at the same
    // address within the row, and are read on ports of their own.
    for (genvar row = 0; row < ROWS_A; row++) begin : g_row
      logic                  wr_en;
      logic                  row_rd_en;
      logic [ROW_ADDR_W-1:0] row_rd_addr;

      if (row >= 1 && row <= REPLICA_ROWS) begin : g_replica
        localparam int unsigned READ = READ_A1 + row - 1;
        logic [ROW_ADDR_W-1:0] replica_addr;

        assign replica_addr = (bank == 0) ? ROW_ADDR_W'(i_rd_even_addr[READ])
                                          : ROW_ADDR_W'(i_rd_odd_addr[READ]);
        assign wr_en = bank_wr_en[COPY_A][bank] && (wr_addr[BANK_ADDR_W-1:ROW_ADDR_W] == ROW_SEL_W'(row)
            || (i_replica && wr_addr[BANK_ADDR_W-1:ROW_ADDR_W] == '0));
        assign row_rd_en = i_replica
            ? i_rd_en[READ] && !(wr_en && ROW_ADDR_W'(wr_addr) == replica_addr)
            : rd_en && rd_addr[BANK_ADDR_W-1:ROW_ADDR_W] == ROW_SEL_W'(row);
        assign row_rd_addr = i_replica ? replica_addr : ROW_ADDR_W'(rd_addr);
      end else begin : g_main
        assign wr_en = bank_wr_en[COPY_A][bank] && wr_addr[BANK_ADDR_W-1:ROW_ADDR_W] == ROW_SEL_W'(row);
        assign row_rd_en = rd_en && rd_addr[BANK_ADDR_W-1:ROW_ADDR_W] == ROW_SEL_W'(row);
        assign row_rd_addr = ROW_ADDR_W'(rd_addr);
      end

      tmc_ram_1r1w #(
          .WIDTH(BANK_W),
          .DEPTH(ROW_DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en),
          .i_wr_addr(ROW_ADDR_W'(wr_addr)),
          .i_wr_data(wr_code[bank]),
          .i_rd_en  (row_rd_en),
          .i_rd_addr(row_rd_addr),
          .o_rd_data(row_code[row])
      );
    end

    // One flop per row picks the main port's data after the edge in one
    // and-or level, with no decoder in front of the data.
    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        for (int row = 0; row < ROWS_A; row++) begin
          rd_hot_r[row] <= (rd_addr[BANK_ADDR_W-1:ROW_ADDR_W] == ROW_SEL_W'(row));
        end
      end
    end

    always_comb begin
      rd_data = '0;
      for (int row = 0; row < ROWS_A; row++) begin
        rd_data = rd_data | (row_code[row] & {BANK_W{rd_hot_r[row]}});
      end
    end

    assign rd_code[READ_A][bank] = rd_data;
    for (genvar port = 0; port < REPLICA_ROWS; port++) begin : g_replica_code
      assign rd_code[READ_A1+port][bank] = row_code[port+1];
    end
  end

  // copy B
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_b
    logic [BANK_ADDR_W-1:0] rd_addr;
    logic                   rd_en;

    assign rd_addr = (bank == 0) ? i_rd_even_addr[READ_B] : i_rd_odd_addr[READ_B];
    assign rd_en   = i_rd_en[READ_B]
                  && !(bank_wr_en[COPY_B][bank] && i_wr_line[LINE_IDX_W-1:1] == rd_addr);

    tmc_ram_1r1w #(
        .WIDTH     (BANK_W),
        .DEPTH     (BANK_B_DEPTH),
        .ROW_ONEHOT(1'b1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[COPY_B][bank]),
        .i_wr_addr(i_wr_line[BANK_B_ADDR_W:1]),
        .i_wr_data(wr_code[bank]),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr[BANK_B_ADDR_W-1:0]),
        .o_rd_data(rd_code[READ_B][bank])
    );
  end

  // SECDED on every read port
  for (genvar read = 0; read < FAR_READS; read++) begin : g_read
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      for (genvar word = 0; word < LINE_WORDS; word++) begin : g_dec
        tmc_secded_dec u_dec (
            .i_code      (rd_code[read][bank][ECC_CODE_W*word+:ECC_CODE_W]),
            .o_data      (o_rd_data[read][LINE_W*bank+ECC_DATA_W*word+:ECC_DATA_W]),
            .o_single_err(o_rd_single[read][LINE_WORDS*bank+word]),
            .o_double_err(o_rd_double[read][LINE_WORDS*bank+word])
        );
      end
    end
  end

`ifndef SYNTHESIS
  a_wr_line_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_line));

  // a far read spans two consecutive lines, so the even line is in the odd
  // line's pair or in the next pair
  for (genvar read = 0; read < FAR_READS; read++) begin : g_check
    a_rd_addr_known :
    assert property (@(posedge i_clk) i_rd_en[read] |-> !$isunknown(
        {i_rd_even_addr[read], i_rd_odd_addr[read]}
    ));

    a_rd_lines_adjacent :
    assert property (@(posedge i_clk) i_rd_en[read] |->
      i_rd_even_addr[read] == i_rd_odd_addr[read] ||
      i_rd_even_addr[read] == i_rd_odd_addr[read] + 1'b1);
  end

  // the replica ports read lines of a 4 KB page only
  for (genvar read = READ_A1; read < FAR_READS; read++) begin : g_replica_check
    a_replica_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en[read] |-> i_replica
      && 32'(i_rd_even_addr[read]) < PAGE_4K / (2 * LINE_BYTES)
      && 32'(i_rd_odd_addr[read]) < PAGE_4K / (2 * LINE_BYTES));
  end

  // replica rows are written exactly when row 0 is, in a 4 KB job
  for (genvar bank = 0; bank < 2; bank++) begin : g_replica_write
    for (genvar row = 1; row <= REPLICA_ROWS; row++) begin : g_row
      a_replica_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_wr_en, i_replica, i_wr_line})
        |-> g_bank_a[bank].g_row[row].wr_en
        == (bank_wr_en[COPY_A][bank]
            && (i_replica ? i_wr_line[LINE_IDX_W-1:1] < BANK_ADDR_W'(ROW_DEPTH)
                          : 32'(i_wr_line[LINE_IDX_W-1:1]) / ROW_DEPTH == row)));
    end
  end

  // the main port leaves the replica rows to their own ports
  a_main_not_replica :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replica && i_rd_en[READ_A] |->
    (32'(i_rd_even_addr[READ_A]) / ROW_DEPTH == 0 || 32'(i_rd_even_addr[READ_A]) / ROW_DEPTH > REPLICA_ROWS)
    && (32'(i_rd_odd_addr[READ_A]) / ROW_DEPTH == 0 || 32'(i_rd_odd_addr[READ_A]) / ROW_DEPTH > REPLICA_ROWS));

`endif

endmodule
