// ACK, NAK and READ response ops of the context pipeline.
// Modify 1 works out how far UNA moves (the highest cumulative PSN, held at the first awaited
// READ response) and where the highest SACKed PSN lands. Modify 2 shifts the three bitmaps by that
// advance, merges the ACK's SACK and applies the loss mode's marking rule.
module vdl_ctx_upd_ack (
    clk,
    entry_s3,
    arg_s3,
    op_s3,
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

  localparam WINDOW_INDEX_W = VDL_WINDOW_W;
  localparam OFFSET_W = VDL_WINDOW_W + 1;
  localparam [VDL_CX_DUPACK_CNT_W-1:0] DUPACK_MAX = {VDL_CX_DUPACK_CNT_W{1'b1}};

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */  // each op reads its own fields and operand bits
  input wire [VDL_CX_W-1:0] entry_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_OP_W-1:0] op_s3;
  input wire [VDL_CX_W-1:0] entry_s4;
  input wire [VDL_OP_W-1:0] op_s4;
  output reg [VDL_CX_W-1:0] entry_out_s4;
  output reg [VDL_CTX_RES_W-1:0] res_s4;
  output reg ok_s4;

  // Modify 1 fields
  wire [VDL_QPS_W-1:0] state_s3 = entry_s3[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  wire [VDL_PSN_W-1:0] next_psn_s3 = entry_s3[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] una_s3 = entry_s3[VDL_CX_UNA_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] recovery_psn_s3 = entry_s3[VDL_CX_RECOVERY_PSN_LSB+:VDL_PSN_W];
  wire [VDL_TS_W-1:0] round_ts_s3 = entry_s3[VDL_CX_ROUND_TS_LSB+:VDL_TS_W];
  wire [VDL_WINDOW-1:0] sack_s3 = entry_s3[VDL_CX_SACK_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] rdresp_s3 = entry_s3[VDL_CX_RDRESP_LSB+:VDL_WINDOW];
  wire [OFFSET_W-1:0] cum_kept_s3 = entry_s3[VDL_CX_CUM_OFFSET_LSB+:VDL_CX_CUM_OFFSET_W];
  wire [VDL_PSN_W-1:0] psn_s3 = arg_s3[VDL_A_ACK_PSN_LSB+:VDL_PSN_W];
  wire [VDL_TS_W-1:0] echo_s3 = arg_s3[VDL_A_ACK_ECHO_TS_LSB+:VDL_TS_W];
  wire [VDL_WINDOW-1:0] ack_sack_s3 = arg_s3[VDL_A_ACK_SACK_LSB+:VDL_WINDOW];
  wire rdresp_op_s3 = op_s3 == VDL_OP_ACK_RDRESP;
  wire nak_op_s3 = op_s3 == VDL_OP_ACK_NAK;

  wire [VDL_PSN_W-1:0] in_flight_s3 = next_psn_s3 - una_s3;
  wire [VDL_PSN_W-1:0] advance_s3 = psn_s3 - una_s3;
  wire [VDL_PSN_W-1:0] recovery_offset_s3 = recovery_psn_s3 - una_s3;
  wire [VDL_TS_W-1:0] echo_age_s3 = echo_s3 - round_ts_s3;
  wire [VDL_WINDOW-1:0] response_bit_s3 =
      {{(VDL_WINDOW - 1) {1'b0}}, 1'b1} << advance_s3[WINDOW_INDEX_W-1:0];

  // First awaited READ response
  wire await_found_s3;
  wire [WINDOW_INDEX_W-1:0] await_index_s3;

  vdl_pri_enc #(
      .N    (VDL_WINDOW),
      .IDX_W(WINDOW_INDEX_W)
  ) u_await (
      .vec  (rdresp_s3),
      .found(await_found_s3),
      .index(await_index_s3)
  );

  // First READ response still awaited once this one is in
  wire next_await_found_s3;
  wire [WINDOW_INDEX_W-1:0] next_await_index_s3;

  vdl_pri_enc #(
      .N    (VDL_WINDOW),
      .IDX_W(WINDOW_INDEX_W)
  ) u_next_await (
      .vec  (rdresp_s3 & ~response_bit_s3),
      .found(next_await_found_s3),
      .index(next_await_index_s3)
  );

  // Highest SACKed PSN, from the ACK and from the entry
  wire [VDL_WINDOW-1:0] ack_sack_reversed_s3;
  wire [VDL_WINDOW-1:0] sack_reversed_s3;
  wire ack_high_found_s3;
  wire [WINDOW_INDEX_W-1:0] ack_high_reversed_s3;
  wire entry_high_found_s3;
  wire [WINDOW_INDEX_W-1:0] entry_high_reversed_s3;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < VDL_WINDOW; bit_index = bit_index + 1) begin : g_reverse
      assign ack_sack_reversed_s3[bit_index] = ack_sack_s3[VDL_WINDOW-1-bit_index];
      assign sack_reversed_s3[bit_index] = sack_s3[VDL_WINDOW-1-bit_index];
    end
  endgenerate

  vdl_pri_enc #(
      .N    (VDL_WINDOW),
      .IDX_W(WINDOW_INDEX_W)
  ) u_ack_high (
      .vec  (ack_sack_reversed_s3),
      .found(ack_high_found_s3),
      .index(ack_high_reversed_s3)
  );

  vdl_pri_enc #(
      .N    (VDL_WINDOW),
      .IDX_W(WINDOW_INDEX_W)
  ) u_entry_high (
      .vec  (sack_reversed_s3),
      .found(entry_high_found_s3),
      .index(entry_high_reversed_s3)
  );

  // Advance of UNA
  // A NAK moves nothing, because an RNR NAK may name an ahead PSN and the PSNs below it need
  // not have arrived.
  wire in_range_s3 = rdresp_op_s3 ? advance_s3 < in_flight_s3 &&
      rdresp_s3[advance_s3[WINDOW_INDEX_W-1:0]] : advance_s3 <= in_flight_s3;
  // A READ response acknowledges every PSN up to its own. The highest cumulative PSN is kept
  // apart from the SACK bits, because UNA may only reach a SACKed PSN through it.
  wire [OFFSET_W-1:0] advance_short_s3 = advance_s3[OFFSET_W-1:0];
  wire [OFFSET_W-1:0] response_end_s3 = advance_short_s3 + 1'b1;
  wire [OFFSET_W-1:0] named_cum_s3 = nak_op_s3 ? {OFFSET_W{1'b0}} : rdresp_op_s3 ?
      response_end_s3 : advance_short_s3;
  wire [OFFSET_W-1:0] cum_high_s3 = named_cum_s3 > cum_kept_s3 ? named_cum_s3 : cum_kept_s3;
  wire [OFFSET_W-1:0] move_s3 = nak_op_s3 ? {OFFSET_W{1'b0}} : rdresp_op_s3 ?
      (next_await_found_s3 && {1'b0, next_await_index_s3} < cum_high_s3 ?
      {1'b0, next_await_index_s3} : cum_high_s3) :
      (await_found_s3 && {1'b0, await_index_s3} < advance_short_s3 ?
      {1'b0, await_index_s3} : advance_short_s3);
  wire [OFFSET_W-1:0] cum_left_s3 = cum_high_s3 - move_s3;
  wire [OFFSET_W-1:0] cum_offset_s3 = rdresp_op_s3 || nak_op_s3 ? {OFFSET_W{1'b0}} :
      advance_short_s3 - move_s3;
  wire named_in_flight_s3 = advance_s3 < in_flight_s3;
  wire [OFFSET_W-1:0] left_s3 = in_flight_s3[OFFSET_W-1:0] - move_s3;

  wire [WINDOW_INDEX_W-1:0] ack_high_s3 = ~ack_high_reversed_s3;
  wire [WINDOW_INDEX_W-1:0] entry_high_s3 = ~entry_high_reversed_s3;
  wire [OFFSET_W:0] ack_high_offset_s3 = ack_high_found_s3 && !rdresp_op_s3 && !nak_op_s3 ?
      {1'b0, cum_offset_s3} + {2'b00, ack_high_s3} + 1'b1 : {(OFFSET_W + 1) {1'b0}};
  wire [OFFSET_W:0] entry_high_offset_s3 = entry_high_found_s3 &&
      {1'b0, entry_high_s3} >= advance_short_s3 ?
      {2'b00, entry_high_s3} - {1'b0, move_s3} : {(OFFSET_W + 1) {1'b0}};
  wire [OFFSET_W:0] high_offset_s3 = ack_high_offset_s3 > entry_high_offset_s3 ?
      ack_high_offset_s3 : entry_high_offset_s3;

  reg applies_s4;
  reg [OFFSET_W-1:0] move_s4;
  reg [OFFSET_W-1:0] cum_offset_s4;
  reg [OFFSET_W-1:0] cum_left_s4;
  reg [VDL_WINDOW-1:0] left_mask_s4;
  reg [VDL_WINDOW-1:0] below_high_s4;
  reg [VDL_WINDOW-1:0] response_bit_s4;
  reg named_in_flight_s4;
  reg advance_zero_s4;
  reg in_flight_zero_s4;
  reg recovery_over_s4;
  reg recovery_behind_s4;
  reg echo_current_s4;
  reg nothing_left_s4;

  always @(posedge clk) begin
    applies_s4 <= state_s3 == VDL_QPS_RTS && in_range_s3;
    move_s4 <= move_s3;
    cum_offset_s4 <= cum_offset_s3;
    cum_left_s4 <= cum_left_s3;
    left_mask_s4 <= ~({VDL_WINDOW{1'b1}} << left_s3);
    below_high_s4 <= ~({VDL_WINDOW{1'b1}} << high_offset_s3);
    response_bit_s4 <= response_bit_s3;
    named_in_flight_s4 <= named_in_flight_s3;
    advance_zero_s4 <= advance_s3 == {VDL_PSN_W{1'b0}};
    in_flight_zero_s4 <= in_flight_s3 == {VDL_PSN_W{1'b0}};
    recovery_over_s4 <= recovery_offset_s3 < {{(VDL_PSN_W - OFFSET_W) {1'b0}}, move_s3};
    recovery_behind_s4 <= recovery_offset_s3 >= in_flight_s3;
    echo_current_s4 <= !echo_age_s3[VDL_TS_W-1];
    nothing_left_s4 <= left_s3 == {OFFSET_W{1'b0}};
  end

  // Modify 2 fields
  wire [VDL_LOSS_W-1:0] loss_mode = entry_s4[VDL_CX_LOSS_MODE_LSB+:VDL_CX_LOSS_MODE_W];
  wire [VDL_CX_DUPACK_THR_W-1:0] dupack_thr = entry_s4[VDL_CX_DUPACK_THR_LSB+:VDL_CX_DUPACK_THR_W];
  wire [VDL_CX_RNR_LIMIT_W-1:0] rnr_limit = entry_s4[VDL_CX_RNR_LIMIT_LSB+:VDL_CX_RNR_LIMIT_W];
  wire [VDL_CX_RNR_DELAY_W-1:0] rnr_delay = entry_s4[VDL_CX_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W];
  wire [VDL_PSN_W-1:0] next_psn = entry_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] una = entry_s4[VDL_CX_UNA_LSB+:VDL_PSN_W];
  wire [VDL_CX_RNR_CNT_W-1:0] rnr_cnt = entry_s4[VDL_CX_RNR_CNT_LSB+:VDL_CX_RNR_CNT_W];
  wire [VDL_CX_DUPACK_CNT_W-1:0] dupack_cnt = entry_s4[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W];
  wire in_recovery = entry_s4[VDL_CX_IN_RECOVERY_LSB];
  wire round_open = entry_s4[VDL_CX_ROUND_OPEN_LSB];
  wire [VDL_WINDOW-1:0] sack = entry_s4[VDL_CX_SACK_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] retx = entry_s4[VDL_CX_RETX_LSB+:VDL_WINDOW];
  wire [VDL_WINDOW-1:0] rdresp = entry_s4[VDL_CX_RDRESP_LSB+:VDL_WINDOW];
  wire [VDL_TS_W-1:0] echo = arg_s4[VDL_A_ACK_ECHO_TS_LSB+:VDL_TS_W];
  wire [VDL_SYN_W-1:0] syn = arg_s4[VDL_A_ACK_SYN_LSB+:VDL_SYN_W];
  wire [VDL_WINDOW-1:0] ack_sack = arg_s4[VDL_A_ACK_SACK_LSB+:VDL_WINDOW];

  wire ack_op = op_s4 == VDL_OP_ACK_ACK;
  wire nak_op = op_s4 == VDL_OP_ACK_NAK;
  wire rdresp_op = op_s4 == VDL_OP_ACK_RDRESP;

  // Bitmaps relative to the new UNA
  wire [VDL_WINDOW-1:0] sack_source = rdresp_op ? sack | response_bit_s4 : sack;
  wire [VDL_WINDOW-1:0] rdresp_source = rdresp_op ? rdresp & ~response_bit_s4 : rdresp;
  wire [VDL_WINDOW-1:0] sack_moved = sack_source >> move_s4;
  wire [VDL_WINDOW-1:0] retx_moved = retx >> move_s4;
  wire [VDL_WINDOW-1:0] rdresp_moved = rdresp_source >> move_s4;
  // Timeout mode keeps no SACK bits, because its RTO resends every PSN from UNA on and an ACK
  // must not unmark or drop those resends.
  wire [VDL_WINDOW-1:0] ack_sack_moved =
      rdresp_op || nak_op || loss_mode == VDL_LOSS_TIMEOUT ? {VDL_WINDOW{1'b0}} :
      ack_sack << cum_offset_s4 << 1;
  wire [VDL_WINDOW-1:0] cum_mask = ~({VDL_WINDOW{1'b1}} << cum_left_s4);
  wire [VDL_WINDOW-1:0] sack_new = (sack_moved | ack_sack_moved | cum_mask) & left_mask_s4;
  wire [VDL_WINDOW-1:0] done = sack_new & ~rdresp_moved;
  wire [VDL_WINDOW-1:0] retx_kept = retx_moved & ~done;
  wire [VDL_WINDOW-1:0] una_bit = {{(VDL_WINDOW - 1) {1'b0}}, !done[0]} & left_mask_s4;
  wire [VDL_WINDOW-1:0] nak_bit = named_in_flight_s4 ? response_bit_s4 & ~done : {VDL_WINDOW{1'b0}};

  wire progress = move_s4 != {OFFSET_W{1'b0}};

  // READ responses can carry UNA past the recovery point, and recovery must then end too, or
  // it would ignore every later duplicate ACK.
  wire recovering = in_recovery && !recovery_behind_s4;
  wire recovery_ends = in_recovery && (!recovering || progress && recovery_over_s4);
  wire [VDL_PSN_W-1:0] una_new = una + {{(VDL_PSN_W - OFFSET_W) {1'b0}}, move_s4};
  wire [VDL_CX_DUPACK_CNT_W-1:0] dupack_next = dupack_cnt == DUPACK_MAX ?
      dupack_cnt : dupack_cnt + 1'b1;
  wire [VDL_CX_RNR_CNT_W:0] rnr_next = (progress ? {(VDL_CX_RNR_CNT_W + 1) {1'b0}} :
      {1'b0, rnr_cnt}) + 1'b1;

  // Marking and the rest of the entry
  reg [VDL_WINDOW-1:0] mark;
  reg [VDL_RETX_CAUSE_W-1:0] retx_cause;
  reg to_error;
  reg [VDL_ST_W-1:0] error_cause;
  reg [VDL_CX_W-1:0] ack_entry;
  reg [VDL_WINDOW-1:0] mark_new;

  always @(*) begin
    mark = {VDL_WINDOW{1'b0}};
    retx_cause = loss_mode == VDL_LOSS_BITMAP ? VDL_RETX_BITMAP : VDL_RETX_DUPACK;
    to_error = 1'b0;
    error_cause = VDL_ST_OK;
    ack_entry = entry_s4;

    ack_entry[VDL_CX_UNA_LSB+:VDL_PSN_W] = una_new;
    ack_entry[VDL_CX_SACK_LSB+:VDL_WINDOW] = sack_new;
    ack_entry[VDL_CX_RDRESP_LSB+:VDL_WINDOW] = rdresp_moved;
    ack_entry[VDL_CX_CUM_OFFSET_LSB+:VDL_CX_CUM_OFFSET_W] = cum_left_s4;

    if (progress) begin
      ack_entry[VDL_CX_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W] = {VDL_CX_RETRY_CNT_W{1'b0}};
      ack_entry[VDL_CX_RNR_CNT_LSB+:VDL_CX_RNR_CNT_W] = {VDL_CX_RNR_CNT_W{1'b0}};
      ack_entry[VDL_CX_BACKOFF_LSB+:VDL_CX_BACKOFF_W] = {VDL_CX_BACKOFF_W{1'b0}};
    end

    // Duplicate ACKs and recovery
    if (loss_mode == VDL_LOSS_DUPACK && (ack_op || rdresp_op) && recovery_ends) begin
      ack_entry[VDL_CX_IN_RECOVERY_LSB] = 1'b0;
    end
    if (loss_mode == VDL_LOSS_DUPACK && ack_op) begin
      if (progress) begin
        ack_entry[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W] = {VDL_CX_DUPACK_CNT_W{1'b0}};
        if (recovering && !recovery_over_s4) begin
          mark = una_bit;
        end
      end else if (advance_zero_s4 && !in_flight_zero_s4 && !recovering) begin
        if (dupack_next >= dupack_thr) begin
          mark = una_bit;
          ack_entry[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W] = {VDL_CX_DUPACK_CNT_W{1'b0}};
          ack_entry[VDL_CX_IN_RECOVERY_LSB] = 1'b1;
          ack_entry[VDL_CX_RECOVERY_PSN_LSB+:VDL_PSN_W] = next_psn - 1'b1;
        end else begin
          ack_entry[VDL_CX_DUPACK_CNT_LSB+:VDL_CX_DUPACK_CNT_W] = dupack_next;
        end
      end
    end

    // Bitmap rounds
    // The round time is compared only while a round is open, because timestamps wrap and a
    // round time left from a quiet time of over 2^31 cycles would look newer than every echo.
    // A round with nothing outstanding is over, as no packet that could close it may come.
    if (loss_mode == VDL_LOSS_BITMAP && ack_op && (!round_open || echo_current_s4)) begin
      mark = below_high_s4 & ~done & left_mask_s4;
    end
    if (loss_mode == VDL_LOSS_BITMAP && (ack_op && echo_current_s4 || nothing_left_s4)) begin
      ack_entry[VDL_CX_ROUND_OPEN_LSB] = 1'b0;
    end

    // NAKs
    if (nak_op) begin
      case (syn)
        VDL_SYN_SEQ_ERR: begin
          mark = nak_bit;
        end
        VDL_SYN_RNR: begin
          retx_cause = VDL_RETX_RNR;
          if (rnr_next > {1'b0, rnr_limit}) begin
            to_error = 1'b1;
            error_cause = VDL_ST_RNR_EXCEEDED;
          end else begin
            ack_entry[VDL_CX_RNR_CNT_LSB+:VDL_CX_RNR_CNT_W] = rnr_next[VDL_CX_RNR_CNT_W-1:0];
          end
        end
        VDL_SYN_REMOTE_ACCESS: begin
          to_error = 1'b1;
          error_cause = VDL_ST_REMOTE_ACCESS;
        end
        VDL_SYN_INVALID_REQ: begin
          to_error = 1'b1;
          error_cause = VDL_ST_REMOTE_INVALID;
        end
        default: begin
        end
      endcase
    end

    mark_new = mark & ~retx_kept;
    ack_entry[VDL_CX_RETX_LSB+:VDL_WINDOW] = retx_kept | mark;

    if (to_error) begin
      ack_entry[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] = VDL_QPS_ERROR;
      ack_entry[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = error_cause;
      ack_entry[VDL_CX_DRAINED_LSB] = 1'b0;
      ack_entry[VDL_CX_BLOCK_VALID_LSB+:2] = 2'b00;
    end
  end

  // Newly marked PSNs, summed as a tree
  localparam GROUPS = VDL_WINDOW / 8;

  wire [3:0] group_count[0:GROUPS-1];
  wire [4:0] pair_count[0:GROUPS/2-1];
  wire [5:0] quad_count[0:GROUPS/4-1];
  wire [6:0] half_count[0:1];
  wire [VDL_WINDOW_W:0] mark_count = {1'b0, half_count[0]} + {1'b0, half_count[1]};

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [1:0] bit_pair[0:3];
      assign bit_pair[0] = {1'b0, mark_new[8*group]} + {1'b0, mark_new[8*group+1]};
      assign bit_pair[1] = {1'b0, mark_new[8*group+2]} + {1'b0, mark_new[8*group+3]};
      assign bit_pair[2] = {1'b0, mark_new[8*group+4]} + {1'b0, mark_new[8*group+5]};
      assign bit_pair[3] = {1'b0, mark_new[8*group+6]} + {1'b0, mark_new[8*group+7]};
      assign group_count[group] = ({2'b00, bit_pair[0]} + {2'b00, bit_pair[1]}) +
          ({2'b00, bit_pair[2]} + {2'b00, bit_pair[3]});
    end
    for (group = 0; group < GROUPS / 2; group = group + 1) begin : g_pair
      assign pair_count[group] = {1'b0, group_count[2*group]} + {1'b0, group_count[2*group+1]};
    end
    for (group = 0; group < GROUPS / 4; group = group + 1) begin : g_quad
      assign quad_count[group] = {1'b0, pair_count[2*group]} + {1'b0, pair_count[2*group+1]};
    end
    for (group = 0; group < 2; group = group + 1) begin : g_half
      assign half_count[group] = {1'b0, quad_count[2*group]} + {1'b0, quad_count[2*group+1]};
    end
  endgenerate

  // Result
  always @(*) begin
    ok_s4 = applies_s4 && (ack_op || nak_op || rdresp_op);
    entry_out_s4 = ok_s4 ? ack_entry : entry_s4;
    res_s4 = {VDL_CTX_RES_W{1'b0}};
    res_s4[VDL_R_ACK_UNA_OLD_LSB+:VDL_PSN_W] = una;
    res_s4[VDL_R_ACK_UNA_NEW_LSB+:VDL_PSN_W] = entry_out_s4[VDL_CX_UNA_LSB+:VDL_PSN_W];
    res_s4[VDL_R_ACK_NEXT_PSN_LSB+:VDL_PSN_W] = next_psn;
    res_s4[VDL_R_ACK_PROGRESS] = ok_s4 && progress;
    res_s4[VDL_R_ACK_RETX_SET] = ok_s4 && |mark_new;
    res_s4[VDL_R_ACK_ALL_ACKED] = entry_out_s4[VDL_CX_UNA_LSB+:VDL_PSN_W] == next_psn;
    res_s4[VDL_R_ACK_TO_ERROR] = ok_s4 && to_error;
    res_s4[VDL_R_ACK_RNR] = ok_s4 && nak_op && syn == VDL_SYN_RNR;
    res_s4[VDL_R_ACK_RTT_VALID] = ok_s4 && progress && echo != {VDL_TS_W{1'b0}};
    res_s4[VDL_R_ACK_RETX_CAUSE_LSB+:VDL_RETX_CAUSE_W] = retx_cause;
    res_s4[VDL_R_ACK_RETX_COUNT_LSB+:VDL_WINDOW_W+1] = ok_s4 ? mark_count :
        {(VDL_WINDOW_W + 1) {1'b0}};
    res_s4[VDL_R_ACK_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W] = rnr_delay;
  end

endmodule
