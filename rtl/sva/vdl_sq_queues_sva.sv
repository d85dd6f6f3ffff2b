// Checker for the internal queues of vdl_sq, which have no backpressure by design
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_queues_sva (
    input logic clk,
    input logic rst_n,
    input logic grant_push,
    input logic grant_room,
    input logic pl_push,
    input logic pl_room,
    input logic desc_push,
    input logic desc_room,
    input logic issued_push,
    input logic issued_room,
    input logic done_push,
    input logic done_room,
    input logic err_push,
    input logic err_room,
    input logic fetch_push,
    input logic fetch_room,
    input logic outstanding_push,
    input logic outstanding_room,
    input logic prep_push,
    input logic prep_room,
    input logic flush_push,
    input logic flush_room,
    input logic cqe_push,
    input logic cqe_room,
    input logic credit_push,
    input logic credit_room,
    input logic entry_push,
    input logic entry_room,
    input logic cmpl_complete,
    input logic cmpl_started,
    input logic [3:0] ops_out
);

  a_grant_queue :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_room);

  a_payload_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pl_push |-> pl_room);

  a_descriptor_queue :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_room);

  a_issued_queue :
  assert property (@(posedge clk) disable iff (!rst_n) issued_push |-> issued_room);

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_room);

  a_error_queue :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_room);

  a_fetch_queue :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> fetch_room);

  a_outstanding_queue :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_push |-> outstanding_room);

  a_prep_queue :
  assert property (@(posedge clk) disable iff (!rst_n) prep_push |-> prep_room);

  a_flush_queue :
  assert property (@(posedge clk) disable iff (!rst_n) flush_push |-> flush_room);

  a_cqe_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_push |-> cqe_room);

  a_credit_queue :
  assert property (@(posedge clk) disable iff (!rst_n) credit_push |-> credit_room);

  a_entry_queue :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_room);

  // Completions come from table entries only
  a_complete_started :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_complete |-> cmpl_started);

  a_ops_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ops_out <= 4'd8);

endmodule

bind vdl_sq vdl_sq_queues_sva u_vdl_sq_queues_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grant_push(u_issue.grant_valid),
    .grant_room(u_issue.grant_in_ready),
    .pl_push(u_issue.pl_push),
    .pl_room(u_issue.pl_in_ready),
    .desc_push(u_issue.send_now),
    .desc_room(u_issue.u_desc_queue.queue_in_ready),
    .issued_push(u_issue.rsp_valid_s1 && u_issue.rsp_new),
    .issued_room(u_issue.issued_in_ready),
    .done_push(u_prep.done_push),
    .done_room(u_prep.done_in_ready),
    .err_push(u_prep.rsp_valid_s1 && !u_prep.rsp_ok_s1),
    .err_room(u_prep.err_in_ready),
    .fetch_push(u_fetch.req_valid),
    .fetch_room(u_fetch.req_in_ready),
    .outstanding_push(u_fetch.out_push),
    .outstanding_room(u_fetch.out_in_ready),
    .prep_push(u_prep.new_valid),
    .prep_room(u_prep.new_in_ready),
    .flush_push(u_cmpl.flush_valid),
    .flush_room(u_cmpl.flush_in_ready),
    .cqe_push(u_cmpl.cqe_push),
    .cqe_room(u_cmpl.cqe_in_ready),
    .credit_push(u_cmpl.complete),
    .credit_room(u_cmpl.credit_in_ready),
    .entry_push(u_cmpl.entry_valid),
    .entry_room(u_cmpl.entry_in_ready),
    .cmpl_complete(u_cmpl.complete),
    .cmpl_started(u_cmpl.started),
    .ops_out(u_issue.ops_out)
);
