// Checker for the timer wheel's slot walker, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_tmr_walk_sva (
    input logic clk,
    input logic rst_n,
    input logic visit_push,
    input logic visit_in_ready,
    input logic start0,
    input logic start1
);

  a_visit_room :
  assert property (@(posedge clk) disable iff (!rst_n) visit_push |-> visit_in_ready);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(start0 && start1));

endmodule

bind vdl_tmr_walk vdl_tmr_walk_sva u_vdl_tmr_walk_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .visit_push    (read_busy),
    .visit_in_ready(visit_in_ready),
    .start0        (start0),
    .start1        (start1)
);
