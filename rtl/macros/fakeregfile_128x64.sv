module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem_r[128];

  // a set mask bit writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // The output holds between reads. A read of the row being written in the
  // same cycle is undefined in the macro, so the written bits read as X.
  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && waddr_in == raddr_in) begin
      rdata_out <= (mem_r[raddr_in] & ~wmask_in) | (wmask_in & {64{1'bx}});
    end else if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
