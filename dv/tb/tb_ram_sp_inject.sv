module tb_ram_sp_inject #(
    parameter int unsigned WIDTH = 64
) (
    input logic             i_clk,
    input logic             i_en,
    input logic             i_we,
    input logic [WIDTH-1:0] i_rdata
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
    read_r <= i_en && !i_we;
  end

  // The bad word is forced half a cycle after the read edge and taken off
  // after the next edge, once every register has sampled it (#0). Forcing the
  // clean word back before the release keeps a wrapper whose output is a
  // register at the value it read.
  always @(negedge i_clk) begin
    if (read_r && tb_inject_pkg::armed) begin
      if (tb_inject_pkg::take_read(id, tb_inject_pkg::word_t'(i_rdata))) begin
        clean = i_rdata;
        bad   = clean ^ tb_inject_pkg::flip_mask[WIDTH-1:0];
        force tmc_ram_sp.o_rdata = bad;
        @(posedge i_clk);
        #0;
        force tmc_ram_sp.o_rdata = clean;
        release tmc_ram_sp.o_rdata;
      end
    end
  end
endmodule

bind tmc_ram_sp tb_ram_sp_inject #(
    .WIDTH(WIDTH)
) u_fault (
    .i_clk  (i_clk),
    .i_en   (i_en),
    .i_we   (i_we),
    .i_rdata(o_rdata)
);
