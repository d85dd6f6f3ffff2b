// Receive request and ACK build ops of the context pipeline.
// The two pool blocks of a QP are laid out as one 256-bit window that starts at the 128-PSN
// boundary below EPSN, with the block of EPSN's own bank in the low half. Modify 1 classifies
// the PSN and builds the masks, and modify 2, where the blocks arrive, moves EPSN past the
// marked PSNs, marks an ahead PSN (allocating its block if needed) and builds the SACK. An
// ahead packet that ends a SEND or WRITE-with-immediate also sets its end bit, and the end
// bits that EPSN passes are counted here and added to the message count at write-back.
module vdl_ctx_upd_rx (
    clk,
    entry_s3,
    arg_s3,
    entry_s4,
    arg_s4,
    op_s4,
    active_s4,
    block_even_s4,
    block_odd_s4,
    end_even_s4,
    end_odd_s4,
    alloc_allowed_s4,
    alloc_index_even_s4,
    alloc_index_odd_s4,
    alloc_en_s4,
    alloc_bank_s4,
    wr_en_s4,
    wr_bank_s4,
    wr_index_s4,
    wr_data_s4,
    wr_end_s4,
    end_counts_s4,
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

  localparam INDEX_W = VDL_POOL_BLOCK_W - 1;
  localparam SPAN = 2 * VDL_POOL_BITS;
  localparam SPAN_INDEX_W = VDL_WINDOW_W + 1;
  localparam BLOCK_OFFSET_W = VDL_WINDOW_W;
  localparam [VDL_PSN_W-1:0] WINDOW_SIZE = VDL_WINDOW;
  localparam [VDL_PSN_W-1:0] SPAN_SIZE = SPAN;
  localparam [VDL_CX_PKT_SINCE_ACK_W-1:0] PKT_MAX = {VDL_CX_PKT_SINCE_ACK_W{1'b1}};
  localparam PREFIX_LEVELS = SPAN_INDEX_W;

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */  // each op reads its own fields and operand bits
  input wire [VDL_CX_W-1:0] entry_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s3;
  input wire [VDL_CTX_ARG_W-1:0] arg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_CX_W-1:0] entry_s4;
  input wire [VDL_OP_W-1:0] op_s4;
  input wire active_s4;
  input wire [VDL_POOL_BITS-1:0] block_even_s4;
  input wire [VDL_POOL_BITS-1:0] block_odd_s4;
  input wire [VDL_POOL_BITS-1:0] end_even_s4;
  input wire [VDL_POOL_BITS-1:0] end_odd_s4;
  input wire [1:0] alloc_allowed_s4;
  input wire [INDEX_W-1:0] alloc_index_even_s4;
  input wire [INDEX_W-1:0] alloc_index_odd_s4;
  output wire alloc_en_s4;
  output wire alloc_bank_s4;
  output wire wr_en_s4;
  output wire wr_bank_s4;
  output wire [INDEX_W-1:0] wr_index_s4;
  output wire [VDL_POOL_BITS-1:0] wr_data_s4;
  output wire [VDL_POOL_BITS-1:0] wr_end_s4;
  output wire [VDL_END_GROUPS*VDL_END_GROUP_W-1:0] end_counts_s4;
  output reg [VDL_CX_W-1:0] entry_out_s4;
  output reg [VDL_CTX_RES_W-1:0] res_s4;
  output reg ok_s4;

  // Modify 1: classification
  wire [VDL_PSN_W-1:0] epsn_s3 = entry_s3[VDL_CX_EPSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] psn_s3 = arg_s3[VDL_A_RX_PSN_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] count_s3 = {
    {(VDL_PSN_W - VDL_A_RX_COUNT_W) {1'b0}}, arg_s3[VDL_A_RX_COUNT_LSB+:VDL_A_RX_COUNT_W]
  };
  wire read_s3 = arg_s3[VDL_A_RX_READ];
  wire [VDL_CX_PKT_SINCE_ACK_W-1:0] pkt_since_ack_s3 =
      entry_s3[VDL_CX_PKT_SINCE_ACK_LSB+:VDL_CX_PKT_SINCE_ACK_W];
  wire [VDL_CX_ACK_COUNT_W-1:0] ack_count_s3 = entry_s3[VDL_CX_ACK_COUNT_LSB+:VDL_CX_ACK_COUNT_W];

  wire [VDL_PSN_W-1:0] distance_s3 = psn_s3 - epsn_s3;
  wire [VDL_PSN_W-1:0] last_distance_s3 = psn_s3 + count_s3 - 1'b1 - epsn_s3;
  wire [VDL_PSN_W-1:0] behind_s3 = epsn_s3 - psn_s3;
  wire [SPAN_INDEX_W:0] end_psn_s3 = psn_s3[SPAN_INDEX_W:0] + count_s3[SPAN_INDEX_W:0];

  // A READ whose range straddles EPSN runs as if it were expected.
  wire straddle_s3 = read_s3 && distance_s3[VDL_PSN_W-1] && !last_distance_s3[VDL_PSN_W-1] &&
      count_s3 != {VDL_PSN_W{1'b0}};
  wire expected_s3 = distance_s3 == {VDL_PSN_W{1'b0}} || straddle_s3;
  wire ahead_s3 = !expected_s3 && distance_s3 < WINDOW_SIZE;
  wire duplicate_s3 = !expected_s3 && distance_s3[VDL_PSN_W-1];

  wire [SPAN_INDEX_W:0] end_offset_s3 = end_psn_s3 -
      {epsn_s3[SPAN_INDEX_W:BLOCK_OFFSET_W], {BLOCK_OFFSET_W{1'b0}}};
  wire [SPAN_INDEX_W-1:0] above_shift_s3 = {1'b0, epsn_s3[BLOCK_OFFSET_W-1:0]} + 1'b1;
  wire [VDL_CX_PKT_SINCE_ACK_W-1:0] pkt_next_s3 = pkt_since_ack_s3 == PKT_MAX ?
      pkt_since_ack_s3 : pkt_since_ack_s3 + 1'b1;

  reg [VDL_RXC_W-1:0] class_s4;
  reg within_s4;
  reg [SPAN-1:0] scan_mask_s4;
  reg [SPAN-1:0] above_mask_s4;
  reg [SPAN_INDEX_W-1:0] above_shift_s4;
  reg [VDL_CX_PKT_SINCE_ACK_W-1:0] pkt_next_s4;
  reg ack_due_s4;

  always @(posedge clk) begin
    class_s4 <= expected_s3 ? VDL_RXC_EXPECTED : ahead_s3 ? VDL_RXC_AHEAD :
        duplicate_s3 ? VDL_RXC_DUPLICATE : VDL_RXC_OUTSIDE;
    within_s4 <= behind_s3 <= WINDOW_SIZE;
    scan_mask_s4 <= end_offset_s3[SPAN_INDEX_W] ? {SPAN{1'b0}} :
        {SPAN{1'b1}} << end_offset_s3[SPAN_INDEX_W-1:0];
    above_mask_s4 <= {SPAN{1'b1}} << above_shift_s3;
    above_shift_s4 <= above_shift_s3;
    pkt_next_s4 <= pkt_next_s3;
    ack_due_s4 <= pkt_next_s3 >= ack_count_s3;
  end

  // Modify 2 fields
  wire [VDL_QPS_W-1:0] state = entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  wire [VDL_CLASS_W-1:0] qp_class = entry_s4[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W];
  wire [VDL_CX_POOL_CAP_W-1:0] pool_cap = entry_s4[VDL_CX_POOL_CAP_LSB+:VDL_CX_POOL_CAP_W];
  wire [VDL_CX_ACK_TIME_W-1:0] ack_time = entry_s4[VDL_CX_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W];
  wire [VDL_PSN_W-1:0] epsn = entry_s4[VDL_CX_EPSN_LSB+:VDL_PSN_W];
  wire [VDL_MSN_W-1:0] rx_msn = entry_s4[VDL_CX_RX_MSN_LSB+:VDL_MSN_W];
  wire [VDL_CX_PKT_SINCE_ACK_W-1:0] pkt_since_ack =
      entry_s4[VDL_CX_PKT_SINCE_ACK_LSB+:VDL_CX_PKT_SINCE_ACK_W];
  wire [VDL_TS_W-1:0] echo_ts = entry_s4[VDL_CX_ECHO_TS_LSB+:VDL_TS_W];
  wire ack_pending = entry_s4[VDL_CX_ACK_PENDING_LSB];
  wire nak_pending = entry_s4[VDL_CX_NAK_PENDING_LSB];
  wire [VDL_SYN_W-1:0] nak_syn = entry_s4[VDL_CX_NAK_SYN_LSB+:VDL_SYN_W];
  wire [VDL_PSN_W-1:0] nak_psn = entry_s4[VDL_CX_NAK_PSN_LSB+:VDL_PSN_W];
  wire [1:0] block_valid = entry_s4[VDL_CX_BLOCK_VALID_LSB+:2];

  wire [VDL_PSN_W-1:0] psn = arg_s4[VDL_A_RX_PSN_LSB+:VDL_PSN_W];
  wire [VDL_TS_W-1:0] ts = arg_s4[VDL_A_RX_TS_LSB+:VDL_TS_W];
  wire read = arg_s4[VDL_A_RX_READ];
  wire ack_req = arg_s4[VDL_A_RX_ACK_REQ];
  wire sr_end = arg_s4[VDL_A_RX_SR_END];
  wire check_ok = arg_s4[VDL_A_RX_CHECK_OK];
  wire [VDL_SYN_W-1:0] syn = arg_s4[VDL_A_RX_SYN_LSB+:VDL_SYN_W];
  wire [VDL_ST_W-1:0] cause = arg_s4[VDL_A_RX_CAUSE_LSB+:VDL_ST_W];
  wire rnr = arg_s4[VDL_A_RX_RNR];
  wire no_job = arg_s4[VDL_A_RX_NO_JOB];
  wire next_nak = arg_s4[VDL_A_RX_NEXT_NAK];

  // Window of both blocks, in PSN order
  wire [VDL_POOL_BITS-1:0] held_even = block_valid[0] ? block_even_s4 : {VDL_POOL_BITS{1'b0}};
  wire [VDL_POOL_BITS-1:0] held_odd = block_valid[1] ? block_odd_s4 : {VDL_POOL_BITS{1'b0}};
  wire epsn_bank = epsn[BLOCK_OFFSET_W];
  wire [SPAN-1:0] window = epsn_bank ? {held_even, held_odd} : {held_odd, held_even};
  wire [VDL_PSN_W-1:0] window_base = {epsn[VDL_PSN_W-1:BLOCK_OFFSET_W], {BLOCK_OFFSET_W{1'b0}}};

  // EPSN moves to the first unmarked PSN at or after the end of the packet
  wire gap_found;
  wire [SPAN_INDEX_W-1:0] gap_index;

  vdl_pri_enc #(
      .N    (SPAN),
      .IDX_W(SPAN_INDEX_W)
  ) u_gap (
      .vec  (~window & scan_mask_s4),
      .found(gap_found),
      .index(gap_index)
  );

  wire [VDL_PSN_W-1:0] epsn_next = window_base +
      (gap_found ? {{(VDL_PSN_W - SPAN_INDEX_W) {1'b0}}, gap_index} : SPAN_SIZE);
  wire passed_block = !gap_found || gap_index[SPAN_INDEX_W-1];
  wire filled = |(window & above_mask_s4);
  /* verilator lint_off UNUSEDSIGNAL */  // the SACK is the low half of the shifted window
  wire [SPAN-1:0] window_shifted = window >> above_shift_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_POOL_BITS-1:0] sack = window_shifted[VDL_POOL_BITS-1:0];

  // Message ends in the same layout
  wire [VDL_POOL_BITS-1:0] ends_even = block_valid[0] ? end_even_s4 : {VDL_POOL_BITS{1'b0}};
  wire [VDL_POOL_BITS-1:0] ends_odd = block_valid[1] ? end_odd_s4 : {VDL_POOL_BITS{1'b0}};
  wire [SPAN-1:0] end_window = epsn_bank ? {ends_even, ends_odd} : {ends_odd, ends_even};

  // Ahead PSN and its block
  wire ahead_bank = psn[BLOCK_OFFSET_W];
  wire [BLOCK_OFFSET_W-1:0] ahead_bit = psn[BLOCK_OFFSET_W-1:0];
  wire ahead_held = block_valid[ahead_bank];
  wire [VDL_POOL_BITS-1:0] ahead_block = ahead_bank ? held_odd : held_even;
  wire ahead_marked = ahead_block[ahead_bit];
  wire [1:0] held_count = {1'b0, block_valid[0]} + {1'b0, block_valid[1]};
  wire cap_room = held_count < pool_cap;
  wire [INDEX_W-1:0] held_index = ahead_bank ? entry_s4[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W] :
      entry_s4[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W];
  wire [INDEX_W-1:0] free_index = ahead_bank ? alloc_index_odd_s4 : alloc_index_even_s4;

  wire protection_pending = nak_pending && nak_syn != VDL_SYN_RNR && nak_syn != VDL_SYN_SEQ_ERR;
  wire rx_op = active_s4 && op_s4 == VDL_OP_RX_REQ;
  wire state_ok = state == VDL_QPS_RTR || state == VDL_QPS_RTS;
  wire is_expected = class_s4 == VDL_RXC_EXPECTED;
  wire is_ahead = class_s4 == VDL_RXC_AHEAD;
  wire ahead_try = state_ok && is_ahead && check_ok && !read && !rnr && !ahead_marked;
  wire ahead_alloc = ahead_try && !ahead_held && alloc_allowed_s4[ahead_bank] && cap_room;
  wire ahead_mark = ahead_try && (ahead_held || ahead_alloc);
  wire epsn_moves = rx_op && state_ok && is_expected && check_ok && !rnr && !(read && no_job);

  assign alloc_en_s4 = rx_op && ahead_alloc;
  assign alloc_bank_s4 = ahead_bank;
  assign wr_en_s4 = rx_op && ahead_mark;
  assign wr_bank_s4 = ahead_bank;
  assign wr_index_s4 = ahead_held ? held_index : free_index;
  assign wr_data_s4 = ahead_block | ({{(VDL_POOL_BITS - 1) {1'b0}}, 1'b1} << ahead_bit);

  wire [VDL_POOL_BITS-1:0] ahead_ends = ahead_bank ? ends_odd : ends_even;
  assign wr_end_s4 = ahead_ends | ({{(VDL_POOL_BITS - 1) {1'b0}}, sr_end} << ahead_bit);

  // Message ends that EPSN passes
  // EPSN passes every PSN from the end of the packet up to the first unmarked one. We take
  // them as a prefix AND of the marks, built side by side with the gap search so the count
  // adds no depth after it, and count the ends among them per group of eight PSNs.
  wire [SPAN-1:0] settled = window | ~scan_mask_s4;
  wire [SPAN-1:0] run[0:PREFIX_LEVELS];

  assign run[0] = settled;

  genvar level;
  generate
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_prefix
      assign run[level+1] = run[level] & ((run[level] << (1 << level)) |
          {{(SPAN - (1 << level)) {1'b0}}, {(1 << level) {1'b1}}});
    end
  endgenerate

  wire [SPAN-1:0] ends_passed = end_window & run[PREFIX_LEVELS] & scan_mask_s4 & {SPAN{epsn_moves}};

  genvar group;
  generate
    for (group = 0; group < VDL_END_GROUPS; group = group + 1) begin : g_end_count
      wire [VDL_END_GROUP-1:0] bits = ends_passed[group*VDL_END_GROUP+:VDL_END_GROUP];
      wire [1:0] pair0 = {1'b0, bits[0]} + {1'b0, bits[1]};
      wire [1:0] pair1 = {1'b0, bits[2]} + {1'b0, bits[3]};
      wire [1:0] pair2 = {1'b0, bits[4]} + {1'b0, bits[5]};
      wire [1:0] pair3 = {1'b0, bits[6]} + {1'b0, bits[7]};
      wire [2:0] quad0 = {1'b0, pair0} + {1'b0, pair1};
      wire [2:0] quad1 = {1'b0, pair2} + {1'b0, pair3};
      assign end_counts_s4[group*VDL_END_GROUP_W+:VDL_END_GROUP_W] = {1'b0, quad0} + {1'b0, quad1};
    end
  endgenerate

  // Receive request
  reg accept;
  reg execute;
  reg ack_request;
  reg ack_timer;
  reg nak;
  reg sequence_nak;
  reg to_error;
  reg [VDL_DROP_W-1:0] drop;
  reg update_echo;
  reg [VDL_CX_W-1:0] rx_entry;

  always @(*) begin
    accept = 1'b0;
    execute = 1'b0;
    ack_request = 1'b0;
    ack_timer = 1'b0;
    nak = 1'b0;
    sequence_nak = 1'b0;
    to_error = 1'b0;
    drop = VDL_DROP_NOT_READY;
    update_echo = 1'b0;
    rx_entry = entry_s4;

    if (!state_ok) begin
      drop = VDL_DROP_QP_STATE;
    end else if ((is_expected || is_ahead) && !check_ok) begin
      // Failed check: NAK and error
      nak = 1'b1;
      to_error = 1'b1;
      ack_request = 1'b1;
      rx_entry[VDL_CX_NAK_SYN_LSB+:VDL_SYN_W] = syn;
      rx_entry[VDL_CX_NAK_PSN_LSB+:VDL_PSN_W] = psn;
      rx_entry[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] = VDL_QPS_ERROR;
      rx_entry[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W] = cause;
      rx_entry[VDL_CX_DRAINED_LSB] = 1'b0;
      rx_entry[VDL_CX_BLOCK_VALID_LSB+:2] = 2'b00;
    end else if (is_expected) begin
      update_echo = 1'b1;
      if (rnr) begin
        // No receive WQE
        nak = !protection_pending;
        ack_request = 1'b1;
        if (!protection_pending) begin
          rx_entry[VDL_CX_NAK_SYN_LSB+:VDL_SYN_W] = VDL_SYN_RNR;
          rx_entry[VDL_CX_NAK_PSN_LSB+:VDL_PSN_W] = psn;
        end
      end else if (read && no_job) begin
        // No READ job free: a sequence NAK for EPSN, which stays, so the request comes back
        ack_request = 1'b1;
        sequence_nak = 1'b1;
      end else begin
        accept = 1'b1;
        execute = read;
        rx_entry[VDL_CX_EPSN_LSB+:VDL_PSN_W] = epsn_next;
        rx_entry[VDL_CX_PKT_SINCE_ACK_LSB+:VDL_CX_PKT_SINCE_ACK_W] = pkt_next_s4;
        rx_entry[VDL_CX_RX_MSN_LSB+:VDL_MSN_W] = rx_msn + {{(VDL_MSN_W - 1) {1'b0}}, sr_end};
        if (passed_block) begin
          rx_entry[VDL_CX_BLOCK_VALID_LSB+epsn_bank] = 1'b0;
        end
        if (ack_due_s4 || ack_req || filled) begin
          ack_request = 1'b1;
        end else begin
          ack_timer = pkt_since_ack == {VDL_CX_PKT_SINCE_ACK_W{1'b0}};
        end
        // A resent READ request whose followers were dropped asks for the next one
        if (read && next_nak) begin
          ack_request  = 1'b1;
          sequence_nak = 1'b1;
        end
      end
    end else if (is_ahead) begin
      update_echo = 1'b1;
      ack_request = 1'b1;
      // An ahead READ request is never kept, because only an in-order one may run. It and an
      // ahead packet without a pool block leave a hole that no SACK bit shows, so they record a
      // sequence NAK, which replaces an unsent RNR NAK but never a protection NAK.
      if (read) begin
        drop = VDL_DROP_OUTSIDE;
        sequence_nak = 1'b1;
      end else if (rnr) begin
        drop = VDL_DROP_NOT_READY;
      end else if (ahead_marked) begin
        drop = VDL_DROP_DUPLICATE;
      end else if (!ahead_mark) begin
        drop = VDL_DROP_POOL;
        sequence_nak = 1'b1;
      end else begin
        accept = 1'b1;
        rx_entry[VDL_CX_BLOCK_VALID_LSB+ahead_bank] = 1'b1;
        if (!ahead_held) begin
          if (ahead_bank) begin
            rx_entry[VDL_CX_BLOCK_ODD_LSB+:VDL_POOL_BLOCK_W] = {free_index, 1'b1};
          end else begin
            rx_entry[VDL_CX_BLOCK_EVEN_LSB+:VDL_POOL_BLOCK_W] = {free_index, 1'b0};
          end
        end
      end
    end else if (class_s4 == VDL_RXC_DUPLICATE) begin
      update_echo = 1'b1;
      ack_request = 1'b1;
      drop = VDL_DROP_DUPLICATE;
      execute = read && check_ok && within_s4 && !no_job;
    end else begin
      drop = VDL_DROP_OUTSIDE;
    end

    if (sequence_nak && !protection_pending) begin
      nak = 1'b1;
      rx_entry[VDL_CX_NAK_SYN_LSB+:VDL_SYN_W] = VDL_SYN_SEQ_ERR;
      rx_entry[VDL_CX_NAK_PSN_LSB+:VDL_PSN_W] = psn;
    end
    if (nak) begin
      rx_entry[VDL_CX_NAK_PENDING_LSB] = 1'b1;
    end
    if (ack_request) begin
      rx_entry[VDL_CX_ACK_PENDING_LSB] = 1'b1;
    end
    if (update_echo) begin
      rx_entry[VDL_CX_ECHO_TS_LSB+:VDL_TS_W] = ts;
    end
  end

  // ACK build
  wire [VDL_ACKK_W-1:0] ack_kind = nak_pending ? VDL_ACKK_NAK :
      ack_pending ? VDL_ACKK_ACK : VDL_ACKK_NONE;
  // A sequence NAK names EPSN as it is when built, not when it was recorded.
  wire [VDL_PSN_W-1:0] ack_psn = nak_pending && nak_syn != VDL_SYN_SEQ_ERR ? nak_psn : epsn;

  always @(*) begin
    entry_out_s4 = entry_s4;
    res_s4 = {VDL_CTX_RES_W{1'b0}};
    ok_s4 = 1'b0;

    if (op_s4 == VDL_OP_ACK_BUILD) begin
      ok_s4 = ack_kind != VDL_ACKK_NONE;
      res_s4[VDL_R_AB_KIND_LSB+:VDL_ACKK_W] = ack_kind;
      res_s4[VDL_R_AB_SYN_LSB+:VDL_SYN_W] = nak_pending ? nak_syn : VDL_SYN_NONE;
      res_s4[VDL_R_AB_PSN_LSB+:VDL_PSN_W] = ack_psn;
      res_s4[VDL_R_AB_MSN_LSB+:VDL_MSN_W] = rx_msn;
      res_s4[VDL_R_AB_ECHO_TS_LSB+:VDL_TS_W] = echo_ts;
      res_s4[VDL_R_AB_CLASS_LSB+:VDL_CLASS_W] = qp_class;
      res_s4[VDL_R_AB_SACK_LSB+:VDL_POOL_BITS] = sack;
      entry_out_s4[VDL_CX_ACK_PENDING_LSB] = 1'b0;
      entry_out_s4[VDL_CX_NAK_PENDING_LSB] = 1'b0;
      entry_out_s4[VDL_CX_PKT_SINCE_ACK_LSB+:VDL_CX_PKT_SINCE_ACK_W] =
          {VDL_CX_PKT_SINCE_ACK_W{1'b0}};
    end else begin
      ok_s4 = accept;
      entry_out_s4 = rx_entry;
      res_s4[VDL_R_RX_CLASS_LSB+:VDL_RXC_W] = class_s4;
      res_s4[VDL_R_RX_ACCEPT] = accept;
      res_s4[VDL_R_RX_EXECUTE] = execute;
      res_s4[VDL_R_RX_ACK_QUEUE] = ack_request && !ack_pending;
      res_s4[VDL_R_RX_ACK_TIMER] = ack_timer;
      res_s4[VDL_R_RX_NAK] = nak;
      res_s4[VDL_R_RX_TO_ERROR] = to_error;
      res_s4[VDL_R_RX_DROP_LSB+:VDL_DROP_W] = accept ? VDL_DROP_NOT_READY : drop;
      res_s4[VDL_R_RX_EPSN_OLD_LSB+:VDL_PSN_W] = epsn;
      res_s4[VDL_R_RX_EPSN_NEW_LSB+:VDL_PSN_W] = rx_entry[VDL_CX_EPSN_LSB+:VDL_PSN_W];
      res_s4[VDL_R_RX_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] = ack_time;
      res_s4[VDL_R_RX_STATE_LSB+:VDL_QPS_W] = rx_entry[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
    end
  end

endmodule
