// Checker for vdl_ctx, bound to the unit top
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_ctx_sva #(
    parameter QPN_W = 10,
    parameter OP_W = 4,
    parameter ARG_W = 256,
    parameter TAG_W = 8,
    parameter ST_W = 4,
    parameter [OP_W-1:0] OP_RX_REQ = 4'h4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic [      9:0] valid,
    input logic [      9:0] ready,
    input logic [QPN_W-1:0] sq_qpn,
    input logic [ OP_W-1:0] sq_op,
    input logic [ARG_W-1:0] sq_arg,
    input logic [TAG_W-1:0] sq_tag,
    input logic [QPN_W-1:0] rxo_qpn,
    input logic [ OP_W-1:0] rxo_op,
    input logic [ARG_W-1:0] rxo_arg,
    input logic [TAG_W-1:0] rxo_tag,
    input logic [QPN_W-1:0] loss_qpn,
    input logic [ OP_W-1:0] loss_op,
    input logic [ARG_W-1:0] loss_arg,
    input logic [TAG_W-1:0] loss_tag,
    input logic [QPN_W-1:0] tmr_qpn,
    input logic [ OP_W-1:0] tmr_op,
    input logic [ARG_W-1:0] tmr_arg,
    input logic [TAG_W-1:0] tmr_tag,
    input logic [QPN_W-1:0] host_qpn,
    input logic [ OP_W-1:0] host_op,
    input logic [ARG_W-1:0] host_arg,
    input logic [QPN_W-1:0] snap_qpn,
    input logic [QPN_W-1:0] dma_err_qpn,
    input logic [ ST_W-1:0] dma_err_cause,
    input logic [QPN_W-1:0] sq_err_qpn,
    input logic [ ST_W-1:0] sq_err_cause,
    input logic [      2:0] sq_err_syn,
    input logic [     23:0] sq_err_psn,
    input logic [QPN_W-1:0] host_err_qpn,
    input logic [ ST_W-1:0] host_err_cause,
    input logic [QPN_W-1:0] drain_qpn,
    input logic [      5:0] rsp_valid,
    input logic             upd_valid,
    input logic             upd_to_error,
    input logic             valid_s1,
    input logic             valid_s2,
    input logic             valid_s3,
    input logic             valid_s4,
    input logic             valid_s5,
    input logic [QPN_W-1:0] qpn_s1,
    input logic [QPN_W-1:0] qpn_s2,
    input logic [QPN_W-1:0] qpn_s3,
    input logic [QPN_W-1:0] qpn_s4,
    input logic [      7:0] cum_offset_s5,
    input logic [     23:0] in_flight_s5,
    input logic             await_una_s5,
    input logic             ackq_valid,
    input logic             to_error_s5,
    input logic             nak_pending_s5,
    input logic             ack_pending_s5,
    input logic             bitmap_s5,
    input logic             round_open_s5,
    input logic             check_valid,
    input logic             check_sampled,
    input logic             check_busy,
    input logic [ OP_W-1:0] op_s5,
    input logic             ok_s5,
    input logic [      8:0] end_sum_s5,
    input logic             error_in_reset_s4,
    input logic             entry_kept_s4
);

  // Reset
  // A reset held from time zero has no falling edge in simulation, so the check starts once a
  // falling edge or a clock in reset was seen.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> ready == '0 && rsp_valid == '0 &&
                   !upd_valid);

  // Init sweep
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> ready == '0);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // Grant
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ready));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (ready & ~valid) == '0);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ready, rsp_valid, upd_valid}));

  // Client requests hold until taken
  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[0] && !ready[0] |=>
                   valid[0] && $stable(
      {rxo_qpn, rxo_op, rxo_arg, rxo_tag}
  ));

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] && !ready[1] |=>
                   valid[1] && $stable(
      {loss_qpn, loss_op, loss_arg, loss_tag}
  ));

  a_tmr_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[2] && !ready[2] |=>
                   valid[2] && $stable(
      {tmr_qpn, tmr_op, tmr_arg, tmr_tag}
  ));

  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[3] && !ready[3] |=>
                   valid[3] && $stable(
      {sq_qpn, sq_op, sq_arg, sq_tag}
  ));

  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[4] && !ready[4] |=>
                   valid[4] && $stable(
      {host_qpn, host_op, host_arg}
  ));

  a_snap_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[5] && !ready[5] |=>
                   valid[5] && $stable(
      snap_qpn
  ));

  a_dma_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[6] && !ready[6] |=>
                   valid[6] && $stable(
      {dma_err_qpn, dma_err_cause}
  ));

  // vdl_sq may withdraw a waiting report of a QP that is reset. Its own checker says when.
  a_sq_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[7] && !ready[7] |=>
                   !valid[7] || $stable(
      {sq_err_qpn, sq_err_cause, sq_err_syn, sq_err_psn}
  ));

  a_host_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[8] && !ready[8] |=>
                   valid[8] && $stable(
      {host_err_qpn, host_err_cause}
  ));

  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid[9] && !ready[9] |=>
                   valid[9] && $stable(
      drain_qpn
  ));

  // A drained QP is put forward only after vdl_mpt showed no page-list read of it, and the
  // QP asked about holds while the answer is taken
  a_drain_checked :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      valid[9]
  ) |-> $past(
      check_sampled && !check_busy
  ));

  a_drain_query_held :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid && $past(
      check_valid
  ) |-> $stable(
      drain_qpn
  ));

  c_drain_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) check_sampled && check_busy);

  // Pipeline
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));

  a_response_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid != '0 |-> valid_s5);

  a_grant_enters :
  assert property (@(posedge clk) disable iff (!rst_n) ready != '0 |=> valid_s1);

  // Two ops on one QP are never in modify 1 and modify 2 together.
  a_modify_apart :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && valid_s4 |-> qpn_s3 != qpn_s4);

  a_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && valid_s2 && qpn_s1 == qpn_s2 |=>
                   !valid_s2 || qpn_s2 != qpn_s3);

  a_stages_flow :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |=> valid_s3 ##1 valid_s4 ##1 valid_s5);

  a_error_announced :
  assert property (@(posedge clk) disable iff (!rst_n) upd_to_error |-> upd_valid);

  // An error op queues its QP for an ACK slot only with the NAK it recorded and its move to
  // ERROR.
  a_error_nak_queued :
  assert property (@(posedge clk) disable iff (!rst_n) ackq_valid |-> valid_s5 && to_error_s5 &&
                   nak_pending_s5 && ack_pending_s5 && rsp_valid == '0);

  c_error_nak :
  cover property (@(posedge clk) ackq_valid);

  // An error report for a QP in RESET belongs to a connection it has left and changes nothing
  a_error_in_reset_kept :
  assert property (@(posedge clk) disable iff (!rst_n) error_in_reset_s4 |-> entry_kept_s4);

  c_error_in_reset :
  cover property (@(posedge clk) disable iff (!rst_n) error_in_reset_s4);

  // The highest cumulative PSN lies in the window, and above UNA only while the READ at UNA
  // still awaits its response.
  a_cumulative_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s5 |->
                   {16'd0, cum_offset_s5} <= in_flight_s5 &&
                   (cum_offset_s5 == '0 || await_una_s5));

  // A bitmap round is never left open with nothing outstanding, so a QP that goes quiet never
  // keeps a round time that the timestamps can wrap past.
  a_round_open_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s5 && bitmap_s5 && round_open_s5 |->
                   in_flight_s5 != '0);

  // Message ends are counted only by an accepted receive op, which is the op that moves EPSN
  a_end_count_rx :
  assert property (@(posedge clk) disable iff (!rst_n) end_sum_s5 != '0 |-> valid_s5 &&
                   op_s5 == OP_RX_REQ && ok_s5);

  c_end_count :
  cover property (@(posedge clk) disable iff (!rst_n) end_sum_s5 > 9'd1);

  c_round_open :
  cover property (@(posedge clk) valid_s5 && bitmap_s5 && round_open_s5);

endmodule

bind vdl_ctx vdl_ctx_sva #(
    .QPN_W(VDL_QPN_W),
    .OP_W(VDL_OP_W),
    .ARG_W(VDL_CTX_ARG_W),
    .TAG_W(VDL_TAG_W),
    .ST_W(VDL_ST_W),
    .OP_RX_REQ(VDL_OP_RX_REQ)
) u_vdl_ctx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(ctx_init_done),
    .valid({
      drain_valid,
      host_ctx_err_valid,
      sq_ctx_err_valid,
      dma_ctx_err_valid,
      obs_ctx_snap_valid,
      host_ctx_req_valid,
      sq_ctx_req_valid,
      tmr_ctx_req_valid,
      loss_ctx_req_valid,
      rxo_ctx_req_valid
    }),
    .ready({
      drain_ready,
      ctx_host_err_ready,
      ctx_sq_err_ready,
      ctx_dma_err_ready,
      ctx_obs_snap_ready,
      ctx_host_req_ready,
      ctx_sq_req_ready,
      ctx_tmr_req_ready,
      ctx_loss_req_ready,
      ctx_rxo_req_ready
    }),
    .sq_qpn(sq_ctx_req_qpn),
    .sq_op(sq_ctx_req_op),
    .sq_arg(sq_ctx_req_arg),
    .sq_tag(sq_ctx_req_tag),
    .rxo_qpn(rxo_ctx_req_qpn),
    .rxo_op(rxo_ctx_req_op),
    .rxo_arg(rxo_ctx_req_arg),
    .rxo_tag(rxo_ctx_req_tag),
    .loss_qpn(loss_ctx_req_qpn),
    .loss_op(loss_ctx_req_op),
    .loss_arg(loss_ctx_req_arg),
    .loss_tag(loss_ctx_req_tag),
    .tmr_qpn(tmr_ctx_req_qpn),
    .tmr_op(tmr_ctx_req_op),
    .tmr_arg(tmr_ctx_req_arg),
    .tmr_tag(tmr_ctx_req_tag),
    .host_qpn(host_ctx_req_qpn),
    .host_op(host_ctx_req_op),
    .host_arg(host_ctx_req_arg),
    .snap_qpn(obs_ctx_snap_qpn),
    .dma_err_qpn(dma_ctx_err_qpn),
    .dma_err_cause(dma_ctx_err_cause),
    .sq_err_qpn(sq_ctx_err_qpn),
    .sq_err_cause(sq_ctx_err_cause),
    .sq_err_syn(sq_ctx_err_syn),
    .sq_err_psn(sq_ctx_err_psn),
    .host_err_qpn(host_ctx_err_qpn),
    .host_err_cause(host_ctx_err_cause),
    .drain_qpn(drain_qpn),
    .rsp_valid({
      ctx_obs_snap_done,
      ctx_host_rsp_valid,
      ctx_sq_rsp_valid,
      ctx_tmr_rsp_valid,
      ctx_loss_rsp_valid,
      ctx_rxo_rsp_valid
    }),
    .upd_valid(ctx_upd_valid),
    .upd_to_error(ctx_upd_to_error),
    .valid_s1(valid_s1),
    .valid_s2(valid_s2),
    .valid_s3(valid_s3),
    .valid_s4(valid_s4),
    .valid_s5(valid_s5),
    .qpn_s1(qpn_s1),
    .qpn_s2(qpn_s2),
    .qpn_s3(qpn_s3),
    .qpn_s4(qpn_s4),
    .cum_offset_s5(entry_s5[VDL_CX_CUM_OFFSET_LSB+:VDL_CX_CUM_OFFSET_W]),
    .in_flight_s5(in_flight_s5),
    .await_una_s5(entry_s5[VDL_CX_RDRESP_LSB]),
    .ackq_valid(ctx_loss_ackq_valid),
    .to_error_s5(to_error_s5),
    .nak_pending_s5(entry_s5[VDL_CX_NAK_PENDING_LSB]),
    .ack_pending_s5(entry_s5[VDL_CX_ACK_PENDING_LSB]),
    .bitmap_s5(entry_s5[VDL_CX_LOSS_MODE_LSB+:VDL_CX_LOSS_MODE_W] == VDL_LOSS_BITMAP),
    .round_open_s5(entry_s5[VDL_CX_ROUND_OPEN_LSB]),
    .check_valid(check_valid),
    .check_sampled(check_sampled),
    .check_busy(check_busy),
    .op_s5(op_s5),
    .ok_s5(ok_s5),
    .end_sum_s5(end_sum_s5),
    .error_in_reset_s4(valid_s4 && op_s4 == VDL_OP_MT_ERROR &&
                       entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] == VDL_QPS_RESET),
    .entry_kept_s4(new_entry_s4 == entry_s4)
);
