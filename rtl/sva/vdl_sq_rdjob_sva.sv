// Checker for the READ-response jobs of vdl_sq
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_rdjob_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        avail,
    input logic        reserve,
    input logic        release_slot,
    input logic        job_valid,
    input logic        slot_found,
    input logic [ 5:0] free_count,
    input logic [ 5:0] reserved,
    input logic [31:0] used,
    input logic [31:0] live,
    input logic [31:0] busy,
    input logic [31:0] offered,
    input logic [31:0] withdrawing,
    input logic [31:0] redo,
    input logic        withdraw_valid,
    input logic [ 4:0] withdraw_job,
    input logic        retract_valid,
    input logic        sent_valid,
    input logic [ 4:0] sent_job,
    input logic        row_wr_en,
    input logic [ 4:0] row_wr_job,
    input logic        mpt_req_valid,
    input logic        mpt_req_ready,
    input logic [ 4:0] mpt_req_job,
    input logic [12:0] mpt_req_len,
    input logic        reset_valid,
    input logic [ 9:0] reset_qpn,
    input logic [ 9:0] row_wr_qpn,
    input logic        exec_valid,
    input logic [ 9:0] exec_qpn,
    input logic [ 9:0] job_qpn,
    input logic [ 9:0] exec_head_qpn,
    input logic        exec_head_old,
    input logic        in_stale,
    input logic [31:0] erred,
    input logic        valid_r1,
    input logic        ok_r1,
    input logic [ 3:0] status_r1,
    input logic        err_valid,
    input logic        err_ready,
    input logic [ 9:0] err_qpn,
    input logic [ 3:0] err_cause,
    input logic [23:0] err_psn
);

  // Slots
  a_reserve_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> avail);

  a_job_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> slot_found &&
      reserved != 6'd0);

  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> reserved != 6'd0);

  a_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= 6'd32 &&
      reserved <= free_count);

  a_free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == 6'(32 - $countones(used)));

  // Job states
  a_live_used :
  assert property (@(posedge clk) disable iff (!rst_n) (live & ~used) == 32'd0);

  a_offered_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (offered & ~busy) == 32'd0);

  a_sent_offered :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> offered[sent_job]);

  a_row_busy :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr_en |-> busy[row_wr_job] &&
      live[row_wr_job]);

  a_mpt_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mpt_req_valid |-> busy[mpt_req_job] &&
      mpt_req_len != 13'd0 && mpt_req_len <= 13'd4096);

  a_mpt_held :
  assert property (@(posedge clk) disable iff (!rst_n) mpt_req_valid && !mpt_req_ready |=>
      mpt_req_valid && $stable(mpt_req_job));

  // Resets
  // A job of a reset QP offers no row from the cycle after the reset. Every arriving job has
  // its execution noted, by the same QP, and the notes never outnumber the open reservations.
  logic reset_d;
  logic [9:0] reset_qpn_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_d <= 1'b0;
      reset_qpn_d <= '0;
    end else begin
      reset_d <= reset_valid;
      reset_qpn_d <= reset_qpn;
    end
  end

  a_no_offer_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_d && row_wr_en |->
      row_wr_qpn != reset_qpn_d);

  logic [5:0] notes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) notes <= '0;
    else notes <= notes + 6'(exec_valid) - 6'(job_valid);
  end

  a_job_noted :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> notes != 6'd0 &&
      exec_head_qpn == job_qpn);

  a_notes_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) notes <= reserved);

  a_old_job_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && exec_head_old |-> in_stale);

  c_old_job_arrives :
  cover property (@(posedge clk) job_valid && exec_head_old);

  c_new_job_behind_reset :
  cover property (@(posedge clk) job_valid && !in_stale && notes > 6'd1);

  // Rows withdrawn after a region rewrite
  // A row is withdrawn only while offered and never in a reset's cycle. A withdrawn job is
  // either sent or prepares its response again, and it is not busy until it does.
  a_withdraw_offered :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw_valid |-> offered[withdraw_job] &&
      !withdrawing[withdraw_job] && !reset_valid);

  a_withdrawing_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (withdrawing & ~offered) == 32'd0);

  a_redo_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (redo & busy) == 32'd0 &&
      (redo & ~live) == 32'd0);

  c_withdrawn_row_retracted :
  cover property (@(posedge clk) retract_valid && withdrawing != 32'd0);

  // Failed source checks
  // A failure always names its cause, and a job that failed offers no further row.
  a_fail_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r1 && !ok_r1 |-> status_r1 != 4'd0);

  a_no_row_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr_en |-> !erred[row_wr_job]);

  // A report is withdrawn when its QP is reset.
  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=> err_valid &&
      $stable({err_qpn, err_cause, err_psn}) ||
      !err_valid && $past(reset_valid && reset_qpn == err_qpn));

  a_err_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_cause != 4'd0 &&
      !$isunknown({err_qpn, err_cause, err_psn}));

  c_err_taken :
  cover property (@(posedge clk) err_valid && err_ready);

endmodule

bind vdl_sq_rdjob vdl_sq_rdjob_sva u_vdl_sq_rdjob_sva (
    .clk(clk),
    .rst_n(rst_n),
    .avail(avail),
    .reserve(reserve),
    .release_slot(release_slot),
    .job_valid(job_valid),
    .slot_found(slot_found),
    .free_count(free_count),
    .reserved(reserved),
    .used(used),
    .live(live),
    .busy(busy),
    .offered(offered),
    .withdrawing(withdrawing),
    .redo(redo),
    .withdraw_valid(withdraw_valid),
    .withdraw_job(withdraw_job),
    .retract_valid(retract_valid),
    .sent_valid(sent_valid),
    .sent_job(sent_job),
    .row_wr_en(row_wr_en),
    .row_wr_job(row_wr_job),
    .mpt_req_valid(mpt_req_valid),
    .mpt_req_ready(mpt_req_ready),
    .mpt_req_job(mpt_req_tag[4:0]),
    .mpt_req_len(mpt_req_len),
    .reset_valid(reset_valid),
    .reset_qpn(reset_qpn),
    .row_wr_qpn(row_wr_qpn),
    .exec_valid(exec_valid),
    .exec_qpn(exec_qpn),
    .job_qpn(job_qpn),
    .exec_head_qpn(exec_note_qpn[exec_head]),
    .exec_head_old(exec_note_old[exec_head]),
    .in_stale(in_stale),
    .erred(erred),
    .valid_r1(valid_r1),
    .ok_r1(ok_r1),
    .status_r1(status_r1),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .err_qpn(err_qpn),
    .err_cause(err_cause),
    .err_psn(err_psn)
);
