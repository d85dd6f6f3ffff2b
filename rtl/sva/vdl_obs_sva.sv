// Checker for the vdl_obs ports
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_obs_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       tck,
    input logic       trst_n,
    input logic       snap_req,
    input logic [9:0] snap_qpn,
    input logic       obs_ctx_snap_valid,
    input logic [9:0] obs_ctx_snap_qpn,
    input logic       ctx_obs_snap_ready,
    input logic       ctx_obs_snap_done,
    input logic       host_obs_rd_valid,
    input logic       obs_host_rd_done,
    input logic       loss_obs_mark_valid,
    input logic       ctx_upd_valid,
    input logic       qp_clear
);

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |->
      !obs_ctx_snap_valid && !obs_host_rd_done);

  // Snapshot requests, one op at a time
  logic snap_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_out <= 1'b0;
    else if (obs_ctx_snap_valid && ctx_obs_snap_ready) snap_out <= 1'b1;
    else if (ctx_obs_snap_done) snap_out <= 1'b0;
  end

  a_snap_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_ctx_snap_valid && !ctx_obs_snap_ready |=> obs_ctx_snap_valid && $stable(
      obs_ctx_snap_qpn
  ));

  a_snap_one :
  assert property (@(posedge clk) disable iff (!rst_n) obs_ctx_snap_valid |-> !snap_out);

  // Snapshot QPN across the clocks
  // The core samples the QPN without a synchronizer once it sees the request, so the bus must be
  // loaded at least one tck cycle before the request rises and hold until the request falls. The
  // first tck edge after trst_n rises has no earlier sample to compare with, so it is skipped.
  logic tck_sampled;

  initial tck_sampled = 1'b0;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tck_sampled <= 1'b0;
    else tck_sampled <= 1'b1;
  end

  a_snap_qpn_stable :
  assert property (@(posedge tck) disable iff (!trst_n) tck_sampled && snap_req |-> $stable(
      snap_qpn
  ));

  // Counter reads, one answer per request
  logic read_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_out <= 1'b0;
    else if (host_obs_rd_valid) read_out <= 1'b1;
    else if (obs_host_rd_done) read_out <= 1'b0;
  end

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) obs_host_rd_done |-> read_out);

  // The sweep's writes to the class and cause tables win, so nothing may write them meanwhile
  a_mark_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) loss_obs_mark_valid |-> !qp_clear);

  a_class_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_upd_valid |-> !qp_clear);

endmodule

bind vdl_obs vdl_obs_sva u_vdl_obs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tck(tck),
    .trst_n(trst_n),
    .snap_req(snap_req),
    .snap_qpn(snap_qpn),
    .obs_ctx_snap_valid(obs_ctx_snap_valid),
    .obs_ctx_snap_qpn(obs_ctx_snap_qpn),
    .ctx_obs_snap_ready(ctx_obs_snap_ready),
    .ctx_obs_snap_done(ctx_obs_snap_done),
    .host_obs_rd_valid(host_obs_rd_valid),
    .obs_host_rd_done(obs_host_rd_done),
    .loss_obs_mark_valid(loss_obs_mark_valid),
    .ctx_upd_valid(ctx_upd_valid),
    .qp_clear(qp_clear)
);
