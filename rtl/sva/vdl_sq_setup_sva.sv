// Checker for the drain report and the stale marks of vdl_sq
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_setup_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] req_marks_fill,
    input logic [2:0] req_fill,
    input logic [4:0] out_marks_fill,
    input logic [4:0] out_fill,
    input logic [2:0] new_marks_fill,
    input logic [2:0] new_fill,
    input logic [4:0] done_marks_fill,
    input logic [4:0] done_fill,
    input logic       setup_s1,
    input logic       setup_s2,
    input logic       fetched_taken,
    input logic       prepared_taken,
    input logic       fetched_stale,
    input logic       prepared_stale,
    input logic       flush_go,
    input logic       probe_busy,
    input logic       pipe_wait
);

  // Every mark stays with its FIFO entry
  a_req_marks :
  assert property (@(posedge clk) disable iff (!rst_n) req_marks_fill == req_fill);

  a_out_marks :
  assert property (@(posedge clk) disable iff (!rst_n) out_marks_fill == out_fill);

  a_new_marks :
  assert property (@(posedge clk) disable iff (!rst_n) new_marks_fill == new_fill);

  a_done_marks :
  assert property (@(posedge clk) disable iff (!rst_n) done_marks_fill == done_fill);

  // No result passes a set-up on its way through the state loop, so the marks it sets cover
  // every result taken after it
  a_setup_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_s1 || setup_s2 |-> !fetched_taken && !prepared_taken);

  // A QP flushes only once none of its packets is left on the way to the wire
  a_flush_after_packets :
  assert property (@(posedge clk) disable iff (!rst_n) flush_go |-> !probe_busy);

  c_stale_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) fetched_taken && fetched_stale);

  c_stale_preparation :
  cover property (@(posedge clk) disable iff (!rst_n) prepared_taken && prepared_stale);

  c_pipe_wait :
  cover property (@(posedge clk) disable iff (!rst_n) pipe_wait);

endmodule

bind vdl_sq vdl_sq_setup_sva u_vdl_sq_setup_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_marks_fill(u_fetch.u_req_marks.write_ptr - u_fetch.u_req_marks.read_ptr),
    .req_fill(u_fetch.req_fill[2:0]),
    .out_marks_fill(u_fetch.u_out_marks.write_ptr - u_fetch.u_out_marks.read_ptr),
    .out_fill(u_fetch.out_fill[4:0]),
    .new_marks_fill(u_prep.u_new_marks.write_ptr - u_prep.u_new_marks.read_ptr),
    .new_fill(u_prep.new_fill[2:0]),
    .done_marks_fill(u_prep.u_done_marks.write_ptr - u_prep.u_done_marks.read_ptr),
    .done_fill(u_prep.done_fill[4:0]),
    .setup_s1(u_main.setup_s1),
    .setup_s2(u_main.setup_s2),
    .fetched_taken(u_main.fetched_valid && u_main.fetched_ready),
    .prepared_taken(u_main.prepared_valid && u_main.prepared_ready),
    .fetched_stale(u_main.fetched_stale),
    .prepared_stale(u_main.prepared_stale),
    .flush_go(u_main.flush_go),
    .probe_busy(u_main.probe_busy),
    .pipe_wait(u_main.pipe_wait)
);
