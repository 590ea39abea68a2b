interface tb_ctl_if (
  input logic clk
);
  import tmc_pkg::*;

  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;
  logic [NUM_QUEUES-1:0] irq;
  logic                  irq_err;

  // apb4 requester rules
  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable;
  endproperty

  property access_stable;
    @(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite)
                                     && $stable(pwdata) && $stable(pstrb);
  endproperty

  property enable_needs_select;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty

  // completer rules from the interface specification
  property no_wait_states;
    @(posedge clk) disable iff (!rst_n) psel && penable |-> pready;
  endproperty

  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  property ready_low_in_reset;
    @(posedge clk) !rst_n && reset_edges != 0 |-> !pready;
  endproperty

  property read_data_known;
    @(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite |-> !$isunknown(prdata) && !$isunknown(pslverr);
  endproperty

  property irq_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(irq) && !$isunknown(irq_err);
  endproperty

  a_setup_then_access: assert property (setup_then_access);
  a_access_stable: assert property (access_stable);
  a_enable_needs_select: assert property (enable_needs_select);
  a_no_wait_states: assert property (no_wait_states);
  a_ready_low_in_reset: assert property (ready_low_in_reset);
  a_read_data_known: assert property (read_data_known);
  a_irq_known: assert property (irq_known);

endinterface
