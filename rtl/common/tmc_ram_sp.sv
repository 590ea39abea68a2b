module tmc_ram_sp
  import tmc_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam ram_macro_e MACRO = ram_sp_macro(WIDTH, DEPTH);

  if (MACRO == RAM_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
    localparam int unsigned MACRO_W = ram_macro_width(MACRO);
    localparam int unsigned MACRO_D = ram_macro_depth(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILE_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0]             macro_addr;
    logic [       ROW_W-1:0]             row_sel;
    logic [      TILE_W-1:0]             wdata;
    logic [        ROWS-1:0][TILE_W-1:0] row_rdata;

    // The low address bits go to every macro and the high bits pick the row.
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata = TILE_W'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = i_en && row_sel == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[MACRO_W*column+:MACRO_W]),
            .rd_out (row_rdata[row][MACRO_W*column+:MACRO_W])
        );
      end
    end

    if (ROWS == 1) begin : g_one_row
      assign row_sel = '0;
      assign o_rdata = WIDTH'(row_rdata[0]);
    end else begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      assign row_sel = i_addr[$clog2(DEPTH)-1:MACRO_ADDR_W];

      // row of the last read, to select its data after the edge
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rd_row_r <= row_sel;
        end
      end

      assign o_rdata = WIDTH'(row_rdata[rd_row_r]);
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);

  a_inputs_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
