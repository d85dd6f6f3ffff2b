// Checker for vdl_sq ports
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         sq_host_db_ready,
    input logic         sq_dma_wqe_rd_ready,
    input logic         sq_host_cqe_valid,
    input logic         host_sq_cqe_ready,
    input logic [ 86:0] cqe_payload,
    input logic [  3:0] sq_host_cqe_status,
    input logic         sq_ctx_err_valid,
    input logic         ctx_sq_err_ready,
    input logic [  9:0] sq_ctx_err_qpn,
    input logic         sq_ctx_req_valid,
    input logic         ctx_sq_req_ready,
    input logic [277:0] ctx_req_payload,
    input logic         sq_dma_wqe_valid,
    input logic         dma_sq_wqe_ready,
    input logic [ 94:0] wqe_req_payload,
    input logic [ 12:0] sq_dma_wqe_len,
    input logic         sq_dma_pl_valid,
    input logic         dma_sq_pl_ready,
    input logic [ 94:0] pl_req_payload,
    input logic [ 12:0] sq_dma_pl_len,
    input logic         sq_mpt_req_valid,
    input logic         mpt_sq_req_ready,
    input logic [136:0] mpt_req_payload,
    input logic [ 12:0] sq_mpt_req_len,
    input logic         sq_txb_desc_valid,
    input logic         txb_sq_desc_ready,
    input logic [424:0] desc_payload,
    input logic [ 12:0] sq_txb_desc_pay_len,
    input logic [  1:0] sq_txb_desc_seg_count,
    input logic [ 12:0] sq_txb_desc_seg0_len,
    input logic         sched_sq_grant_valid,
    input logic         sq_sched_charge_valid,
    input logic         sq_sched_prep_valid,
    input logic [  9:0] sq_sched_prep_qpn,
    input logic [  9:0] sq_sched_charge_qpn,
    input logic [ 15:0] sq_sched_charge_bytes,
    input logic         host_qp_wr_valid,
    input logic         sweep_active,
    input logic         sq_ctx_drained_valid,
    input logic         drained_in_error
);

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !sq_host_db_ready &&
      !sq_dma_wqe_rd_ready && !sq_host_cqe_valid && !sq_ctx_err_valid && !sq_ctx_req_valid &&
      !sq_dma_wqe_valid && !sq_dma_pl_valid && !sq_mpt_req_valid && !sq_txb_desc_valid &&
      !sq_sched_charge_valid && !sq_sched_prep_valid && !sq_ctx_drained_valid);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sq_host_db_ready,
        sq_dma_wqe_rd_ready,
        sq_host_cqe_valid,
        sq_ctx_err_valid,
        sq_ctx_req_valid,
        sq_dma_wqe_valid,
        sq_dma_pl_valid,
        sq_mpt_req_valid,
        sq_txb_desc_valid,
        sq_sched_charge_valid,
        sq_sched_prep_valid,
        sq_ctx_drained_valid
      }
  ));

  // Requests held until taken
  a_cqe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && !host_sq_cqe_ready |=> sq_host_cqe_valid && $stable(
      cqe_payload
  ));

  // Error requests may also be withdrawn, see vdl_sq_stale_sva

  a_ctx_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_ctx_req_valid && !ctx_sq_req_ready |=> sq_ctx_req_valid && $stable(
      ctx_req_payload
  ));

  a_wqe_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_dma_wqe_valid && !dma_sq_wqe_ready |=> sq_dma_wqe_valid && $stable(
      wqe_req_payload
  ));

  a_pl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_dma_pl_valid && !dma_sq_pl_ready |=> sq_dma_pl_valid && $stable(
      pl_req_payload
  ));

  a_mpt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_mpt_req_valid && !mpt_sq_req_ready |=> sq_mpt_req_valid && $stable(
      mpt_req_payload
  ));

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_txb_desc_valid && !txb_sq_desc_ready |=> sq_txb_desc_valid && $stable(
      desc_payload
  ));

  // Request shapes
  a_wqe_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_dma_wqe_valid |-> sq_dma_wqe_len inside {13'd64, 13'd128, 13'd192, 13'd256});

  a_pl_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_dma_pl_valid |-> sq_dma_pl_len != 13'd0 && sq_dma_pl_len <= 13'd4096);

  a_mpt_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_mpt_req_valid |-> sq_mpt_req_len != 13'd0 && sq_mpt_req_len <= 13'd4096);

  a_desc_segments :
  assert property (@(posedge clk) disable iff (!rst_n) sq_txb_desc_valid |->
      (sq_txb_desc_pay_len == 13'd0) == (sq_txb_desc_seg_count == 2'd0) &&
      sq_txb_desc_seg_count != 2'd3 && sq_txb_desc_pay_len <= 13'd4096 &&
      (sq_txb_desc_seg_count != 2'd2 || sq_txb_desc_seg0_len < sq_txb_desc_pay_len) &&
      (sq_txb_desc_seg_count != 2'd1 || sq_txb_desc_seg0_len == sq_txb_desc_pay_len));

  a_cqe_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid |-> sq_host_cqe_status inside {4'd0, 4'd1});

  // One charge per grant, with the prepared bits of the same QP in the same cycle
  int grants_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) grants_open <= 0;
    else grants_open <= grants_open + int'(sched_sq_grant_valid) - int'(sq_sched_charge_valid);
  end

  a_charge_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) sq_sched_charge_valid |-> grants_open > 0 ||
      sched_sq_grant_valid);

  a_charge_with_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_sched_charge_valid |-> sq_sched_prep_valid && sq_sched_prep_qpn == sq_sched_charge_qpn);

  a_charge_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) sq_sched_charge_valid |->
      sq_sched_charge_bytes == 16'd0 ||
      (sq_sched_charge_bytes >= 16'd134 && sq_sched_charge_bytes <= 16'd4230));

  // Drain reports name a QP that is in ERROR
  a_drained_in_error :
  assert property (@(posedge clk) disable iff (!rst_n) sq_ctx_drained_valid |-> drained_in_error);

  // The own sweep ends before any QP can be configured
  a_no_modify_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !host_qp_wr_valid);

