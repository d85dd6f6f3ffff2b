// Maintenance ops: modify, query, error and drained
module vdl_ctx_upd_mt (
    entry_s4,
    arg_s4,
    op_s4,
    entry_out_s4,
    res_s4,
    ok_s4
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [VDL_CX_W-1:0] entry_s4;
  /* verilator lint_off UNUSEDSIGNAL */  // modify operands end well below the operand width
  input wire [VDL_CTX_ARG_W-1:0] arg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_OP_W-1:0] op_s4;
  output reg [VDL_CX_W-1:0] entry_out_s4;
  output reg [VDL_CTX_RES_W-1:0] res_s4;
  output reg ok_s4;

  // Requester and responder state, cleared on entry to RESET
  localparam REQUESTER_LSB = VDL_CX_NEXT_PSN_LSB;
  localparam REQUESTER_W = VDL_CX_EPSN_LSB - VDL_CX_NEXT_PSN_LSB;
  localparam RESPONDER_LSB = VDL_CX_EPSN_LSB;
  localparam RESPONDER_W = VDL_CX_W - VDL_CX_EPSN_LSB;
  localparam [VDL_CX_ACK_COUNT_W-1:0] ACK_COUNT_MAX = 16;

  wire [VDL_QPS_W-1:0] state = entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  wire drained = entry_s4[VDL_CX_DRAINED_LSB];

  wire [VDL_MQ_MASK_W-1:0] mask = arg_s4[VDL_A_MQ_MASK_LSB+:VDL_MQ_MASK_W];
  wire [VDL_QPS_W-1:0] target = arg_s4[VDL_A_MQ_STATE_LSB+:VDL_QPS_W];
  wire [VDL_MTU_W-1:0] mtu = arg_s4[VDL_A_MQ_MTU_LSB+:VDL_MTU_W];
  wire [VDL_CX_POOL_CAP_W-1:0] pool_cap = arg_s4[VDL_A_MQ_POOL_CAP_LSB+:VDL_CX_POOL_CAP_W];
  wire [VDL_LOSS_W-1:0] loss_mode = arg_s4[VDL_A_MQ_LOSS_MODE_LSB+:VDL_LOSS_W];
  wire [VDL_CX_DUPACK_THR_W-1:0] dupack_thr = arg_s4[VDL_A_MQ_DUPACK_LSB+:VDL_CX_DUPACK_THR_W];
  wire [VDL_CX_ACK_COUNT_W-1:0] ack_count = arg_s4[VDL_A_MQ_ACK_COUNT_LSB+:VDL_CX_ACK_COUNT_W];
  wire [VDL_PSN_W-1:0] send_psn = arg_s4[VDL_A_MQ_SEND_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] recv_psn = arg_s4[VDL_A_MQ_RECV_PSN_LSB+:VDL_PSN_W];
  wire [VDL_ST_W-1:0] error_cause = arg_s4[VDL_A_ERR_CAUSE_LSB+:VDL_ST_W];
  wire [VDL_SYN_W-1:0] error_syn = arg_s4[VDL_A_ERR_SYN_LSB+:VDL_SYN_W];
  wire [VDL_PSN_W-1:0] error_psn = arg_s4[VDL_A_ERR_PSN_LSB+:VDL_PSN_W];
  wire error_resend = arg_s4[VDL_A_ERR_RESEND];

  // NAK of an error report
  // Only a QP that still answers requests records it. A protection NAK is always recorded
  // with the move to ERROR, so in RTR or RTS there is none for this one to replace.
  wire ack_pending = entry_s4[VDL_CX_ACK_PENDING_LSB];
  wire error_nak = op_s4 == VDL_OP_MT_ERROR && error_syn != VDL_SYN_NONE &&
      (state == VDL_QPS_RTR || state == VDL_QPS_RTS);
  // A resend whose translation failed after an ACK moved UNA past its PSN was cancelled by
  // that ACK, so its failure is dropped and the QP stays in RTS.
  wire [VDL_PSN_W-1:0] una_past = entry_s4[VDL_CX_UNA_LSB+:VDL_PSN_W] - error_psn;
  wire resend_covered = error_resend && una_past != {VDL_PSN_W{1'b0}} && !una_past[VDL_PSN_W-1];
  // A report for a QP in RESET belongs to the connection it has left, because vdl_sq fetches
  // nothing for a QP in RESET. It can arrive between our write of RESET and the QP table write
  // that marks the reports still queued in vdl_sq.
  wire stale_report = state == VDL_QPS_RESET || (error_syn != VDL_SYN_NONE &&
      state != VDL_QPS_RTR && state != VDL_QPS_RTS && state != VDL_QPS_ERROR) || resend_covered;

  // Transition check
  reg [VDL_CST_W-1:0] state_status;

  always @(*) begin
    state_status = VDL_CST_BAD_STATE;
    if (!mask[VDL_MQ_STATE]) begin
      state_status = VDL_CST_OK;
    end else begin
      case (target)
        VDL_QPS_RESET: begin
          if (state == VDL_QPS_RESET || state == VDL_QPS_INIT || state == VDL_QPS_RTR) begin
            state_status = VDL_CST_OK;
          end else if (state == VDL_QPS_ERROR) begin
            state_status = drained ? VDL_CST_OK : VDL_CST_NOT_DRAINED;
          end
        end
        VDL_QPS_INIT: begin
          if (state == VDL_QPS_RESET) state_status = VDL_CST_OK;
        end
        VDL_QPS_RTR: begin
          if (state == VDL_QPS_INIT) state_status = VDL_CST_OK;
        end
        VDL_QPS_RTS: begin
          if (state == VDL_QPS_RTR) state_status = VDL_CST_OK;
        end
        VDL_QPS_ERROR: begin
          state_status = VDL_CST_OK;
        end
        default: begin
        end
      endcase
    end
  end

  // Field checks
  wire setup_state = state == VDL_QPS_RESET || state == VDL_QPS_INIT;
  wire setup_fields = mask[VDL_MQ_SQ] || mask[VDL_MQ_RQ] || mask[VDL_MQ_BASIC] || mask[VDL_MQ_PSN];
  wire path_bad = mask[VDL_MQ_PATH] && !setup_state && state != VDL_QPS_RTR;
  wire live_fields = mask[VDL_MQ_LOSS] || mask[VDL_MQ_ACK];
  wire field_bad = (setup_fields && !setup_state) || path_bad || (live_fields && state == VDL_QPS_ERROR);
  wire ring_bad = arg_s4[VDL_A_MQ_RING_BAD];
  wire value_bad = ring_bad || (mask[VDL_MQ_BASIC] && (mtu > VDL_MTU_4096 || pool_cap == 2'd3)) ||
      (mask[VDL_MQ_LOSS] && (loss_mode == 2'd3 || dupack_thr == {VDL_CX_DUPACK_THR_W{1'b0}})) ||
      (mask[VDL_MQ_ACK] && (ack_count == {VDL_CX_ACK_COUNT_W{1'b0}} || ack_count > ACK_COUNT_MAX));
  wire [VDL_CST_W-1:0] status = state_status != VDL_CST_OK ? state_status :
      field_bad ? VDL_CST_BAD_FIELD : value_bad ? VDL_CST_BAD_ARG : VDL_CST_OK;

  // Modified entry
  reg [VDL_CX_W-1:0] modified;

  always @(*) begin
    modified = entry_s4;

    if (mask[VDL_MQ_STATE]) begin
      modified[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] = target;
      if (target == VDL_QPS_RESET) begin
        modified[REQUESTER_LSB+:REQUESTER_W] = {REQUESTER_W{1'b0}};
        modified[RESPONDER_LSB+:RESPONDER_W] = {RESPONDER_W{1'b0}};
        modified[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = VDL_ST_OK;
        modified[VDL_CX_DRAINED_LSB] = 1'b0;
      end else if (target == VDL_QPS_ERROR) begin
        modified[VDL_CX_BLOCK_VALID_LSB+:2] = 2'b00;
        if (state != VDL_QPS_ERROR) begin
          modified[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = VDL_ST_HOST_REQUEST;
          modified[VDL_CX_DRAINED_LSB] = 1'b0;
        end
      end
    end

    if (mask[VDL_MQ_BASIC]) begin
      modified[VDL_CX_MTU_LSB+:VDL_CX_MTU_W] = mtu;
      modified[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W] = arg_s4[VDL_A_MQ_CLASS_LSB+:VDL_CLASS_W];
      modified[VDL_CX_SEND_CQ_LSB+:VDL_CX_CQ_W] = arg_s4[VDL_A_MQ_SEND_CQ_LSB+:VDL_CQ_W];
      modified[VDL_CX_RECV_CQ_LSB+:VDL_CX_CQ_W] = arg_s4[VDL_A_MQ_RECV_CQ_LSB+:VDL_CQ_W];
      modified[VDL_CX_POOL_CAP_LSB+:VDL_CX_POOL_CAP_W] = pool_cap;
      modified[VDL_CX_PD_LSB+:VDL_CX_PD_W] = arg_s4[VDL_A_MQ_PD_LSB+:VDL_PD_W];
    end

    if (mask[VDL_MQ_LOSS]) begin
      modified[VDL_CX_LOSS_MODE_LSB+:VDL_CX_LOSS_MODE_W] = loss_mode;
      modified[VDL_CX_DUPACK_THR_LSB+:VDL_CX_DUPACK_THR_W] = dupack_thr;
      modified[VDL_CX_RETRY_LIMIT_LSB+:VDL_CX_RETRY_LIMIT_W] =
          arg_s4[VDL_A_MQ_RETRY_LSB+:VDL_CX_RETRY_LIMIT_W];
      modified[VDL_CX_RNR_LIMIT_LSB+:VDL_CX_RNR_LIMIT_W] =
          arg_s4[VDL_A_MQ_RNR_LIMIT_LSB+:VDL_CX_RNR_LIMIT_W];
      modified[VDL_CX_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W] =
          arg_s4[VDL_A_MQ_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W];
      modified[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W] = {VDL_CX_DUPACK_CNT_W{1'b0}};
      modified[VDL_CX_IN_RECOVERY_LSB] = 1'b0;
    end

    if (mask[VDL_MQ_ACK]) begin
      modified[VDL_CX_ACK_COUNT_LSB+:VDL_CX_ACK_COUNT_W] = ack_count;
      modified[VDL_CX_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] =
          arg_s4[VDL_A_MQ_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W];
    end

    if (mask[VDL_MQ_PSN]) begin
      modified[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W] = send_psn;
      modified[VDL_CX_UNA_LSB+:VDL_PSN_W] = send_psn;
      modified[VDL_CX_CUM_OFFSET_LSB+:VDL_CX_CUM_OFFSET_W] = {VDL_CX_CUM_OFFSET_W{1'b0}};
      modified[VDL_CX_EPSN_LSB+:VDL_PSN_W] = recv_psn;
    end
  end

  // Op
  always @(*) begin
    entry_out_s4 = entry_s4;
    ok_s4 = 1'b1;

    case (op_s4)
      VDL_OP_MT_MODIFY: begin
        ok_s4 = status == VDL_CST_OK;
        if (ok_s4) begin
          entry_out_s4 = modified;
        end
      end
      VDL_OP_MT_ERROR: begin
        // A READ response's source failure belongs to the connection that executed the
        // request, so it is dropped once the QP has left RTR and RTS (reset while reported).
        // Any other report is dropped only in RESET.
        if (!stale_report) begin
          entry_out_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] = VDL_QPS_ERROR;
          entry_out_s4[VDL_CX_BLOCK_VALID_LSB+:2] = 2'b00;
        end
        if (state != VDL_QPS_ERROR && !stale_report) begin
          entry_out_s4[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = error_cause;
          entry_out_s4[VDL_CX_DRAINED_LSB] = 1'b0;
        end
        if (error_nak) begin
          entry_out_s4[VDL_CX_NAK_PENDING_LSB] = 1'b1;
          entry_out_s4[VDL_CX_NAK_SYN_LSB+:VDL_SYN_W] = error_syn;
          entry_out_s4[VDL_CX_NAK_PSN_LSB+:VDL_PSN_W] = error_psn;
          entry_out_s4[VDL_CX_ACK_PENDING_LSB] = 1'b1;
        end
      end
      VDL_OP_MT_DRAINED: begin
        ok_s4 = state == VDL_QPS_ERROR;
        if (ok_s4) begin
          entry_out_s4[VDL_CX_DRAINED_LSB] = 1'b1;
        end
      end
      default: begin
      end
    endcase

    res_s4 = {VDL_CTX_RES_W{1'b0}};
    res_s4[VDL_R_MQ_STATUS_LSB+:VDL_CST_W] = op_s4 == VDL_OP_MT_MODIFY ? status : VDL_CST_OK;
    res_s4[VDL_R_MQ_STATE_LSB+:VDL_QPS_W] = entry_out_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
    res_s4[VDL_R_MQ_CAUSE_LSB+:VDL_ST_W] = entry_out_s4[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W];
    res_s4[VDL_R_MQ_DRAINED] = entry_out_s4[VDL_CX_DRAINED_LSB];
    res_s4[VDL_R_MQ_NEXT_PSN_LSB+:VDL_PSN_W] = entry_out_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
    res_s4[VDL_R_MQ_UNA_LSB+:VDL_PSN_W] = entry_out_s4[VDL_CX_UNA_LSB+:VDL_PSN_W];
    res_s4[VDL_R_MQ_EPSN_LSB+:VDL_PSN_W] = entry_out_s4[VDL_CX_EPSN_LSB+:VDL_PSN_W];
    res_s4[VDL_R_MQ_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W] =
        entry_out_s4[VDL_CX_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W];
    res_s4[VDL_R_MQ_CLASS_LSB+:VDL_CLASS_W] = entry_out_s4[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W];
    res_s4[VDL_R_MQ_ACK_QUEUE] = error_nak && !ack_pending;
  end

endmodule
