// Round-robin arbiter checker

module kgw_rr_arb_chk #(
    parameter int N = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                        N-1:0] req,
    input logic [                        N-1:0] grant,
    input logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  // One grant, to a requester, whenever anyone asks
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_grant_some :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) |-> grant[grant_index]);

endmodule

bind kgw_rr_arb kgw_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .grant(grant),
    .grant_index(grant_index)
);
