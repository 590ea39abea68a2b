interface tb_axi_if (
  input logic clk
);
  import tmc_pkg::*;

  logic                rst_n;

  logic                arvalid;
  logic                arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0]   araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                armmussidv;
  logic [PASID_W-1:0]  armmussid;

  logic                rvalid;
  logic                rready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0]   rdata;
  logic [1:0]          rresp;
  logic                rlast;

  logic                awvalid;
  logic                awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0]   awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                awmmussidv;
  logic [PASID_W-1:0]  awmmussid;

  logic                wvalid;
  logic                wready;
  logic [DATA_W-1:0]   wdata;
  logic [STRB_W-1:0]   wstrb;
  logic                wlast;

  logic                bvalid;
  logic                bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0]          bresp;

  // address space of the queue that the offered request serves, set by the
  // memory model from its buffers; known is low where no buffer holds the address
  logic                ar_space_known;
  pasid_t              ar_space;
  logic                aw_space_known;
  pasid_t              aw_space;

  // handshake stability
  property ar_stable;
    @(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable(arid) && $stable(araddr) && $stable(arlen)
                              && $stable(arsize) && $stable(arburst) && $stable(arcache)
                              && $stable(arprot) && $stable(arlock) && $stable(arqos)
                              && $stable(armmussidv) && $stable(armmussid);
  endproperty

  property aw_stable;
    @(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable(awid) && $stable(awaddr) && $stable(awlen)
                              && $stable(awsize) && $stable(awburst) && $stable(awcache)
                              && $stable(awprot) && $stable(awlock) && $stable(awqos)
                              && $stable(awmmussidv) && $stable(awmmussid);
  endproperty

  property w_stable;
    @(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast);
  endproperty

  property r_stable;
    @(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rid) && $stable(rdata) && $stable(rresp)
                            && $stable(rlast);
  endproperty

  property b_stable;
    @(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp);
  endproperty

  // request attributes
  property ar_attributes;
    @(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen <= 8'd7 && arsize == 3'd5 && arburst == 2'b01 && araddr[4:0] == '0
                  && {1'b0, araddr[7:5]} + {1'b0, arlen[2:0]} <= 4'd7
                  && arcache == 4'b0011 && arprot[2:1] == 2'b01 && !arlock && arqos == '0;
  endproperty

  property aw_attributes;
    @(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen <= 8'd7 && awsize == 3'd5 && awburst == 2'b01 && awaddr[4:0] == '0
                  && {1'b0, awaddr[7:5]} + {1'b0, awlen[2:0]} <= 4'd7
                  && awcache == 4'b0011 && awprot[2:1] == 2'b01 && !awlock && awqos == '0;
  endproperty

  // every request carries the space and privilege of the queue it serves
  property ar_space_match;
    @(posedge clk) disable iff (!rst_n)
      arvalid && ar_space_known |-> armmussidv == ar_space.valid && armmussid == ar_space.pasid
                                    && arprot[0] == ar_space.priv;
  endproperty

  property aw_space_match;
    @(posedge clk) disable iff (!rst_n)
      awvalid && aw_space_known |-> awmmussidv == aw_space.valid && awmmussid == aw_space.pasid
                                    && awprot[0] == aw_space.priv;
  endproperty

  property ar_untagged_zero;
    @(posedge clk) disable iff (!rst_n) arvalid && !armmussidv |-> armmussid == '0;
  endproperty

  property aw_untagged_zero;
    @(posedge clk) disable iff (!rst_n) awvalid && !awmmussidv |-> awmmussid == '0;
  endproperty

  property controls_known;
    @(posedge clk) disable iff (!rst_n)
      !$isunknown({arvalid, awvalid, wvalid, rready, bready});
  endproperty

  // rready and bready high from the second cycle after reset
  property ready_held;
    @(posedge clk) rst_n && $past(rst_n) |-> rready && bready;
  endproperty

  // registered outputs are low from the first edge that samples reset
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  property quiet_in_reset;
    @(posedge clk) !rst_n && reset_edges != 0 |-> !arvalid && !awvalid && !wvalid && !rready
                                                  && !bready;
  endproperty

  a_ar_stable: assert property (ar_stable);
  a_aw_stable: assert property (aw_stable);
  a_w_stable: assert property (w_stable);
  a_r_stable: assert property (r_stable);
  a_b_stable: assert property (b_stable);
  a_ar_attributes: assert property (ar_attributes);
  a_aw_attributes: assert property (aw_attributes);
  a_ar_space_match: assert property (ar_space_match);
  a_aw_space_match: assert property (aw_space_match);
  a_ar_untagged_zero: assert property (ar_untagged_zero);
  a_aw_untagged_zero: assert property (aw_untagged_zero);
  a_controls_known: assert property (controls_known);
  a_ready_held: assert property (ready_held);
  a_quiet_in_reset: assert property (quiet_in_reset);

endinterface
