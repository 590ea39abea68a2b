module tmc_ram_1r1w
  import tmc_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    // read rows picked by a one-hot register instead of a binary mux
    parameter bit ROW_ONEHOT = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam ram_macro_e MACRO = ram_1r1w_macro(WIDTH, DEPTH);

  if (MACRO == RAM_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // same-address read is undefined here too, as in the macros
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
`ifndef SYNTHESIS
        if (i_wr_en && i_wr_addr == i_rd_addr) begin
          rd_data_r <= 'x;
        end
`endif
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro
    localparam int unsigned MACRO_W = ram_macro_width(MACRO);
    localparam int unsigned MACRO_D = ram_macro_depth(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILE_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0]             wr_macro_addr;
    logic [MACRO_ADDR_W-1:0]             rd_macro_addr;
    logic [       ROW_W-1:0]             wr_row;
    logic [       ROW_W-1:0]             rd_row;
    logic [      TILE_W-1:0]             wr_data;
    logic [        ROWS-1:0][TILE_W-1:0] row_rd_data;

    // The low address bits go to every macro and the high bits pick the row.
    assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);
    assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
    assign wr_data = TILE_W'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_en;
      logic rd_en;

      assign wr_en = i_wr_en && wr_row == ROW_W'(row);
      assign rd_en = i_rd_en && rd_row == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == RAM_FAKEREGFILE_64X64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .wen_in   (wr_en),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data[MACRO_W*column+:MACRO_W]),
              .wmask_in ('1),
              .rdata_out(row_rd_data[row][MACRO_W*column+:MACRO_W])
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_en),
              .wen_in   (wr_en),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data[MACRO_W*column+:MACRO_W]),
              .wmask_in ('1),
              .rdata_out(row_rd_data[row][MACRO_W*column+:MACRO_W])
          );
        end
      end
    end

    if (ROWS == 1) begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign o_rd_data = WIDTH'(row_rd_data[0]);
    end else begin : g_rows
      assign wr_row = i_wr_addr[$clog2(DEPTH)-1:MACRO_ADDR_W];
      assign rd_row = i_rd_addr[$clog2(DEPTH)-1:MACRO_ADDR_W];

      if (ROW_ONEHOT) begin : g_onehot
        logic [  ROWS-1:0] rd_hot_r;
        logic [TILE_W-1:0] rd_data;

        // Deep arrays keep one flop per row, so the row select after the
        // edge is one and-or level, with no decoder in front of the data.
        always_ff @(posedge i_clk) begin
          if (i_rd_en) begin
            for (int row = 0; row < ROWS; row++) begin
              rd_hot_r[row] <= (rd_row == ROW_W'(row));
            end
          end
        end

        always_comb begin
          rd_data = '0;
          for (int row = 0; row < ROWS; row++) begin
            rd_data = rd_data | (row_rd_data[row] & {TILE_W{rd_hot_r[row]}});
          end
        end

        assign o_rd_data = WIDTH'(rd_data);
      end else begin : g_binary
        logic [ROW_W-1:0] rd_row_r;

        // row of the last read, to select its data after the edge
        always_ff @(posedge i_clk) begin
          if (i_rd_en) begin
            rd_row_r <= rd_row;
          end
        end

        assign o_rd_data = WIDTH'(row_rd_data[rd_row_r]);
      end
    end
  end

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> 32'(i_rd_addr) < DEPTH);

  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));

  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));

  // the macros leave a read of the address being written undefined
  a_no_same_address :
  assert property (@(posedge i_clk) i_wr_en && i_rd_en |-> i_wr_addr != i_rd_addr);
`endif

endmodule
