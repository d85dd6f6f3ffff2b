// Checker for vdl_tmr, bound to the unit top
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_tmr_sva #(
    parameter QPN_W = 10,
    parameter OP_W  = 4,
    parameter TS_W  = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic [ TS_W-1:0] now_ts,
    input logic             tick,
    input logic             req_valid,
    input logic             req_ready,
    input logic [QPN_W-1:0] req_qpn,
    input logic [ OP_W-1:0] req_op,
    input logic             ackq_valid,
    input logic             evt_valid,
    input logic             loss_push,
    input logic             loss_in_ready,
    input logic             rxo_push,
    input logic             rxo_in_ready,
    input logic             rearm_push,
    input logic             rearm_in_ready
);

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !req_valid && !ackq_valid &&
                   !evt_valid && !tick && now_ts == '0);

  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !req_valid);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, ackq_valid, evt_valid, tick}
  ));

  // Time base
  a_time_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> now_ts == $past(now_ts) + 1'b1);

  // Timer ops held until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid &&
                   $stable(
      {req_qpn, req_op}
  ));

  // Command queues never refuse a pulse
  a_loss_room :
  assert property (@(posedge clk) disable iff (!rst_n) loss_push |-> loss_in_ready);

  a_rxo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_push |-> rxo_in_ready);

  a_rearm_room :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_push |-> rearm_in_ready);

endmodule

bind vdl_tmr vdl_tmr_sva u_vdl_tmr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (ctx_init_done),
    .now_ts        (tmr_now_ts),
    .tick          (tmr_tick),
    .req_valid     (tmr_ctx_req_valid),
    .req_ready     (ctx_tmr_req_ready),
    .req_qpn       (tmr_ctx_req_qpn),
    .req_op        (tmr_ctx_req_op),
    .ackq_valid    (tmr_loss_ackq_valid),
    .evt_valid     (tmr_obs_evt_valid),
    .loss_push     (ctx_init_done && loss_tmr_valid),
    .loss_in_ready (loss_in_ready),
    .rxo_push      (ctx_init_done && rxo_tmr_arm_valid),
    .rxo_in_ready  (rxo_in_ready),
    .rearm_push    (rsp_rearm),
    .rearm_in_ready(rearm_in_ready)
);
