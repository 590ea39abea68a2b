module tmc_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [                    N-1:0] i_req,
    input  logic                             i_advance,
    output logic [                    N-1:0] o_grant,
    output logic [$clog2(N > 1 ? N : 2)-1:0] o_grant_idx
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);
  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);

  logic [IDX_W-1:0] ptr_r;
  logic [IDX_W-1:0] ptr_nxt;
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic [N-1:0] lower_grant;
  logic [N-1:0] upper_grant;
  logic [IDX_W-1:0] lower_idx;
  logic [IDX_W-1:0] upper_idx;

  // requests at or above the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = (IDX_W'(i) >= ptr_r);
    end
  end

  assign upper_req = i_req & upper_mask;

  // lowest set bit of each half
  always_comb begin
    lower_grant = '0;
    lower_idx   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        lower_grant = '0;
        lower_grant[i] = 1'b1;
        lower_idx = IDX_W'(i);
      end
    end
  end

  always_comb begin
    upper_grant = '0;
    upper_idx   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_grant = '0;
        upper_grant[i] = 1'b1;
        upper_idx = IDX_W'(i);
      end
    end
  end

  assign o_grant = (upper_req != '0) ? upper_grant : lower_grant;
  assign o_grant_idx = (upper_req != '0) ? upper_idx : lower_idx;

  // rotate past the taken grant
  always_comb begin
    ptr_nxt = ptr_r;
    if (i_advance && i_req != '0) begin
      ptr_nxt = (o_grant_idx == LAST_IDX) ? '0 : o_grant_idx + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) == (o_grant != '0));

  a_grant_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant != '0) |-> o_grant[o_grant_idx]);

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ptr_r) < N);
`endif

endmodule
