// Checker for vdl_rr_arb, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rr_arb_sva #(
    parameter N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] req,
    input logic [        N-1:0] grant,
    input logic [$clog2(N)-1:0] grant_index
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant);

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> grant[grant_index]);

endmodule

bind vdl_rr_arb vdl_rr_arb_sva #(
    .N(N)
) u_vdl_rr_arb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_index(grant_index)
);
