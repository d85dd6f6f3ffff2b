// Checker for the vdl_rxo ports
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxo_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          ctx_init_done,
    input logic          rxp_rxo_pkt_valid,
    input logic          rxo_rxp_pkt_ready,
    input logic          rxo_ctx_req_valid,
    input logic          ctx_rxo_req_ready,
    input logic [   9:0] rxo_ctx_req_qpn,
    input logic [ 255:0] rxo_ctx_req_arg,
    input logic [   7:0] rxo_ctx_req_tag,
    input logic          rxo_mpt_req_valid,
    input logic          mpt_rxo_req_ready,
    input logic [  63:0] rxo_mpt_req_va,
    input logic [  12:0] rxo_mpt_req_len,
    input logic [  31:0] rxo_mpt_req_key,
    input logic [   7:0] rxo_mpt_req_tag,
    input logic          rxo_dma_pw_valid,
    input logic          dma_rxo_pw_ready,
    input logic [  63:0] rxo_dma_pw_addr,
    input logic [  12:0] rxo_dma_pw_len,
    input logic          rxo_dma_pw_data_valid,
    input logic          dma_rxo_pw_data_ready,
    input logic [ 511:0] rxo_dma_pw_data,
    input logic          rxo_dma_pw_data_last,
    input logic          rxo_dma_rwqe_valid,
    input logic          dma_rxo_rwqe_ready,
    input logic [  63:0] rxo_dma_rwqe_addr,
    input logic          rxo_rxp_rd_valid,
    input logic          rxp_rxo_rd_ready,
    input logic [   7:0] rxo_rxp_rd_handle,
    input logic          rxp_rxo_data_valid,
    input logic          rxo_rxp_data_ready,
    input logic          rxo_host_cqe_valid,
    input logic          host_rxo_cqe_ready,
    input logic [   9:0] rxo_host_cqe_qpn,
    input logic [  15:0] rxo_host_cqe_wqe_index,
    input logic [  15:0] rxo_host_cqe_fence,
    input logic [   3:0] rxo_host_cqe_status,
    input logic          dma_ctx_err_valid,
    input logic          ctx_dma_err_ready,
    input logic [   9:0] dma_ctx_err_qpn,
    input logic          rxo_loss_rdresp_valid,
    input logic          loss_rxo_rdresp_ready,
    input logic [  23:0] rxo_loss_rdresp_psn,
    input logic          rxo_host_db_ready,
    input logic          rxo_rxp_free_valid,
    input logic          rxo_sq_rdjob_reserve,
    input logic          sq_rxo_rdjob_avail,
    input logic [   9:0] rxo_dma_pw_qpn,
    input logic          rxo_ctx_drained_valid,
    input logic [   9:0] rxo_ctx_drained_qpn,
    input logic          host_qp_wr_valid,
    input logic [   9:0] host_qp_wr_qpn,
    input logic [   7:0] host_qp_wr_mask,
    input logic [1023:0] host_qp_wr_arg,
    input logic          ctx_upd_valid,
    input logic [   9:0] ctx_upd_qpn,
    input logic          ctx_upd_to_error,
    input logic [   3:0] ctx_upd_err_cause,
    input logic [   2:0] rxo_host_cqe_opcode,
    input logic [  15:0] slot_stale,
    input logic [   3:0] seg_slot
);

  // Modify QP to RESET (state group in mask bit 0, new state in bits 2:0 of argument word 2)
  localparam int MQ_STATE = 0;
  localparam int ARG_STATE_LSB = 2 * 32;

  // QPs reported drained and not yet reset
  logic [1023:0] reported;
  wire to_reset = host_qp_wr_valid && host_qp_wr_mask[MQ_STATE] &&
      host_qp_wr_arg[ARG_STATE_LSB+:3] == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reported <= '0;
    else begin
      if (to_reset) reported[host_qp_wr_qpn] <= 1'b0;
      if (rxo_ctx_drained_valid) reported[rxo_ctx_drained_qpn] <= 1'b1;
    end
  end

  // QPs whose move to ERROR has been announced, and a write request still waiting for ready
  logic [1023:0] in_error;
  logic pw_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_error   <= '0;
      pw_waiting <= 1'b0;
    end else begin
      if (to_reset) in_error[host_qp_wr_qpn] <= 1'b0;
      if (ctx_upd_valid && ctx_upd_to_error) in_error[ctx_upd_qpn] <= 1'b1;
      pw_waiting <= rxo_dma_pw_valid && !dma_rxo_pw_ready;
    end
  end

  // Nothing of a reset connection is placed: no new write request for a stale slot, and none
  // for the QP in the cycle of its reset
  a_no_write_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_valid && !pw_waiting |-> !slot_stale[seg_slot] &&
      !(to_reset && rxo_dma_pw_qpn == host_qp_wr_qpn));

  // Reset
  // Checked from the second edge in reset, because a reset held from time zero has no falling
  // edge in simulation and the flops only clear at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !rxo_rxp_pkt_ready && !rxo_ctx_req_valid && !rxo_mpt_req_valid && !rxo_dma_pw_valid &&
      !rxo_dma_pw_data_valid && !rxo_dma_rwqe_valid && !rxo_rxp_rd_valid && !rxo_host_cqe_valid &&
      !rxo_loss_rdresp_valid && !rxo_host_db_ready && !rxo_rxp_free_valid &&
      !rxo_ctx_drained_valid);

  a_no_packet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_init_done |-> !rxo_rxp_pkt_ready);

  // Valid held with a stable payload until ready
  a_ctx_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_ctx_req_valid && !ctx_rxo_req_ready |=> rxo_ctx_req_valid &&
      $stable(
      {rxo_ctx_req_qpn, rxo_ctx_req_arg, rxo_ctx_req_tag}
  ));

  a_mpt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_mpt_req_valid && !mpt_rxo_req_ready |=> rxo_mpt_req_valid &&
      $stable(
      {rxo_mpt_req_va, rxo_mpt_req_len, rxo_mpt_req_key, rxo_mpt_req_tag}
  ));

  a_pw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_valid && !dma_rxo_pw_ready |=> rxo_dma_pw_valid &&
      $stable(
      {rxo_dma_pw_addr, rxo_dma_pw_len}
  ));

  a_pw_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_data_valid && !dma_rxo_pw_data_ready |=> rxo_dma_pw_data_valid &&
      $stable(
      {rxo_dma_pw_data, rxo_dma_pw_data_last}
  ));

  a_rwqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_rwqe_valid && !dma_rxo_rwqe_ready |=> rxo_dma_rwqe_valid &&
      $stable(
      rxo_dma_rwqe_addr
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_rxp_rd_valid && !rxp_rxo_rd_ready |=> rxo_rxp_rd_valid &&
      $stable(
      rxo_rxp_rd_handle
  ));

  a_cqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_host_cqe_valid && !host_rxo_cqe_ready |=> rxo_host_cqe_valid &&
      $stable(
      {rxo_host_cqe_qpn, rxo_host_cqe_wqe_index, rxo_host_cqe_fence}
  ));

  // A waiting CQE can only turn from OK to FLUSH, when its QP's transfer error is taken
  a_cqe_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_host_cqe_valid && !host_rxo_cqe_ready |=> $stable(
      rxo_host_cqe_status
  ) || rxo_host_cqe_status == 4'd1);

  a_cqe_error_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_host_cqe_valid && !host_rxo_cqe_ready && dma_ctx_err_valid && ctx_dma_err_ready &&
      dma_ctx_err_qpn == rxo_host_cqe_qpn |=> rxo_host_cqe_status != 4'd0);

  // A LOCAL_LENGTH CQE is the RECV of the SEND that moved its QP to ERROR with that cause, and
  // there is one such CQE for each such move
  logic [1023:0] length_due;
  wire length_take = rxo_host_cqe_valid && host_rxo_cqe_ready && rxo_host_cqe_status == 4'd9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) length_due <= '0;
    else begin
      if (to_reset) length_due[host_qp_wr_qpn] <= 1'b0;
      if (length_take) length_due[rxo_host_cqe_qpn] <= 1'b0;
      if (ctx_upd_valid && ctx_upd_to_error && ctx_upd_err_cause == 4'd9)
        length_due[ctx_upd_qpn] <= 1'b1;
    end
  end

  a_length_cqe :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_host_cqe_valid && rxo_host_cqe_status == 4'd9 |->
      length_due[rxo_host_cqe_qpn] && rxo_host_cqe_opcode == 3'd4);

  c_length_cqe :
  cover property (@(posedge clk) length_take);

  a_rdresp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_loss_rdresp_valid && !loss_rxo_rdresp_ready |=> rxo_loss_rdresp_valid &&
      $stable(
      rxo_loss_rdresp_psn
  ));

  // Placement writes carry 1 to 4,096 bytes
  a_pw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_valid |-> rxo_dma_pw_len != 0 && rxo_dma_pw_len <= 13'd4096);

  // Drain reports
  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_ctx_drained_valid |-> !reported[rxo_ctx_drained_qpn]);

  a_drain_after_cqes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_ctx_drained_valid |-> !(rxo_host_cqe_valid && rxo_host_cqe_qpn == rxo_ctx_drained_qpn));

  a_no_write_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_valid |-> !reported[rxo_dma_pw_qpn]);

  // No new write request for a QP once its error is announced, in that cycle or later
  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_dma_pw_valid && !pw_waiting |-> !in_error[rxo_dma_pw_qpn] &&
      !(ctx_upd_valid && ctx_upd_to_error && ctx_upd_qpn == rxo_dma_pw_qpn));

  // A READ job slot is only reserved while one is offered
  a_reserve_avail :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_sq_rdjob_reserve |-> sq_rxo_rdjob_avail);

  // Progress
  c_packet :
  cover property (@(posedge clk) rxp_rxo_pkt_valid && rxo_rxp_pkt_ready);
  c_two_writes :
  cover property (@(posedge clk) rxo_dma_pw_valid && dma_rxo_pw_ready ##[1:4]
      rxo_dma_pw_valid && dma_rxo_pw_ready);
  c_cqe :
  cover property (@(posedge clk) rxo_host_cqe_valid && host_rxo_cqe_ready);
  c_drained :
  cover property (@(posedge clk) rxo_ctx_drained_valid);

