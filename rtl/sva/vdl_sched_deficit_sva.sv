// Checker for vdl_sched_deficit
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sched_deficit_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       estimate_valid,
    input logic       pending_in_ready,
    input logic       pending_valid,
    input logic       charge_valid,
    input logic [9:0] charge_qpn,
    input logic       rmw_valid_s3,
    input logic [9:0] rmw_qpn_s3
);

  // Estimates and charges
  a_estimate_room :
  assert property (@(posedge clk) disable iff (!rst_n) estimate_valid |-> pending_in_ready);

  a_charge_after_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> pending_valid);

  // The write-back lands in the cycle the pacer releases the QP, so a released QP is never
  // searched on an old positive bit.
  a_write_back_with_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_valid |-> ##3 rmw_valid_s3 && rmw_qpn_s3 == $past(
      charge_qpn, 3
  ));

endmodule

bind vdl_sched_deficit vdl_sched_deficit_sva u_vdl_sched_deficit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .estimate_valid(estimate_valid),
    .pending_in_ready(pending_in_ready),
    .pending_valid(pending_valid),
    .charge_valid(charge_valid),
    .charge_qpn(charge_qpn),
    .rmw_valid_s3(rmw_valid_s3),
    .rmw_qpn_s3(rmw_qpn_s3)
);
