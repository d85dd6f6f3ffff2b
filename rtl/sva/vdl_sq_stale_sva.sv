// Checker for error reports of a connection that its QP has left
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_stale_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       restart_valid,
    input logic [9:0] restart_qpn,
    input logic       setup_valid,
    input logic [9:0] setup_qpn,
    input logic       reset_valid,
    input logic [9:0] reset_qpn,
    input logic       prep_push,
    input logic [9:0] prep_push_qpn,
    input logic       prep_pop,
    input logic       prep_taken,
    input logic [9:0] prep_qpn,
    input logic       sink_pulse,
    input logic [9:0] sink_pulse_qpn,
    input logic       sink_taken,
    input logic [9:0] sink_qpn,
    input logic       job_fail,
    input logic [9:0] job_fail_qpn,
    input logic       job_taken,
    input logic [9:0] job_qpn,
    input logic       sq_ctx_err_valid,
    input logic       ctx_sq_err_ready,
    input logic [9:0] sq_ctx_err_qpn
);

  localparam int NUM_QP = 1024;

  // Shadow counts per QP
  // A restart or set-up makes every failure of the QP in the preparation queue old, the one
  // pushed in its own cycle included. Entries of one QP leave in push order, so the old ones
  // are the first to leave. Sink failures count from the QP's last restart, and READ-response
  // failures from its last move to RESET seen from the context. Sink pulses that wait together
  // leave as one report, so their count only bounds the reports.
  int queued[NUM_QP];
  int old[NUM_QP];
  int sink_fresh[NUM_QP];
  int job_fresh[NUM_QP];

  wire prep_mark = (restart_valid && restart_qpn == prep_qpn) ||
      (setup_valid && setup_qpn == prep_qpn);

  // Counts of one QP after this cycle's pop and push
  function automatic int queued_next(input logic [9:0] qpn);
    return queued[qpn] - int'(prep_pop && prep_qpn == qpn) +
        int'(prep_push && prep_push_qpn == qpn);
  endfunction

  function automatic int old_next(input logic [9:0] qpn);
    if ((restart_valid && restart_qpn == qpn) || (setup_valid && setup_qpn == qpn)) begin
      return queued_next(qpn);
    end
    return old[qpn] - int'(prep_pop && prep_qpn == qpn && old[qpn] > 0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qpn = 0; qpn < NUM_QP; qpn++) begin
        queued[qpn] <= 0;
        old[qpn] <= 0;
        sink_fresh[qpn] <= 0;
        job_fresh[qpn] <= 0;
      end
    end else begin
      // Only the QPs named in this cycle change
      queued[prep_qpn] <= queued_next(prep_qpn);
      old[prep_qpn] <= old_next(prep_qpn);
      queued[prep_push_qpn] <= queued_next(prep_push_qpn);
      old[prep_push_qpn] <= old_next(prep_push_qpn);
      old[restart_qpn] <= old_next(restart_qpn);
      old[setup_qpn] <= old_next(setup_qpn);

      if (sink_taken && sink_fresh[sink_qpn] > 0) sink_fresh[sink_qpn] <= sink_fresh[sink_qpn] - 1;
      if (sink_pulse) sink_fresh[sink_pulse_qpn] <= sink_fresh[sink_pulse_qpn] + 1;
      if (restart_valid) sink_fresh[restart_qpn] <= 0;

      if (job_taken && job_fresh[job_qpn] > 0) job_fresh[job_qpn] <= job_fresh[job_qpn] - 1;
      if (job_fail) job_fresh[job_fail_qpn] <= job_fresh[job_fail_qpn] + 1;
      if (reset_valid) job_fresh[reset_qpn] <= 0;
    end
  end

  // No failure of an old ring reaches the context, and none is dropped out of turn
  a_prep_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_taken |-> old[prep_qpn] == 0 && !prep_mark);

  a_prep_counted :
  assert property (@(posedge clk) disable iff (!rst_n) prep_pop |-> queued[prep_qpn] > 0);

  // A sink failure leaves only after a pulse since the QP's restart, never in its cycle
  a_sink_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) sink_taken |-> sink_fresh[sink_qpn] > 0 &&
      !(restart_valid && restart_qpn == sink_qpn));

  // A READ-response failure leaves only after a failure since the QP's move to RESET. In the
  // cycle of the move it still may, since the context then drops it.
  a_job_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) job_taken |-> job_fresh[job_qpn] > 0);

  // A report holds until taken, unless it is withdrawn because its QP was restarted, set up or
  // reset
  a_err_held_or_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_ctx_err_valid && !ctx_sq_err_ready |=> sq_ctx_err_valid && $stable(
      sq_ctx_err_qpn
  ) || !sq_ctx_err_valid && ((restart_valid && restart_qpn == $past(
      sq_ctx_err_qpn
  )) || (setup_valid && setup_qpn == $past(
      sq_ctx_err_qpn
  )) || $past(
      reset_valid && reset_qpn == sq_ctx_err_qpn
  )));

  c_prep_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) prep_pop && !prep_taken);

  c_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n)
      sq_ctx_err_valid && !ctx_sq_err_ready ##1 !sq_ctx_err_valid);

endmodule

bind vdl_sq vdl_sq_stale_sva u_vdl_sq_stale_sva (
    .clk(clk),
    .rst_n(rst_n),
    .restart_valid(cfg_restart),
    .restart_qpn(host_qp_wr_qpn),
    .setup_valid(setup_valid),
    .setup_qpn(setup_qpn),
    .reset_valid(reset_set),
    .reset_qpn(ctx_upd_qpn),
    .prep_push(u_prep.u_err_marks.push),
    .prep_push_qpn(u_prep.u_err_marks.push_qpn),
    .prep_pop(u_prep.err_pop),
    .prep_taken(err_valid && err_ready),
    .prep_qpn(err_qpn),
    .sink_pulse(rxo_sq_rderr_valid),
    .sink_pulse_qpn(rxo_sq_rderr_qpn),
    .sink_taken(sink_err_live && sink_err_ready),
    .sink_qpn(sink_err_qpn),
    .job_fail(u_rdjob.fail_r1),
    .job_fail_qpn(u_rdjob.owner[u_rdjob.job_r1]),
    .job_taken(job_err_valid && job_err_ready),
    .job_qpn(job_err_qpn),
    .sq_ctx_err_valid(sq_ctx_err_valid),
    .ctx_sq_err_ready(ctx_sq_err_ready),
    .sq_ctx_err_qpn(sq_ctx_err_qpn)
);