endmodule

bind vdl_rxo vdl_rxo_sva u_vdl_rxo_sva (.*);

// Checker for the completion records of vdl_rxo_cmpl
module vdl_rxo_cmpl_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cqe_load_scan,
    input logic        cqe_load_flush,
    input logic [ 4:0] scan_index,
    input logic [31:0] rec_stale,
    input logic        scan_gone
);

  // A record of a reset connection never completes, and a stale scan loads no CQE
  a_stale_record_out :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_load_scan |-> !rec_stale[scan_index]);

  a_stale_scan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_gone |-> !cqe_load_scan && !cqe_load_flush);

endmodule

bind vdl_rxo_cmpl vdl_rxo_cmpl_sva u_vdl_rxo_cmpl_sva (.*);

// Checker for the queues inside vdl_rxo that take pulses and so must never be full
module vdl_rxo_queue_sva (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic room
);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room);

endmodule

bind vdl_rxo_op vdl_rxo_queue_sva u_pq_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (pq_push),
    .room (pq_in_ready)
);

// Checker for the payload mover
module vdl_rxo_data_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       busy,
    input logic       in_valid,
    input logic       in_ready,
    input logic       in_last,
    input logic [7:0] in_left,
    input logic       out_valid,
    input logic       out_ready,
    input logic       out_last,
    input logic       free_valid
);

  // The last beat of the receive buffer is exactly the last one we count
  a_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> in_last == (in_left == 8'd1));

  a_no_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> busy);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> in_valid && in_ready);

  c_split :
  cover property (@(posedge clk) out_valid && out_ready && out_last ##1 out_valid && out_ready);

endmodule

bind vdl_rxo_data vdl_rxo_data_sva u_vdl_rxo_data_sva (.*);

// Checker for placement: only a request that reserved a job slot before its op may deliver a
// job, because one that found none was NAKed by its op, and a READ response whose PSN is not
// awaited raises no buffer read or write. Nor does one while a report of its QP is still at the
// context, or when its window was read before that report's result came back.
module vdl_rxo_place_sva (
    input logic clk,
    input logic rst_n,
    input logic exec_read,
    input logic reserved,
    input logic v_p1,
    input logic rj_valid,
    input logic is_rdresp,
    input logic first_p1,
    input logic awaited,
    input logic rd_valid,
    input logic rd_raised,
    input logic pw0_done,
    input logic pw_valid,
    input logic pw_raised,
    input logic rdresp_fire,
    input logic report_done,
    input logic report_full,
    input logic report_match,
    input logic current,
    input logic [3:0] report_open,
    input logic [1:0] report_head
);

  a_job_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) v_p1 && exec_read |-> reserved);

  a_job_from_execute :
  assert property (@(posedge clk) disable iff (!rst_n) rj_valid |-> exec_read);

  a_rdresp_write_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_rdresp && pw_valid && !pw_raised |-> awaited && !first_p1);

  a_rdresp_read_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_rdresp && rd_valid && !rd_raised && !pw0_done |-> awaited && !first_p1);

  a_rdresp_write_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_rdresp && pw_valid && !pw_raised |-> current && !report_match);

  a_rdresp_read_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_rdresp && rd_valid && !rd_raised && !pw0_done |-> current && !report_match);

  a_report_result_open :
  assert property (@(posedge clk) disable iff (!rst_n) report_done |-> report_open[report_head]);

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) rdresp_fire |-> !report_full);

