// Transmit and timer ops of the context pipeline.
// Modify 1 does the PSN subtractions, the window masks and the search for the lowest marked
// PSN, and modify 2 applies them to the entry.
module vdl_ctx_upd_tx (
    clk,
    entry_s3,
    arg_s3,
    entry_s4,
    arg_s4,
    op_s4,
    now_s4,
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

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */  // each op reads its own fields and operand bits
  input wire [VDL_CX_W-1:0] entry_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_CX_W-1:0] entry_s4;
  input wire [VDL_OP_W-1:0] op_s4;
  input wire [VDL_TS_W-1:0] now_s4;
  output reg [VDL_CX_W-1:0] entry_out_s4;
  output reg [VDL_CTX_RES_W-1:0] res_s4;
  output reg ok_s4;

  localparam [VDL_PSN_W-1:0] WINDOW_SIZE = VDL_WINDOW;
  localparam [VDL_CX_BACKOFF_W-1:0] BACKOFF_MAX = {VDL_CX_BACKOFF_W{1'b1}};
  localparam WINDOW_INDEX_W = VDL_WINDOW_W;

  // Modify 1 fields
  wire [VDL_QPS_W-1:0] state_s3 = entry_s3[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  wire [VDL_PSN_W-1:0] next_psn_s3 = entry_s3[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] una_s3 = entry_s3[VDL_CX_UNA_LSB+:VDL_PSN_W];
  wire [VDL_WINDOW-1:0] sack_s3 = entry_s3[VDL_CX_SACK_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] retx_s3 = entry_s3[VDL_CX_RETX_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] rdresp_s3 = entry_s3[VDL_CX_RDRESP_LSB+:VDL_WINDOW];
  wire [VDL_CX_RETRY_CNT_W-1:0] retry_cnt_s3 = entry_s3[VDL_CX_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W];
  wire [VDL_CX_RETRY_LIMIT_W-1:0] retry_limit_s3 =
      entry_s3[VDL_CX_RETRY_LIMIT_LSB+:VDL_CX_RETRY_LIMIT_W];
  wire [VDL_A_NEW_COUNT_W-1:0] count_s3 = arg_s3[VDL_A_NEW_COUNT_LSB+:VDL_A_NEW_COUNT_W];
  wire [VDL_PSN_W-1:0] val_psn_s3 = arg_s3[VDL_A_VAL_PSN_LSB+:VDL_PSN_W];

  wire [VDL_PSN_W-1:0] in_flight_s3 = next_psn_s3 - una_s3;
  wire [         VDL_PSN_W-1:0] span_s3 = next_psn_s3 + {{(VDL_PSN_W - VDL_A_NEW_COUNT_W) {1'b0}},
                                                        count_s3} - 1'b1 - una_s3;
  wire [VDL_PSN_W-1:0] val_offset_s3 = val_psn_s3 - una_s3;
  wire retx_found_s3;
  wire [WINDOW_INDEX_W-1:0] retx_index_s3;

  // Modify 1 results
  reg new_fits_s4;
  reg [VDL_WINDOW-1:0] new_read_mask_s4;
  reg retx_found_s4;
  reg [WINDOW_INDEX_W-1:0] retx_index_s4;
  reg val_ok_s4;
  reg [VDL_WINDOW-1:0] val_bit_s4;
  reg [VDL_WINDOW-1:0] in_flight_mask_s4;
  reg retry_over_s4;

  vdl_pri_enc #(
      .N    (VDL_WINDOW),
      .IDX_W(WINDOW_INDEX_W)
  ) u_retx_first (
      .vec  (retx_s3),
      .found(retx_found_s3),
      .index(retx_index_s3)
  );

  always @(posedge clk) begin
    new_fits_s4 <= span_s3 < WINDOW_SIZE;
    new_read_mask_s4 <= ~({VDL_WINDOW{1'b1}} << count_s3) << in_flight_s3[WINDOW_INDEX_W-1:0];
    retx_found_s4 <= retx_found_s3;
    retx_index_s4 <= retx_index_s3;
    // A READ PSN still awaiting its response may carry a SACK bit and is still outstanding, and
    // the PSN at UNA is resent even when SACKed, as the RTO marks it.
    val_ok_s4 <= state_s3 == VDL_QPS_RTS && val_offset_s3 < in_flight_s3 &&
        (val_offset_s3 == {VDL_PSN_W{1'b0}} || !sack_s3[val_offset_s3[WINDOW_INDEX_W-1:0]] ||
         rdresp_s3[val_offset_s3[WINDOW_INDEX_W-1:0]]);
    val_bit_s4 <= {{(VDL_WINDOW - 1) {1'b0}}, 1'b1} << val_offset_s3[WINDOW_INDEX_W-1:0];
    in_flight_mask_s4 <= ~({VDL_WINDOW{1'b1}} << in_flight_s3[WINDOW_INDEX_W:0]);
    retry_over_s4 <= {1'b0, retry_cnt_s3} + 1'b1 > {1'b0, retry_limit_s3};
  end

  // Modify 2 fields
  wire [VDL_QPS_W-1:0] state = entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  wire [VDL_LOSS_W-1:0] loss_mode = entry_s4[VDL_CX_LOSS_MODE_LSB+:VDL_CX_LOSS_MODE_W];
  wire [VDL_PSN_W-1:0] next_psn = entry_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] una = entry_s4[VDL_CX_UNA_LSB+:VDL_PSN_W];
  wire [VDL_MSN_W-1:0] send_msn = entry_s4[VDL_CX_SEND_MSN_LSB+:VDL_MSN_W];
  wire [VDL_MSN_W-1:0] sr_msn = entry_s4[VDL_CX_SR_MSN_LSB+:VDL_MSN_W];
  wire [VDL_CX_RETRY_CNT_W-1:0] retry_cnt = entry_s4[VDL_CX_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W];
  wire [VDL_CX_BACKOFF_W-1:0] backoff = entry_s4[VDL_CX_BACKOFF_LSB+:VDL_CX_BACKOFF_W];
  wire [VDL_WINDOW-1:0] sack = entry_s4[VDL_CX_SACK_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] retx = entry_s4[VDL_CX_RETX_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] rdresp = entry_s4[VDL_CX_RDRESP_LSB+:VDL_WINDOW];
  wire [VDL_CX_PKT_SINCE_ACK_W-1:0] pkt_since_ack =
      entry_s4[VDL_CX_PKT_SINCE_ACK_LSB+:VDL_CX_PKT_SINCE_ACK_W];
  wire ack_pending = entry_s4[VDL_CX_ACK_PENDING_LSB];
  wire [VDL_CX_RNR_DELAY_W-1:0] rnr_delay = entry_s4[VDL_CX_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W];
  wire [VDL_CX_ACK_TIME_W-1:0] ack_time = entry_s4[VDL_CX_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W];
  wire [VDL_A_NEW_COUNT_W-1:0] count = arg_s4[VDL_A_NEW_COUNT_LSB+:VDL_A_NEW_COUNT_W];
  wire new_read = arg_s4[VDL_A_NEW_READ];
  wire new_sr = arg_s4[VDL_A_NEW_SR];
  wire new_start = arg_s4[VDL_A_NEW_MSG_START];

  wire rts = state == VDL_QPS_RTS;
  wire bitmap = loss_mode == VDL_LOSS_BITMAP;
  wire outstanding = una != next_psn;
  wire [VDL_WINDOW-1:0] retx_bit = {{(VDL_WINDOW - 1) {1'b0}}, 1'b1} << retx_index_s4;
  wire [VDL_WINDOW-1:0] retx_left = retx & ~retx_bit;
  // UNA is resent even when SACKed, because a lost final ACK would otherwise leave
  // nothing to resend and the responder would never acknowledge again.
  wire [VDL_WINDOW-1:0] una_bit = {{(VDL_WINDOW - 1) {1'b0}}, 1'b1};
  wire [VDL_WINDOW-1:0] rto_mark = loss_mode == VDL_LOSS_TIMEOUT ? in_flight_mask_s4 :
      in_flight_mask_s4 & (~(sack & ~rdresp) | una_bit);
  wire [VDL_CX_BACKOFF_W-1:0] backoff_next = backoff == BACKOFF_MAX ? backoff : backoff + 1'b1;
  wire rto_fired = rts && outstanding;
  wire rto_error = rto_fired && retry_over_s4;

  always @(*) begin
    entry_out_s4 = entry_s4;
    res_s4 = {VDL_CTX_RES_W{1'b0}};
    ok_s4 = 1'b0;

    case (op_s4)
      // New packet
      VDL_OP_TX_NEW: begin
        ok_s4 = rts && new_fits_s4;
        res_s4[VDL_R_NEW_PSN_LSB+:VDL_PSN_W] = next_psn;
        res_s4[VDL_R_NEW_TS_LSB+:VDL_TS_W] = now_s4;
        res_s4[VDL_R_NEW_UNA_LSB+:VDL_PSN_W] = una;
        res_s4[VDL_R_NEW_MSN_LSB+:VDL_MSN_W] = new_start ? send_msn : send_msn - 1'b1;
        res_s4[VDL_R_NEW_SR_MSN_LSB+:VDL_MSN_W] = new_sr && new_start ? sr_msn : sr_msn - 1'b1;
        if (ok_s4) begin
          entry_out_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W] =
              next_psn + {{(VDL_PSN_W - VDL_A_NEW_COUNT_W) {1'b0}}, count};
          entry_out_s4[VDL_CX_SEND_MSN_LSB+:VDL_MSN_W] = send_msn + {{(VDL_MSN_W - 1) {1'b0}},
                                                                     new_start};
          entry_out_s4[VDL_CX_SR_MSN_LSB+:VDL_MSN_W] = sr_msn + {{(VDL_MSN_W - 1) {1'b0}},
                                                                 new_sr && new_start};
          if (new_read) begin
            entry_out_s4[VDL_CX_RDRESP_LSB+:VDL_WINDOW] = rdresp | new_read_mask_s4;
          end
        end
      end

      // Retransmission
      VDL_OP_TX_RETX: begin
        ok_s4 = rts && retx_found_s4;
        res_s4[VDL_R_RETX_PSN_LSB+:VDL_PSN_W] = ok_s4 ?
            una + {{(VDL_PSN_W - WINDOW_INDEX_W) {1'b0}}, retx_index_s4} : {VDL_PSN_W{1'b0}};
        res_s4[VDL_R_RETX_TS_LSB+:VDL_TS_W] = now_s4;
        res_s4[VDL_R_RETX_MORE] = ok_s4 && |retx_left;
        res_s4[VDL_R_RETX_READ] = ok_s4 && rdresp[retx_index_s4];
        if (ok_s4) begin
          entry_out_s4[VDL_CX_RETX_LSB+:VDL_WINDOW]   = retx_left;
          entry_out_s4[VDL_CX_ROUND_TS_LSB+:VDL_TS_W] = now_s4;
          if (bitmap) begin
            entry_out_s4[VDL_CX_ROUND_OPEN_LSB] = 1'b1;
          end
        end
      end

      // A validated retransmission is the one that leaves, so the bitmap round is timed from
      // it, and a mark its PSN got again while it was being prepared is already served.
      VDL_OP_TX_VALIDATE: begin
        ok_s4 = val_ok_s4;
        if (ok_s4) begin
          entry_out_s4[VDL_CX_RETX_LSB+:VDL_WINDOW]   = retx & ~val_bit_s4;
          entry_out_s4[VDL_CX_ROUND_TS_LSB+:VDL_TS_W] = now_s4;
          if (bitmap) begin
            entry_out_s4[VDL_CX_ROUND_OPEN_LSB] = 1'b1;
          end
        end
      end

      VDL_OP_TX_RDRESP: begin
        ok_s4 = rts;
      end

      // Retransmission timeout
      VDL_OP_TMR_RTO: begin
        ok_s4 = rto_fired;
        res_s4[VDL_R_TMR_FIRED] = rto_fired;
        res_s4[VDL_R_TMR_TO_ERROR] = rto_error;
        res_s4[VDL_R_TMR_OUTSTANDING] = outstanding;
        res_s4[VDL_R_TMR_BACKOFF_LSB+:VDL_CX_BACKOFF_W] = rto_fired && !rto_error ?
            backoff_next : backoff;
        res_s4[VDL_R_TMR_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W] = rnr_delay;
        res_s4[VDL_R_TMR_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] = ack_time;
        if (rto_error) begin
          entry_out_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] = VDL_QPS_ERROR;
          entry_out_s4[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = VDL_ST_RETRY_EXCEEDED;
          entry_out_s4[VDL_CX_DRAINED_LSB] = 1'b0;
          entry_out_s4[VDL_CX_BLOCK_VALID_LSB+:2] = 2'b00;
        end else if (rto_fired) begin
          entry_out_s4[VDL_CX_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W] = retry_cnt + 1'b1;
          entry_out_s4[VDL_CX_RETX_LSB+:VDL_WINDOW] = retx | rto_mark;
          entry_out_s4[VDL_CX_BACKOFF_LSB+:VDL_CX_BACKOFF_W] = backoff_next;
          entry_out_s4[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W] = {VDL_CX_DUPACK_CNT_W{1'b0}};
          entry_out_s4[VDL_CX_IN_RECOVERY_LSB] = 1'b0;
        end
      end

      // RNR delay over
      VDL_OP_TMR_RNR: begin
        ok_s4 = rts && outstanding;
        res_s4[VDL_R_TMR_FIRED] = ok_s4;
        res_s4[VDL_R_TMR_OUTSTANDING] = outstanding;
        res_s4[VDL_R_TMR_BACKOFF_LSB+:VDL_CX_BACKOFF_W] = backoff;
        res_s4[VDL_R_TMR_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W] = rnr_delay;
        res_s4[VDL_R_TMR_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] = ack_time;
        if (ok_s4) begin
          entry_out_s4[VDL_CX_RETX_LSB] = 1'b1;
        end
      end

      // ACK coalescing timer
      VDL_OP_TMR_ACK: begin
        ok_s4 = pkt_since_ack != {VDL_CX_PKT_SINCE_ACK_W{1'b0}} && !ack_pending;
        res_s4[VDL_R_TMR_FIRED] = ok_s4;
        res_s4[VDL_R_TMR_ACK_QUEUE] = ok_s4;
        res_s4[VDL_R_TMR_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] = ack_time;
        if (ok_s4) begin
          entry_out_s4[VDL_CX_ACK_PENDING_LSB] = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

endmodule