endmodule

bind vdl_sq vdl_sq_sva u_vdl_sq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sq_host_db_ready(sq_host_db_ready),
    .sq_dma_wqe_rd_ready(sq_dma_wqe_rd_ready),
    .sq_host_cqe_valid(sq_host_cqe_valid),
    .host_sq_cqe_ready(host_sq_cqe_ready),
    .cqe_payload({
      sq_host_cqe_cq,
      sq_host_cqe_qpn,
      sq_host_cqe_opcode,
      sq_host_cqe_status,
      sq_host_cqe_wqe_index,
      sq_host_cqe_byte_len,
      sq_host_cqe_fence
    }),
    .sq_host_cqe_status(sq_host_cqe_status),
    .sq_ctx_err_valid(sq_ctx_err_valid),
    .ctx_sq_err_ready(ctx_sq_err_ready),
    .sq_ctx_err_qpn(sq_ctx_err_qpn),
    .sq_ctx_req_valid(sq_ctx_req_valid),
    .ctx_sq_req_ready(ctx_sq_req_ready),
    .ctx_req_payload({sq_ctx_req_qpn, sq_ctx_req_op, sq_ctx_req_arg, sq_ctx_req_tag}),
    .sq_dma_wqe_valid(sq_dma_wqe_valid),
    .dma_sq_wqe_ready(dma_sq_wqe_ready),
    .wqe_req_payload({sq_dma_wqe_addr, sq_dma_wqe_len, sq_dma_wqe_qpn, sq_dma_wqe_tag}),
    .sq_dma_wqe_len(sq_dma_wqe_len),
    .sq_dma_pl_valid(sq_dma_pl_valid),
    .dma_sq_pl_ready(dma_sq_pl_ready),
    .pl_req_payload({sq_dma_pl_addr, sq_dma_pl_len, sq_dma_pl_qpn, sq_dma_pl_tag}),
    .sq_dma_pl_len(sq_dma_pl_len),
    .sq_mpt_req_valid(sq_mpt_req_valid),
    .mpt_sq_req_ready(mpt_sq_req_ready),
    .mpt_req_payload({
      sq_mpt_req_key,
      sq_mpt_req_pd,
      sq_mpt_req_va,
      sq_mpt_req_len,
      sq_mpt_req_access,
      sq_mpt_req_tag
    }),
    .sq_mpt_req_len(sq_mpt_req_len),
    .sq_txb_desc_valid(sq_txb_desc_valid),
    .txb_sq_desc_ready(txb_sq_desc_ready),
    .desc_payload({
      sq_txb_desc_qpn,
      sq_txb_desc_opcode,
      sq_txb_desc_flags,
      sq_txb_desc_psn,
      sq_txb_desc_msn,
      sq_txb_desc_offset,
      sq_txb_desc_msg_len,
      sq_txb_desc_raddr,
      sq_txb_desc_rkey,
      sq_txb_desc_imm,
      sq_txb_desc_ts,
      sq_txb_desc_sink_addr,
      sq_txb_desc_sink_key,
      sq_txb_desc_pay_len,
      sq_txb_desc_seg_count,
      sq_txb_desc_seg0_len,
      sq_txb_desc_class
    }),
    .sq_txb_desc_pay_len(sq_txb_desc_pay_len),
    .sq_txb_desc_seg_count(sq_txb_desc_seg_count),
    .sq_txb_desc_seg0_len(sq_txb_desc_seg0_len),
    .sched_sq_grant_valid(sched_sq_grant_valid),
    .sq_sched_charge_valid(sq_sched_charge_valid),
    .sq_sched_prep_valid(sq_sched_prep_valid),
    .sq_sched_prep_qpn(sq_sched_prep_qpn),
    .sq_sched_charge_qpn(sq_sched_charge_qpn),
    .sq_sched_charge_bytes(sq_sched_charge_bytes),
    .host_qp_wr_valid(host_qp_wr_valid),
    .sweep_active(sweep_active),
    .sq_ctx_drained_valid(sq_ctx_drained_valid),
    .drained_in_error(error_vec[sq_ctx_drained_qpn])
);