endmodule

bind vdl_rxo_place vdl_rxo_place_sva u_vdl_rxo_place_sva (.*);

// Checker for the READ job holders of the op issue stage
module vdl_rxo_op_job_sva #(
    parameter NUM_JOB = 32,
    parameter JOB_W   = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rdjob_reserve,
    input logic               add_found,
    input logic               rdjob_free_valid,
    input logic               free_found,
    input logic               returned,
    input logic               back_found,
    input logic [NUM_JOB-1:0] holder_valid,
    input logic [    JOB_W:0] jobs_taken,
    input logic               ackq_valid,
    input logic               park_valid
);

  // A reservation always finds an entry, and every free or return finds its QP's entry
  a_holder_room :
  assert property (@(posedge clk) disable iff (!rst_n) rdjob_reserve |-> add_found);

  a_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) rdjob_free_valid |-> free_found);

  a_return_known :
  assert property (@(posedge clk) disable iff (!rst_n) returned |-> back_found);

  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_taken == $countones(holder_valid));

  a_park_or_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !(ackq_valid && park_valid));

  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) park_valid);

endmodule

bind vdl_rxo_op vdl_rxo_op_job_sva #(
    .NUM_JOB(RXO_NUM_JOB),
    .JOB_W  (RXO_JOB_W)
) u_job_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rdjob_reserve   (rdjob_reserve),
    .add_found       (add_found),
    .rdjob_free_valid(rdjob_free_valid),
    .free_found      (free_found),
    .returned        (returned),
    .back_found      (back_found),
    .holder_valid    (holder_valid),
    .jobs_taken      (jobs_taken),
    .ackq_valid      (ackq_valid),
    .park_valid      (park_valid)
);
