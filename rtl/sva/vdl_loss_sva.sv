// Checker for vdl_loss, bound to the unit top
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_loss_sva #(
    parameter QPN_W   = 10,
    parameter OP_W    = 4,
    parameter ARG_W   = 256,
    parameter FRAME_W = 232,
    parameter CMD_W   = 2,
    parameter TICK_W  = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init_done,
    input logic               req_valid,
    input logic               req_ready,
    input logic [  QPN_W-1:0] req_qpn,
    input logic [   OP_W-1:0] req_op,
    input logic [  ARG_W-1:0] req_arg,
    input logic               frame_valid,
    input logic               frame_ready,
    input logic [FRAME_W-1:0] frame,
    input logic               sched_req,
    input logic               sched_grant,
    input logic               pkt_ready,
    input logic               rdresp_ready,
    input logic               tmr_valid,
    input logic [  QPN_W-1:0] tmr_qpn,
    input logic [  CMD_W-1:0] tmr_cmd,
    input logic [ TICK_W-1:0] tmr_ticks,
    input logic [        1:0] bank_push,
    input logic [        1:0] bank_in_ready,
    input logic               build_push,
    input logic               build_in_ready,
    input logic               frame_push,
    input logic               frame_in_ready,
    input logic               flight_out_valid,
    input logic               rsp_valid,
    input logic               rxo_ackq_valid,
    input logic               ctx_ackq_valid
);

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !req_valid && !frame_valid &&
                   !sched_req && !pkt_ready && !rdresp_ready && !tmr_valid);

  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !sched_req && !pkt_ready &&
                   !rdresp_ready);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, frame_valid, sched_req, pkt_ready, rdresp_ready, tmr_valid}
  ));

  // Handshakes held until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid &&
                   $stable(
      {req_qpn, req_op, req_arg}
  ));

  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=>
                   frame_valid && $stable(
      frame
  ));

  // Queues never refuse a push
  a_ackq_room :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_push & ~bank_in_ready) == 2'b00);

  a_build_room :
  assert property (@(posedge clk) disable iff (!rst_n) build_push |-> build_in_ready);

  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_push |-> frame_in_ready);

  // The context's NAK requests and vdl_rxo's ACK requests come from the write-back of
  // different ops, so they share one bank port.
  a_front_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxo_ackq_valid && ctx_ackq_valid));

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> flight_out_valid);

  // Environment: a grant only answers a request
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sched_grant |-> sched_req);

  a_command_known :
  assert property (@(posedge clk) disable iff (!rst_n) tmr_valid |-> !$isunknown(
      {tmr_qpn, tmr_cmd, tmr_ticks}
  ));

endmodule

bind vdl_loss vdl_loss_sva u_vdl_loss_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (ctx_init_done),
    .req_valid       (loss_ctx_req_valid),
    .req_ready       (ctx_loss_req_ready),
    .req_qpn         (loss_ctx_req_qpn),
    .req_op          (loss_ctx_req_op),
    .req_arg         (loss_ctx_req_arg),
    .frame_valid     (loss_txb_ack_valid),
    .frame_ready     (txb_loss_ack_ready),
    .frame           (frame_out),
    .sched_req       (loss_sched_ack_req),
    .sched_grant     (sched_loss_ack_grant),
    .pkt_ready       (loss_rxp_pkt_ready),
    .rdresp_ready    (loss_rxo_rdresp_ready),
    .tmr_valid       (loss_tmr_valid),
    .tmr_qpn         (loss_tmr_qpn),
    .tmr_cmd         (loss_tmr_cmd),
    .tmr_ticks       (loss_tmr_ticks),
    .bank_push       (bank_push),
    .bank_in_ready   (bank_in_ready),
    .build_push      (ackq_pop),
    .build_in_ready  (build_in_ready),
    .frame_push      (frame_push),
    .frame_in_ready  (frame_in_ready),
    .flight_out_valid(flight_out_valid),
    .rsp_valid       (ctx_loss_rsp_valid),
    .rxo_ackq_valid  (rxo_loss_ackq_valid),
    .ctx_ackq_valid  (ctx_loss_ackq_valid)
);

// Checker for the parked job-full NAKs
module vdl_loss_park_sva #(
    parameter WAKE_W   = 6,
    parameter WAKE_MAX = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              park_push,
    input logic              park_in_ready,
    input logic              job_freed,
    input logic              wake_fire,
    input logic              front_push,
    input logic              tmr_push,
    input logic [WAKE_W-1:0] wake_credit
);

  // Each QP is parked at most once, so the 1,024 entries never fill
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_in_ready);

  a_wake_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wake_fire |-> !front_push && !tmr_push);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wake_credit <= WAKE_MAX);

  // Only a freed job earns a credit
  a_credit_source :
  assert property (@(posedge clk) disable iff (!rst_n) !job_freed |=> wake_credit <= $past(
      wake_credit
  ));

  c_wake :
  cover property (@(posedge clk) disable iff (!rst_n) wake_fire);

endmodule

bind vdl_loss vdl_loss_park_sva #(
    .WAKE_W  (WAKE_W),
    .WAKE_MAX(WAKE_MAX)
) u_park_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .park_push    (rxo_loss_park_valid),
    .park_in_ready(park_in_ready),
    .job_freed    (rxo_loss_job_freed),
    .wake_fire    (wake_fire),
    .front_push   (front_push),
    .tmr_push     (tmr_loss_ackq_valid),
    .wake_credit  (wake_credit)
);
