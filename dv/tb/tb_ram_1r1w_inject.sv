module tb_ram_1r1w_inject #(
    parameter int unsigned WIDTH = 64
) (
    input logic             i_clk,
    input logic             i_rd_en,
    input logic [WIDTH-1:0] i_rd_data
);
  int id;
  logic read_r;
  logic [WIDTH-1:0] clean;
  logic [WIDTH-1:0] bad;

  initial begin
    if (WIDTH > tb_inject_pkg::MAX_WIDTH) begin
      $fatal(1, "%m: RAM wider than the fault hook");
    end
    id = tb_inject_pkg::register($sformatf("%m"));
  end

  always @(posedge i_clk) begin
    read_r <= i_rd_en;
  end

  // same force window as in tb_ram_sp_inject
  always @(negedge i_clk) begin
    if (read_r && tb_inject_pkg::armed) begin
      if (tb_inject_pkg::take_read(id, tb_inject_pkg::word_t'(i_rd_data))) begin
        clean = i_rd_data;
        bad   = clean ^ tb_inject_pkg::flip_mask[WIDTH-1:0];
        force tmc_ram_1r1w.o_rd_data = bad;
        @(posedge i_clk);
        #0;
        force tmc_ram_1r1w.o_rd_data = clean;
        release tmc_ram_1r1w.o_rd_data;
      end
    end
  end
endmodule

bind tmc_ram_1r1w tb_ram_1r1w_inject #(
    .WIDTH(WIDTH)
) u_fault (
    .i_clk    (i_clk),
    .i_rd_en  (i_rd_en),
    .i_rd_data(o_rd_data)
);
