// Transmit sequencing: from a scheduler grant to a descriptor for the header builder.
// A grant reads the QP's prepared-packet row and issues the transmit op (new packet, validation
// of a prepared retransmission, or the state check of a READ response). When the op returns we
// queue the payload reads and the descriptor, charge the wire length and arm the retransmission
// timer. A refused op charges zero and leaves a request prepared. A READ request is clipped here
// to the window room last reported for its QP. The descriptor queue drops a retransmission that
// a later ACK covers before it leaves. We also keep the prepared bits seen by the scheduler. A
// row translated before the latest region rewrite is not sent: its grant charges zero without an
// op and the packet is prepared again, and the payload reads that left with an older translation
// are counted until their last beat, for the rewrite to wait on.
module vdl_sq_issue (
    clk,
    rst_n,
    tmr_now_ts,
    row_wr_en,
    row_wr_addr,
    row_wr_data,
    row_wr_epoch,
    mpt_epoch,
    old_busy,
    pl_done_valid,
    pl_done_tag,
    refresh_valid,
    refresh_ready,
    refresh_qpn,
    refresh_index,
    refresh_offset,
    refresh_mtu,
    refresh_psn,
    refresh_msn,
    refresh_row,
    refresh_offer_valid,
    refresh_offer_qpn,
    rdrow_wr_en,
    rdrow_wr_job,
    rdrow_wr_qpn,
    rdrow_wr_data,
    rdrow_wr_epoch,
    rdsent_valid,
    rdsent_job,
    rdsent_ok,
    retract_valid,
    retract_qpn,
    rdclear_valid,
    rdclear_qpn,
    error_vec,
    upd_valid,
    upd_qpn,
    upd_una,
    upd_next_psn,
    grant_valid,
    grant_qpn,
    grant_kind,
    retx_req_valid,
    retx_req_ready,
    retx_req_qpn,
    retx_rsp_valid,
    retx_rsp_qpn,
    retx_rsp_ok,
    retx_rsp_res,
    sq_ctx_req_valid,
    sq_ctx_req_qpn,
    sq_ctx_req_op,
    sq_ctx_req_arg,
    sq_ctx_req_tag,
    ctx_sq_req_ready,
    ctx_sq_rsp_valid,
    ctx_sq_rsp_qpn,
    ctx_sq_rsp_ok,
    ctx_sq_rsp_res,
    ctx_sq_rsp_tag,
    offer_new_valid,
    offer_new_qpn,
    offer_new_slot,
    offer_retx_valid,
    offer_retx_qpn,
    clear_valid,
    clear_qpn,
    drop_valid,
    drop_qpn,
    sq_sched_prep_valid,
    sq_sched_prep_qpn,
    sq_sched_prep_new,
    sq_sched_prep_retx,
    sq_sched_prep_rdresp,
    sq_sched_prep_bytes,
    sq_sched_prep_end,
    sq_sched_charge_valid,
    sq_sched_charge_qpn,
    sq_sched_charge_class,
    sq_sched_charge_bytes,
    sq_sched_backlog,
    sq_sched_room,
    sq_dma_pl_valid,
    sq_dma_pl_addr,
    sq_dma_pl_len,
    sq_dma_pl_qpn,
    sq_dma_pl_tag,
    dma_sq_pl_ready,
    sq_txb_desc_valid,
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
    sq_txb_desc_class,
    txb_sq_desc_ready,
    txb_sq_frame_done,
    dma_sq_pl_rd_valid,
    dma_sq_pl_rd_data,
    dma_sq_pl_rd_first,
    dma_sq_pl_rd_last,
    dma_sq_pl_rd_err,
    dma_sq_pl_rd_tag,
    sq_dma_pl_rd_ready,
    sq_txb_pl_rd_valid,
    sq_txb_pl_rd_data,
    sq_txb_pl_rd_first,
    sq_txb_pl_rd_last,
    sq_txb_pl_rd_err,
    sq_txb_pl_rd_tag,
    txb_sq_pl_rd_ready,
    sq_tmr_arm_valid,
    sq_tmr_arm_qpn,
    msg_wr_valid,
    msg_wr_qpn,
    msg_wr_data,
    issued_valid,
    issued_ready,
    issued_qpn,
    issued_ok,
    issued_last,
    issued_count,
    issued_stale,
    applied_valid,
    applied_qpn,
    resent_valid,
    resent_qpn,
    busy_vec,
    owed_vec,
    probe_qpn,
    probe_busy,
    retx_head_vec,
    retx_tail_vec
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_sq_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam OP_W = VDL_DMA_LEN_W + VDL_COUNT_W + 4 + VDL_PSN_W;
  localparam GRANT_W = VDL_QPN_W + VDL_GRANT_W;
  localparam PL_W = 1 + VDL_QPN_W + 2 * VDL_ADDR_W + 2 * VDL_DMA_LEN_W + VDL_SEG_COUNT_W;
  localparam DESC_W = VDL_QPN_W + VDL_OPC_W + VDL_FLAGS_W + VDL_PSN_W + VDL_MSN_W +
      2 * VDL_LEN_W + 2 * VDL_ADDR_W + 2 * VDL_KEY_W + VDL_IMM_W + VDL_TS_W +
      2 * VDL_DMA_LEN_W + VDL_SEG_COUNT_W + VDL_CLASS_W;
  localparam ISSUED_W = VDL_QPN_W + 3 + VDL_COUNT_W;
  localparam REFRESH_W = VDL_QPN_W + SQ_PR_SAVED_W;
  localparam FLIGHT_W = 7;
  localparam TAG_EPOCH = 6;
  localparam ROOM_W = 8;
  localparam [ROOM_W-1:0] WINDOW_ROOM = VDL_WINDOW;
  localparam [ROOM_W-1:0] CLIP_MIN = 8;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_ADDR_W = 3;
  localparam DESC_DEPTH = 64;
  localparam DESC_ADDR_W = 6;
  localparam BACKLOG_MIN = 8;
  localparam BYTES_W = 19;
  localparam [BYTES_W-1:0] BYTES_LIMIT = 19'd36864;
  localparam [BYTES_W-1:0] LONGEST_FRAME = 4096 + VDL_HDR_LEN + VDL_CRC_LEN + VDL_WIRE_EXTRA;
  localparam [VDL_TAG_W-1:0] TAG_RETX_PATH = 8'h80;
  localparam [VDL_CHARGE_W-1:0] FRAME_EXTRA = VDL_HDR_LEN + VDL_CRC_LEN + VDL_WIRE_EXTRA;

  input wire clk;
  input wire rst_n;
  input wire [VDL_TS_W-1:0] tmr_now_ts;

  // Prepared-packet rows
  input wire row_wr_en;
  input wire [VDL_QPN_W+1:0] row_wr_addr;
  input wire [SQ_PR_W-1:0] row_wr_data;
  input wire row_wr_epoch;

  // Region rewrites
  input wire mpt_epoch;
  output reg old_busy;
  input wire pl_done_valid;
  input wire [VDL_TAG_W-1:0] pl_done_tag;

  // Stale retransmissions prepared again
  output wire refresh_valid;
  input wire refresh_ready;
  output wire [VDL_QPN_W-1:0] refresh_qpn;
  output wire [IDX_W-1:0] refresh_index;
  output wire [VDL_LEN_W-1:0] refresh_offset;
  output wire [VDL_MTU_W-1:0] refresh_mtu;
  output wire [VDL_PSN_W-1:0] refresh_psn;
  output wire [VDL_MSN_W-1:0] refresh_msn;
  output wire [SQ_PR_SAVED_W-1:0] refresh_row;
  input wire refresh_offer_valid;
  input wire [VDL_QPN_W-1:0] refresh_offer_qpn;

  // READ-response rows
  input wire rdrow_wr_en;
  input wire [SQ_RJ_W-1:0] rdrow_wr_job;
  input wire [VDL_QPN_W-1:0] rdrow_wr_qpn;
  input wire [SQ_PR_W-1:0] rdrow_wr_data;
  input wire rdrow_wr_epoch;
  output reg rdsent_valid;
  output reg [SQ_RJ_W-1:0] rdsent_job;
  output reg rdsent_ok;
  output wire retract_valid;
  output wire [VDL_QPN_W-1:0] retract_qpn;
  input wire rdclear_valid;
  input wire [VDL_QPN_W-1:0] rdclear_qpn;
  input wire [VDL_NUM_QP-1:0] error_vec;

  // Window room
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire [VDL_PSN_W-1:0] upd_una;
  input wire [VDL_PSN_W-1:0] upd_next_psn;

  // Grants
  input wire grant_valid;
  input wire [VDL_QPN_W-1:0] grant_qpn;
  input wire [VDL_GRANT_W-1:0] grant_kind;

  // Retransmit ops from the retransmission engine
  input wire retx_req_valid;
  output wire retx_req_ready;
  input wire [VDL_QPN_W-1:0] retx_req_qpn;
  output reg retx_rsp_valid;
  output reg [VDL_QPN_W-1:0] retx_rsp_qpn;
  output reg retx_rsp_ok;
  output reg [VDL_CTX_RES_W-1:0] retx_rsp_res;

  // Transmit client
  output reg sq_ctx_req_valid;
  output reg [VDL_QPN_W-1:0] sq_ctx_req_qpn;
  output reg [VDL_OP_W-1:0] sq_ctx_req_op;
  output reg [VDL_CTX_ARG_W-1:0] sq_ctx_req_arg;
  output reg [VDL_TAG_W-1:0] sq_ctx_req_tag;
  input wire ctx_sq_req_ready;
  input wire ctx_sq_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_sq_rsp_qpn;
  input wire ctx_sq_rsp_ok;
  input wire [VDL_CTX_RES_W-1:0] ctx_sq_rsp_res;
  input wire [VDL_TAG_W-1:0] ctx_sq_rsp_tag;

  // Prepared bits
  input wire offer_new_valid;
  input wire [VDL_QPN_W-1:0] offer_new_qpn;
  input wire offer_new_slot;
  input wire offer_retx_valid;
  input wire [VDL_QPN_W-1:0] offer_retx_qpn;
  input wire clear_valid;
  input wire [VDL_QPN_W-1:0] clear_qpn;
  input wire drop_valid;
  input wire [VDL_QPN_W-1:0] drop_qpn;
  output reg sq_sched_prep_valid;
  output reg [VDL_QPN_W-1:0] sq_sched_prep_qpn;
  output reg sq_sched_prep_new;
  output reg sq_sched_prep_retx;
  output reg sq_sched_prep_rdresp;
  output wire [VDL_CHARGE_W-1:0] sq_sched_prep_bytes;
  output reg sq_sched_prep_end;

  // Charges
  output reg sq_sched_charge_valid;
  output reg [VDL_QPN_W-1:0] sq_sched_charge_qpn;
  output reg [VDL_CLASS_W-1:0] sq_sched_charge_class;
  output reg [VDL_CHARGE_W-1:0] sq_sched_charge_bytes;
  output reg sq_sched_backlog;
  output reg sq_sched_room;

  // Payload reads
  output wire sq_dma_pl_valid;
  output wire [VDL_ADDR_W-1:0] sq_dma_pl_addr;
  output wire [VDL_DMA_LEN_W-1:0] sq_dma_pl_len;
  output wire [VDL_QPN_W-1:0] sq_dma_pl_qpn;
  output wire [VDL_TAG_W-1:0] sq_dma_pl_tag;
  input wire dma_sq_pl_ready;

  // Descriptors
  output wire sq_txb_desc_valid;
  output wire [VDL_QPN_W-1:0] sq_txb_desc_qpn;
  output wire [VDL_OPC_W-1:0] sq_txb_desc_opcode;
  output wire [VDL_FLAGS_W-1:0] sq_txb_desc_flags;
  output wire [VDL_PSN_W-1:0] sq_txb_desc_psn;
  output wire [VDL_MSN_W-1:0] sq_txb_desc_msn;
  output wire [VDL_LEN_W-1:0] sq_txb_desc_offset;
  output wire [VDL_LEN_W-1:0] sq_txb_desc_msg_len;
  output wire [VDL_ADDR_W-1:0] sq_txb_desc_raddr;
  output wire [VDL_KEY_W-1:0] sq_txb_desc_rkey;
  output wire [VDL_IMM_W-1:0] sq_txb_desc_imm;
  output wire [VDL_TS_W-1:0] sq_txb_desc_ts;
  output wire [VDL_ADDR_W-1:0] sq_txb_desc_sink_addr;
  output wire [VDL_KEY_W-1:0] sq_txb_desc_sink_key;
  output wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_pay_len;
  output wire [VDL_SEG_COUNT_W-1:0] sq_txb_desc_seg_count;
  output wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_seg0_len;
  output wire [VDL_CLASS_W-1:0] sq_txb_desc_class;
  input wire txb_sq_desc_ready;
  input wire txb_sq_frame_done;

  // Payload beats on their way to the header builder
  input wire dma_sq_pl_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_sq_pl_rd_data;
  input wire dma_sq_pl_rd_first;
  input wire dma_sq_pl_rd_last;
  input wire dma_sq_pl_rd_err;
  input wire [VDL_TAG_W-1:0] dma_sq_pl_rd_tag;
  output wire sq_dma_pl_rd_ready;
  output wire sq_txb_pl_rd_valid;
  output wire [VDL_DATA_W-1:0] sq_txb_pl_rd_data;
  output wire sq_txb_pl_rd_first;
  output wire sq_txb_pl_rd_last;
  output wire sq_txb_pl_rd_err;
  output wire [VDL_TAG_W-1:0] sq_txb_pl_rd_tag;
  input wire txb_sq_pl_rd_ready;

  // Timer arming
  output reg sq_tmr_arm_valid;
  output reg [VDL_QPN_W-1:0] sq_tmr_arm_qpn;

  // Message table writes
  output reg msg_wr_valid;
  output reg [VDL_QPN_W-1:0] msg_wr_qpn;
  output reg [SQ_MT_W-1:0] msg_wr_data;

  // Results for the state loop and the retransmission engine
  output wire issued_valid;
  input wire issued_ready;
  output wire [VDL_QPN_W-1:0] issued_qpn;
  output wire issued_ok;
  output wire issued_last;
  output wire [VDL_COUNT_W-1:0] issued_count;
  output wire issued_stale;
  input wire applied_valid;
  input wire [VDL_QPN_W-1:0] applied_qpn;
  output reg resent_valid;
  output reg [VDL_QPN_W-1:0] resent_qpn;

  // Grants in flight, and new-packet results not yet applied by the state loop
  output reg [VDL_NUM_QP-1:0] busy_vec;
  output reg [VDL_NUM_QP-1:0] owed_vec;

  // Packets of a QP between the op result and the end of its frame
  input wire [VDL_QPN_W-1:0] probe_qpn;
  output wire probe_busy;

  // Retransmission rows, for the row writes of vdl_sq_prep
  output reg [VDL_NUM_QP-1:0] retx_head_vec;
  output wire [VDL_NUM_QP-1:0] retx_tail_vec;

  // Rows of new packets
  // Every QP has two, the head and the one prepared ahead, and head_vec names the head. The
  // scheduler holds a granted QP until its charge, so the head cannot move between the grant
  // and the op result that consumes it.
  reg [VDL_NUM_QP-1:0] head_vec;

  // Rows of retransmissions
  // Every QP has two as well, so the next step is prepared while the one before waits for its
  // grant. They are used in turn from retx_head_vec, and a row is taken when it is written and
  // given back when its resend has passed its op.
  reg [VDL_NUM_QP-1:0] retx_taken_0;
  reg [VDL_NUM_QP-1:0] retx_taken_1;
  assign retx_tail_vec = retx_head_vec ^ ((retx_head_vec & retx_taken_1) | (~retx_head_vec & retx_taken_0));
  wire row_wr_retx = row_wr_addr[VDL_QPN_W+1];
  wire row_wr_slot = row_wr_addr[VDL_QPN_W];
  wire [VDL_QPN_W-1:0] row_wr_qpn = row_wr_addr[VDL_QPN_W-1:0];

  // Op table, the few fields the transmit op needs
  wire row_wr_xlated = row_wr_data[SQ_PR_SEGS_LSB+:VDL_SEG_COUNT_W] != {VDL_SEG_COUNT_W{1'b0}};
  wire [OP_W-1:0] op_row = {
    row_wr_data[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W],
    row_wr_xlated,
    row_wr_data[SQ_PR_PSN_LSB+:VDL_PSN_W],
    row_wr_data[SQ_PR_START],
    row_wr_data[SQ_PR_SR],
    row_wr_data[SQ_PR_READ],
    row_wr_data[SQ_PR_COUNT_LSB+:VDL_COUNT_W]
  };

  // Grant queue
  // The scheduler keeps at most a few grants outstanding and holds a granted QP until its
  // charge, so eight entries never overflow.
  wire grant_out_valid;
  wire grant_pop;
  wire [GRANT_W-1:0] grant_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // overflow is checked by the bound assertions
  wire grant_in_ready;
  wire [QUEUE_ADDR_W:0] grant_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (GRANT_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (grant_in_ready),
      .in_data  ({grant_qpn, grant_kind}),
      .out_valid(grant_out_valid),
      .out_ready(grant_pop),
      .out_data (grant_out_data),
      .count    (grant_fill)
  );

  wire [VDL_QPN_W-1:0] grant_head_qpn = grant_out_data[GRANT_W-1-:VDL_QPN_W];
  wire [VDL_GRANT_W-1:0] grant_head_kind = grant_out_data[VDL_GRANT_W-1:0];
  wire grant_head_retx = grant_head_kind == VDL_GRANT_RETX;

  // Credits
  // Every op in flight owns a place in each output queue, so responses, which cannot wait,
  // always find room.
  reg [QUEUE_ADDR_W:0] ops_out;
  wire [QUEUE_ADDR_W:0] pl_fill;
  wire [DESC_ADDR_W:0] desc_fill;
  wire [QUEUE_ADDR_W:0] issued_fill;
  reg op_valid_s1;
  wire ctx_free = !sq_ctx_req_valid || ctx_sq_req_ready;
  wire [QUEUE_ADDR_W+1:0] claimed_pl = {1'b0, ops_out} + {1'b0, pl_fill};
  wire [DESC_ADDR_W+1:0] claimed_desc = {{(DESC_ADDR_W - QUEUE_ADDR_W + 1) {1'b0}}, ops_out} +
      {1'b0, desc_fill};
  wire [QUEUE_ADDR_W+1:0] claimed_issued = {1'b0, ops_out} + {1'b0, issued_fill};
  wire room = claimed_pl < QUEUE_DEPTH - 2 && claimed_desc < DESC_DEPTH - 2 &&
      claimed_issued < QUEUE_DEPTH - 2;

  // Wire bytes queued for the header builder or claimed by granted ops. The scheduler is
  // offered a grant only below the limit, about 1,130 cycles of line, which covers payload
  // reads of 1,000 cycles. A deeper queue delays retransmissions: a lost packet waits for one
  // transit before the ACK that opens its round and for another before its resend leaves, and
  // at 96 KB the two together outlasted the RTO in bitmap_round_heavy. An op claims the length
  // of its row, and a READ response, whose row is read only with the result, the longest frame.
  reg [BYTES_W-1:0] queued_bytes;
  reg [BYTES_W-1:0] flight_bytes;
  wire [BYTES_W-1:0] claimed_bytes = queued_bytes + flight_bytes;
  wire bytes_room = claimed_bytes < BYTES_LIMIT;
  reg stale_valid;
  wire [2:0] refresh_fill;
  wire refresh_room = refresh_fill < 3'd2;
  wire retx_pick = retx_req_valid && !op_valid_s1 && ctx_free;
  wire grant_pick = grant_out_valid && !retx_req_valid && !op_valid_s1 && ctx_free && room &&
      !stale_valid && refresh_room;

  assign retx_req_ready = retx_pick;
  assign grant_pop = grant_pick;

  // Op table read
  wire [OP_W-1:0] op_rd_data;

  wire [VDL_QPN_W+1:0] op_rd_addr = {
    grant_head_retx,
    grant_head_retx ? retx_head_vec[grant_head_qpn] : head_vec[grant_head_qpn],
    grant_head_qpn
  };

  vdl_ram_1r1w #(
      .WIDTH (OP_W),
      .DEPTH (4 * VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W + 2)
  ) u_op_table (
      .clk    (clk),
      .wr_en  (row_wr_en),
      .wr_addr(row_wr_addr),
      .wr_data(op_row),
      .rd_en  (grant_pick),
      .rd_addr(op_rd_addr),
      .rd_data(op_rd_data)
  );

  // Job of the prepared READ response, per QP
  wire [SQ_RJ_W-1:0] op_job;

  vdl_ram_1r1w #(
      .WIDTH (SQ_RJ_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_job_table (
      .clk    (clk),
      .wr_en  (rdrow_wr_en),
      .wr_addr(rdrow_wr_qpn),
      .wr_data(rdrow_wr_job),
      .rd_en  (grant_pick),
      .rd_addr(grant_head_qpn),
      .rd_data(op_job)
  );

  // Window room, 128 less the PSNs in flight, from the context updates
  reg room_wr_en;
  reg [VDL_QPN_W-1:0] room_wr_qpn;
  reg [VDL_PSN_W-1:0] room_in_flight;
  wire [ROOM_W-1:0] op_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_wr_en <= 1'b0;
      room_wr_qpn <= {VDL_QPN_W{1'b0}};
      room_in_flight <= {VDL_PSN_W{1'b0}};
    end else begin
      room_wr_en <= upd_valid;
      room_wr_qpn <= upd_qpn;
      room_in_flight <= upd_next_psn - upd_una;
    end
  end

  wire room_full = room_in_flight >= VDL_WINDOW;

  vdl_ram_1r1w #(
      .WIDTH (ROOM_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_room_table (
      .clk    (clk),
      .wr_en  (room_wr_en),
      .wr_addr(room_wr_qpn),
      .wr_data(room_full ? {ROOM_W{1'b0}} : WINDOW_ROOM - room_in_flight[ROOM_W-1:0]),
      .rd_en  (grant_pick),
      .rd_addr(grant_head_qpn),
      .rd_data(op_room)
  );

  reg [VDL_QPN_W-1:0] op_qpn_s1;
  reg [VDL_GRANT_W-1:0] op_kind_s1;
  reg op_retx_engine_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      op_qpn_s1 <= {VDL_QPN_W{1'b0}};
      op_kind_s1 <= VDL_GRANT_NEW;
      op_retx_engine_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= grant_pick || retx_pick;
      if (retx_pick) begin
        op_qpn_s1 <= retx_req_qpn;
        op_retx_engine_s1 <= 1'b1;
      end else if (grant_pick) begin
        op_qpn_s1 <= grant_head_qpn;
        op_kind_s1 <= grant_head_kind;
        op_retx_engine_s1 <= 1'b0;
      end
    end
  end

  // Transmit op
  wire [VDL_COUNT_W-1:0] op_count = op_rd_data[VDL_COUNT_W-1:0];
  wire op_read = op_rd_data[VDL_COUNT_W];
  wire op_sr = op_rd_data[VDL_COUNT_W+1];
  wire op_start = op_rd_data[VDL_COUNT_W+2];
  wire [VDL_PSN_W-1:0] op_psn = op_rd_data[VDL_COUNT_W+3+:VDL_PSN_W];
  wire op_xlated = op_rd_data[VDL_COUNT_W+3+VDL_PSN_W];
  wire [VDL_DMA_LEN_W-1:0] op_pay_len = op_rd_data[OP_W-1-:VDL_DMA_LEN_W];

  // Rows translated in the current epoch
  // A region rewrite flips the epoch of vdl_mpt and clears every fresh bit at once. A row is
  // fresh when its translation was answered in the current epoch. Flip and clear are a cycle
  // apart, so in the cycle of the flip no row counts as fresh.
  reg [VDL_NUM_QP-1:0] new_fresh_vec;
  reg [VDL_NUM_QP-1:0] second_fresh_vec;
  reg [VDL_NUM_QP-1:0] retx_fresh_vec;
  reg [VDL_NUM_QP-1:0] retx_second_fresh_vec;
  reg [VDL_NUM_QP-1:0] rdresp_fresh_vec;
  reg epoch_seen;
  wire flip_now = mpt_epoch != epoch_seen;
  wire rdrow_xlated = rdrow_wr_data[SQ_PR_SEGS_LSB+:VDL_SEG_COUNT_W] != {VDL_SEG_COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_seen <= 1'b0;
      new_fresh_vec <= {VDL_NUM_QP{1'b0}};
      second_fresh_vec <= {VDL_NUM_QP{1'b0}};
      retx_fresh_vec <= {VDL_NUM_QP{1'b0}};
      retx_second_fresh_vec <= {VDL_NUM_QP{1'b0}};
      rdresp_fresh_vec <= {VDL_NUM_QP{1'b0}};
    end else begin
      epoch_seen <= mpt_epoch;
      if (flip_now) begin
        new_fresh_vec <= {VDL_NUM_QP{1'b0}};
        second_fresh_vec <= {VDL_NUM_QP{1'b0}};
        retx_fresh_vec <= {VDL_NUM_QP{1'b0}};
        retx_second_fresh_vec <= {VDL_NUM_QP{1'b0}};
        rdresp_fresh_vec <= {VDL_NUM_QP{1'b0}};
      end
      if (row_wr_en) begin
        if (row_wr_retx && row_wr_slot) retx_second_fresh_vec[row_wr_qpn] <= row_wr_epoch == mpt_epoch;
        else if (row_wr_retx) retx_fresh_vec[row_wr_qpn] <= row_wr_epoch == mpt_epoch;
        else if (row_wr_slot) second_fresh_vec[row_wr_qpn] <= row_wr_epoch == mpt_epoch;
        else new_fresh_vec[row_wr_qpn] <= row_wr_epoch == mpt_epoch;
      end
      if (rdrow_wr_en)
        rdresp_fresh_vec[rdrow_wr_qpn] <= !rdrow_xlated || rdrow_wr_epoch == mpt_epoch;
    end
  end

  // A stale new packet or retransmission takes no op. READ responses are never stale here,
  // because vdl_sq_rdjob withdraws every response row offered before the rewrite, and one
  // granted first is sent through the old translation while the rewrite waits for its read.
  wire op_rdresp = op_kind_s1 == VDL_GRANT_RDRESP;
  wire op_fresh = op_kind_s1 == VDL_GRANT_RETX ?
      (retx_head_vec[op_qpn_s1] ? retx_second_fresh_vec[op_qpn_s1] : retx_fresh_vec[op_qpn_s1]) :
      head_vec[op_qpn_s1] ? second_fresh_vec[op_qpn_s1] : new_fresh_vec[op_qpn_s1];
  wire op_stale = !op_retx_engine_s1 && !op_rdresp && op_xlated && (!op_fresh || flip_now);
  wire op_counted = op_valid_s1 && !op_retx_engine_s1 && !op_stale;
  wire op_epoch = op_rdresp && (!rdresp_fresh_vec[op_qpn_s1] || flip_now) ? !mpt_epoch : mpt_epoch;

  // A READ request asks for no more responses than the window has room for. It is clipped to
  // no fewer than CLIP_MIN responses, so one QP's window never holds more than 16 requests and
  // a full window cannot use up the responder's job store one response at a time. With less
  // room it keeps its count, so the op is refused and the request stays prepared.
  wire op_clip = op_read && op_room >= CLIP_MIN &&
      {{(ROOM_W - VDL_COUNT_W) {1'b0}}, op_count} > op_room;
  wire [VDL_COUNT_W-1:0] op_count_clipped = op_clip ? op_room[VDL_COUNT_W-1:0] : op_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_ctx_req_valid <= 1'b0;
      sq_ctx_req_qpn <= {VDL_QPN_W{1'b0}};
      sq_ctx_req_op <= VDL_OP_TX_NEW;
      sq_ctx_req_arg <= {VDL_CTX_ARG_W{1'b0}};
      sq_ctx_req_tag <= {VDL_TAG_W{1'b0}};
    end else begin
      if (op_valid_s1 && !op_stale) begin
        sq_ctx_req_valid <= 1'b1;
        sq_ctx_req_qpn   <= op_qpn_s1;
        sq_ctx_req_arg   <= {VDL_CTX_ARG_W{1'b0}};
        if (op_retx_engine_s1) begin
          sq_ctx_req_op  <= VDL_OP_TX_RETX;
          sq_ctx_req_tag <= TAG_RETX_PATH;
        end else if (op_kind_s1 == VDL_GRANT_RDRESP) begin
          sq_ctx_req_op  <= VDL_OP_TX_RDRESP;
          sq_ctx_req_tag <= {1'b0, op_job, op_kind_s1};
        end else if (op_kind_s1 == VDL_GRANT_RETX) begin
          sq_ctx_req_op <= VDL_OP_TX_VALIDATE;
          sq_ctx_req_arg[VDL_A_VAL_PSN_LSB+:VDL_PSN_W] <= op_psn;
          sq_ctx_req_tag <= {6'd0, op_kind_s1};
        end else begin
          sq_ctx_req_op <= VDL_OP_TX_NEW;
          sq_ctx_req_arg[VDL_A_NEW_COUNT_LSB+:VDL_A_NEW_COUNT_W] <= op_count_clipped;
          sq_ctx_req_arg[VDL_A_NEW_READ] <= op_read;
          sq_ctx_req_arg[VDL_A_NEW_SR] <= op_sr;
          sq_ctx_req_arg[VDL_A_NEW_MSG_START] <= op_start;
          sq_ctx_req_tag <= {1'b0, op_count_clipped, op_kind_s1};
        end
      end else if (ctx_sq_req_ready) begin
        sq_ctx_req_valid <= 1'b0;
      end
    end
  end

  // Responses
  wire rsp_retx_engine = ctx_sq_rsp_tag[VDL_TAG_W-1];
  wire rsp_issue = ctx_sq_rsp_valid && !rsp_retx_engine;

  // Stale grants
  // A stale grant waits here for a cycle without an op response, which cannot wait, and then
  // reads its row like a refused op. No new grant is taken meanwhile.
  reg [VDL_QPN_W-1:0] stale_qpn;
  reg stale_retx;
  wire stale_read = stale_valid && !rsp_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_valid <= 1'b0;
      stale_qpn   <= {VDL_QPN_W{1'b0}};
      stale_retx  <= 1'b0;
    end else begin
      if (op_valid_s1 && op_stale) begin
        stale_valid <= 1'b1;
        stale_qpn   <= op_qpn_s1;
        stale_retx  <= op_kind_s1 == VDL_GRANT_RETX;
      end else if (stale_read) begin
        stale_valid <= 1'b0;
      end
    end
  end

  // Epoch of every op in flight, in op order
  wire epoch_head;
  /* verilator lint_off UNUSEDSIGNAL */  // one entry per op in flight, see the credits
  wire epoch_in_ready;
  wire epoch_out_valid;
  wire [QUEUE_ADDR_W:0] epoch_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (1),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_epoch_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_counted),
      .in_ready (epoch_in_ready),
      .in_data  (op_epoch),
      .out_valid(epoch_out_valid),
      .out_ready(rsp_issue),
      .out_data (epoch_head),
      .count    (epoch_fill)
  );

  reg rsp_valid_s1;
  reg rsp_stale_s1;
  reg rsp_epoch_s1;
  reg [VDL_QPN_W-1:0] rsp_qpn_s1;
  reg [VDL_GRANT_W-1:0] rsp_kind_s1;
  reg rsp_ok_s1;
  /* verilator lint_off UNUSEDSIGNAL */  // the new-packet result also carries UNA
  reg [VDL_CTX_RES_W-1:0] rsp_res_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VDL_TS_W-1:0] rsp_now_s1;
  reg [SQ_RJ_W-1:0] rsp_job_s1;
  wire [SQ_PR_W-1:0] data_row;
  wire [SQ_PR_W-1:0] rdresp_row;
  wire [SQ_RJ_W-1:0] rsp_job = ctx_sq_rsp_tag[VDL_GRANT_W+:SQ_RJ_W];

  wire rsp_tag_retx = ctx_sq_rsp_tag[VDL_GRANT_W-1:0] == VDL_GRANT_RETX;

  vdl_ram_1r1w #(
      .WIDTH (SQ_PR_W),
      .DEPTH (4 * VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W + 2)
  ) u_row_table (
      .clk    (clk),
      .wr_en  (row_wr_en),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data),
      .rd_en  (rsp_issue || stale_read),
      .rd_addr(rsp_issue ?
          {rsp_tag_retx, rsp_tag_retx ? retx_head_vec[ctx_sq_rsp_qpn] : head_vec[ctx_sq_rsp_qpn],
           ctx_sq_rsp_qpn} :
          {stale_retx, stale_retx ? retx_head_vec[stale_qpn] : head_vec[stale_qpn], stale_qpn}),
      .rd_data(data_row)
  );

  // READ-response rows, one per job
  vdl_ram_1r1w #(
      .WIDTH (SQ_PR_W),
      .DEPTH (SQ_RJ_NUM),
      .ADDR_W(SQ_RJ_W)
  ) u_rdresp_table (
      .clk    (clk),
      .wr_en  (rdrow_wr_en),
      .wr_addr(rdrow_wr_job),
      .wr_data(rdrow_wr_data),
      .rd_en  (rsp_issue),
      .rd_addr(rsp_job),
      .rd_data(rdresp_row)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= 1'b0;
      rsp_stale_s1 <= 1'b0;
      rsp_epoch_s1 <= 1'b0;
      rsp_qpn_s1 <= {VDL_QPN_W{1'b0}};
      rsp_kind_s1 <= VDL_GRANT_NEW;
      rsp_ok_s1 <= 1'b0;
      rsp_res_s1 <= {VDL_CTX_RES_W{1'b0}};
      rsp_now_s1 <= {VDL_TS_W{1'b0}};
      rsp_job_s1 <= {SQ_RJ_W{1'b0}};
      retx_rsp_valid <= 1'b0;
      retx_rsp_qpn <= {VDL_QPN_W{1'b0}};
      retx_rsp_ok <= 1'b0;
      retx_rsp_res <= {VDL_CTX_RES_W{1'b0}};
    end else begin
      rsp_valid_s1 <= rsp_issue || stale_read;
      rsp_stale_s1 <= !rsp_issue;
      rsp_epoch_s1 <= epoch_head;
      rsp_qpn_s1 <= rsp_issue ? ctx_sq_rsp_qpn : stale_qpn;
      rsp_kind_s1 <= !rsp_issue ? (stale_retx ? VDL_GRANT_RETX : VDL_GRANT_NEW) :
          ctx_sq_rsp_tag[VDL_GRANT_W-1:0];
      rsp_ok_s1 <= rsp_issue && ctx_sq_rsp_ok;
      rsp_res_s1 <= ctx_sq_rsp_res;
      rsp_now_s1 <= tmr_now_ts;
      rsp_job_s1 <= rsp_job;
      retx_rsp_valid <= ctx_sq_rsp_valid && rsp_retx_engine;
      retx_rsp_qpn <= ctx_sq_rsp_qpn;
      retx_rsp_ok <= ctx_sq_rsp_ok;
      retx_rsp_res <= ctx_sq_rsp_res;
    end
  end

  // Ops in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_out <= {(QUEUE_ADDR_W + 1) {1'b0}};
    end else begin
      ops_out <= ops_out + {{QUEUE_ADDR_W{1'b0}}, grant_pick} - {{QUEUE_ADDR_W{1'b0}}, rsp_valid_s1};
    end
  end

  // Row fields
  wire rsp_rdresp = rsp_kind_s1 == VDL_GRANT_RDRESP;
  wire [SQ_PR_W-1:0] row = rsp_rdresp ? rdresp_row : data_row;
  wire [VDL_OPC_W-1:0] row_opcode = row[SQ_PR_OPCODE_LSB+:VDL_OPC_W];
  wire [VDL_FLAGS_W-1:0] row_flags = row[SQ_PR_FLAGS_LSB+:VDL_FLAGS_W];
  wire [VDL_WOP_W-1:0] row_wop = row[SQ_PR_WOP_LSB+:VDL_WOP_W];
  wire row_sr = row[SQ_PR_SR];
  wire row_start = row[SQ_PR_START];
  wire row_last = row[SQ_PR_LAST];
  wire [IDX_W-1:0] row_index = row[SQ_PR_INDEX_LSB+:IDX_W];
  wire [VDL_LEN_W-1:0] row_offset = row[SQ_PR_OFFSET_LSB+:VDL_LEN_W];
  wire [VDL_LEN_W-1:0] row_msg_len = row[SQ_PR_MSG_LEN_LSB+:VDL_LEN_W];
  wire [VDL_DMA_LEN_W-1:0] row_pay_len = row[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  wire [VDL_PSN_W-1:0] row_npkts = row[SQ_PR_NPKTS_LSB+:VDL_PSN_W];
  wire [VDL_ADDR_W-1:0] row_raddr = row[SQ_PR_RADDR_LSB+:VDL_ADDR_W];
  wire [VDL_KEY_W-1:0] row_rkey = row[SQ_PR_RKEY_LSB+:VDL_KEY_W];
  wire [VDL_IMM_W-1:0] row_imm = row[SQ_PR_IMM_LSB+:VDL_IMM_W];
  wire [VDL_ADDR_W-1:0] row_sink_field = row[SQ_PR_SINK_LSB+:VDL_ADDR_W];
  wire [VDL_KEY_W-1:0] row_sink_key_field = row[SQ_PR_SINK_KEY_LSB+:VDL_KEY_W];
  wire [VDL_CLASS_W-1:0] row_class = row[SQ_PR_CLASS_LSB+:VDL_CLASS_W];
  wire [VDL_PSN_W-1:0] row_psn = row[SQ_PR_PSN_LSB+:VDL_PSN_W];
  wire [VDL_MSN_W-1:0] row_msn = row[SQ_PR_MSN_LSB+:VDL_MSN_W];
  wire [VDL_SEG_COUNT_W-1:0] row_segs = row[SQ_PR_SEGS_LSB+:VDL_SEG_COUNT_W];
  wire [VDL_DMA_LEN_W-1:0] row_seg0 = row[SQ_PR_SEG0_LSB+:VDL_DMA_LEN_W];
  wire [VDL_ADDR_W-1:0] row_pa0 = row[SQ_PR_PA0_LSB+:VDL_ADDR_W];
  wire [VDL_ADDR_W-1:0] row_pa1 = row[SQ_PR_PA1_LSB+:VDL_ADDR_W];
  wire row_read = row[SQ_PR_READ];
  wire [VDL_COUNT_W-1:0] row_count = row[SQ_PR_COUNT_LSB+:VDL_COUNT_W];
  wire [VDL_LEN_W-1:0] row_req_len = row[SQ_PR_REQ_LEN_LSB+:VDL_LEN_W];
  wire [VDL_MTU_W-1:0] row_mtu = row[SQ_PR_MTU_LSB+:VDL_MTU_W];

  // Op results
  wire rsp_new = rsp_kind_s1 == VDL_GRANT_NEW;
  wire rsp_resend = rsp_kind_s1 == VDL_GRANT_RETX;

  // The sink fields of a resend that is not a READ hold its local address and key for a
  // refresh. They leave as zeros, like those of a new packet.
  wire row_sink_used = !rsp_resend || row_read;
  wire [VDL_ADDR_W-1:0] row_sink = row_sink_used ? row_sink_field : {VDL_ADDR_W{1'b0}};
  wire [VDL_KEY_W-1:0] row_sink_key = row_sink_used ? row_sink_key_field : {VDL_KEY_W{1'b0}};
  wire [VDL_PSN_W-1:0] new_psn = rsp_res_s1[VDL_R_NEW_PSN_LSB+:VDL_PSN_W];
  wire [VDL_TS_W-1:0] new_ts = rsp_res_s1[VDL_R_NEW_TS_LSB+:VDL_TS_W];
  wire [VDL_MSN_W-1:0] new_msn = rsp_res_s1[VDL_R_NEW_MSN_LSB+:VDL_MSN_W];
  wire [VDL_MSN_W-1:0] new_sr_msn = rsp_res_s1[VDL_R_NEW_SR_MSN_LSB+:VDL_MSN_W];

  // A READ response whose row was retracted after an error is not sent, even if its op passed.
  reg [VDL_NUM_QP-1:0] rdresp_vec;
  wire rdresp_live = rdresp_vec[rsp_qpn_s1];
  wire send_now = rsp_valid_s1 && rsp_ok_s1 && (rsp_new || rsp_resend || rsp_rdresp && rdresp_live);
  wire [VDL_PSN_W-1:0] packet_psn = rsp_new ? new_psn : row_psn;
  wire [VDL_MSN_W-1:0] packet_msn = !rsp_new ? row_msn : row_sr ? new_sr_msn : new_msn;
  wire [VDL_TS_W-1:0] packet_ts = rsp_new ? new_ts : rsp_now_s1;

  // The tag field above the kind holds the job of a READ response and the count of a new packet.
  wire [VDL_COUNT_W-1:0] rsp_count = rsp_job_s1;
  wire request_clipped = rsp_new && row_read && rsp_count != row_count;
  wire [3:0] row_mtu_shift = 4'd8 + {1'b0, row_mtu};
  wire [VDL_LEN_W-1:0] clipped_len = {{(VDL_LEN_W - VDL_COUNT_W) {1'b0}}, rsp_count} <<
      row_mtu_shift;
  wire [VDL_LEN_W-1:0] packet_msg_len = !row_read ? row_msg_len :
      request_clipped ? clipped_len : row_req_len;
  wire [VDL_CHARGE_W-1:0] packet_bytes = {{(VDL_CHARGE_W - VDL_DMA_LEN_W) {1'b0}}, row_pay_len} +
      FRAME_EXTRA;

  // Payload read queue
  wire pl_out_valid;
  wire pl_pop;
  wire [PL_W-1:0] pl_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before the op, see the credits
  wire pl_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pl_push = send_now && row_segs != 2'd0;

  vdl_fifo #(
      .WIDTH (PL_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_pl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pl_push),
      .in_ready (pl_in_ready),
      .in_data  ({
        rsp_epoch_s1, rsp_qpn_s1, row_pa1, row_pay_len - row_seg0, row_pa0, row_seg0, row_segs
      }),
      .out_valid(pl_out_valid),
      .out_ready(pl_pop),
      .out_data (pl_out_data),
      .count    (pl_fill)
  );

  // One read per physical segment; bits 5:0 of the tag carry the start offset in the beat.
  reg second_segment;
  wire [VDL_SEG_COUNT_W-1:0] pl_segs = pl_out_data[VDL_SEG_COUNT_W-1:0];
  wire [VDL_DMA_LEN_W-1:0] pl_len0 = pl_out_data[VDL_SEG_COUNT_W+:VDL_DMA_LEN_W];
  wire [VDL_ADDR_W-1:0] pl_pa0 = pl_out_data[VDL_SEG_COUNT_W+VDL_DMA_LEN_W+:VDL_ADDR_W];
  wire [VDL_DMA_LEN_W-1:0] pl_len1 =
      pl_out_data[VDL_SEG_COUNT_W+VDL_DMA_LEN_W+VDL_ADDR_W+:VDL_DMA_LEN_W];
  wire [VDL_ADDR_W-1:0] pl_pa1 =
      pl_out_data[VDL_SEG_COUNT_W+2*VDL_DMA_LEN_W+VDL_ADDR_W+:VDL_ADDR_W];
  wire [VDL_QPN_W-1:0] pl_qpn = pl_out_data[PL_W-2-:VDL_QPN_W];
  wire pl_epoch = pl_out_data[PL_W-1];
  wire pl_take = pl_out_valid && dma_sq_pl_ready;
  wire pl_final = second_segment || pl_segs == 2'd1;

  assign sq_dma_pl_valid = pl_out_valid;
  assign sq_dma_pl_addr = second_segment ? pl_pa1 : pl_pa0;
  assign sq_dma_pl_len = second_segment ? pl_len1 : pl_len0;
  assign sq_dma_pl_qpn = pl_qpn;
  assign sq_dma_pl_tag = {{(VDL_TAG_W - 7) {1'b0}}, pl_epoch, sq_dma_pl_addr[5:0]};
  assign pl_pop = pl_take && pl_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_segment <= 1'b0;
    end else if (pl_take) begin
      second_segment <= !pl_final;
    end
  end

  // Descriptor queue
  // Its depth sets how many packets wait for payload between grant and vdl_txb. At 1,000
  // cycles of host latency a 1 KB packet leaves every 35 cycles, so about 30 must wait.
  wire [DESC_W-1:0] desc_out_data;
  wire desc_popped;
  // A clipped READ request is no longer the last of its message.
  wire [VDL_FLAGS_W-1:0] desc_flags = row_flags & ~({{(VDL_FLAGS_W - 1) {1'b0}}, request_clipped} <<
      VDL_FLAG_ACK_REQ);

  vdl_sq_txq #(
      .WIDTH(DESC_W)
  ) u_desc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(send_now),
      .in_data({
        rsp_qpn_s1,
        row_opcode,
        desc_flags,
        packet_psn,
        packet_msn,
        row_offset,
        packet_msg_len,
        row_raddr,
        row_rkey,
        row_imm,
        packet_ts,
        row_sink,
        row_sink_key,
        row_pay_len,
        row_segs,
        row_seg0,
        row_class
      }),
      .in_qpn(rsp_qpn_s1),
      .in_psn(packet_psn),
      .in_retx(rsp_resend),
      .in_segs(row_segs),
      .count(desc_fill),
      .popped(desc_popped),
      .upd_valid(upd_valid),
      .upd_qpn(upd_qpn),
      .upd_una(upd_una),
      .probe_qpn(probe_qpn),
      .probe_busy(probe_busy),
      .out_valid(sq_txb_desc_valid),
      .out_ready(txb_sq_desc_ready),
      .out_data(desc_out_data),
      .frame_done(txb_sq_frame_done),
      .dma_sq_pl_rd_valid(dma_sq_pl_rd_valid),
      .dma_sq_pl_rd_data(dma_sq_pl_rd_data),
      .dma_sq_pl_rd_first(dma_sq_pl_rd_first),
      .dma_sq_pl_rd_last(dma_sq_pl_rd_last),
      .dma_sq_pl_rd_err(dma_sq_pl_rd_err),
      .dma_sq_pl_rd_tag(dma_sq_pl_rd_tag),
      .sq_dma_pl_rd_ready(sq_dma_pl_rd_ready),
      .sq_txb_pl_rd_valid(sq_txb_pl_rd_valid),
      .sq_txb_pl_rd_data(sq_txb_pl_rd_data),
      .sq_txb_pl_rd_first(sq_txb_pl_rd_first),
      .sq_txb_pl_rd_last(sq_txb_pl_rd_last),
      .sq_txb_pl_rd_err(sq_txb_pl_rd_err),
      .sq_txb_pl_rd_tag(sq_txb_pl_rd_tag),
      .txb_sq_pl_rd_ready(txb_sq_pl_rd_ready)
  );

  // Bytes queued and claimed
  wire [BYTES_W-1:0] extra_bytes = {{(BYTES_W - VDL_CHARGE_W) {1'b0}}, FRAME_EXTRA};
  wire [BYTES_W-1:0] push_bytes = {{(BYTES_W - VDL_CHARGE_W) {1'b0}}, packet_bytes};
  wire [BYTES_W-1:0] pop_bytes = {{(BYTES_W - VDL_DMA_LEN_W) {1'b0}}, sq_txb_desc_pay_len} +
      extra_bytes;
  wire op_claims = op_valid_s1 && !op_retx_engine_s1;
  wire [BYTES_W-1:0] claim_bytes = op_rdresp ? LONGEST_FRAME :
      {{(BYTES_W - VDL_DMA_LEN_W) {1'b0}}, op_pay_len} + extra_bytes;
  wire [BYTES_W-1:0] release_bytes = rsp_rdresp ? LONGEST_FRAME : push_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_bytes <= {BYTES_W{1'b0}};
      flight_bytes <= {BYTES_W{1'b0}};
    end else begin
      queued_bytes <= queued_bytes + (send_now ? push_bytes : {BYTES_W{1'b0}}) -
          (desc_popped ? pop_bytes : {BYTES_W{1'b0}});
      flight_bytes <= flight_bytes + (op_claims ? claim_bytes : {BYTES_W{1'b0}}) -
          (rsp_valid_s1 ? release_bytes : {BYTES_W{1'b0}});
    end
  end

  assign {sq_txb_desc_qpn, sq_txb_desc_opcode, sq_txb_desc_flags, sq_txb_desc_psn,
          sq_txb_desc_msn, sq_txb_desc_offset, sq_txb_desc_msg_len, sq_txb_desc_raddr,
          sq_txb_desc_rkey, sq_txb_desc_imm, sq_txb_desc_ts, sq_txb_desc_sink_addr,
          sq_txb_desc_sink_key, sq_txb_desc_pay_len, sq_txb_desc_seg_count,
          sq_txb_desc_seg0_len, sq_txb_desc_class} = desc_out_data;

  // Results for the state loop
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before the op, see the credits
  wire issued_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ISSUED_W-1:0] issued_out_data;

  vdl_fifo #(
      .WIDTH (ISSUED_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_issued_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid_s1 && rsp_new),
      .in_ready (issued_in_ready),
      .in_data  ({
        rsp_qpn_s1,
        rsp_stale_s1,
        rsp_ok_s1,
        row_last && !request_clipped,
        row_read ? rsp_count : 5'd1
      }),
      .out_valid(issued_valid),
      .out_ready(issued_ready),
      .out_data (issued_out_data),
      .count    (issued_fill)
  );

  assign {issued_qpn, issued_stale, issued_ok, issued_last, issued_count} = issued_out_data;

  // Charge, timer, message table and retransmission result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_sched_charge_valid <= 1'b0;
      sq_sched_charge_qpn <= {VDL_QPN_W{1'b0}};
      sq_sched_charge_class <= {VDL_CLASS_W{1'b0}};
      sq_sched_charge_bytes <= {VDL_CHARGE_W{1'b0}};
      sq_sched_backlog <= 1'b0;
      sq_sched_room <= 1'b0;
      sq_tmr_arm_valid <= 1'b0;
      sq_tmr_arm_qpn <= {VDL_QPN_W{1'b0}};
      msg_wr_valid <= 1'b0;
      msg_wr_qpn <= {VDL_QPN_W{1'b0}};
      msg_wr_data <= {SQ_MT_W{1'b0}};
      resent_valid <= 1'b0;
      resent_qpn <= {VDL_QPN_W{1'b0}};
      rdsent_valid <= 1'b0;
      rdsent_job <= {SQ_RJ_W{1'b0}};
      rdsent_ok <= 1'b0;
    end else begin
      sq_sched_charge_valid <= rsp_valid_s1;
      sq_sched_charge_qpn <= rsp_qpn_s1;
      sq_sched_charge_class <= row_class;
      sq_sched_charge_bytes <= send_now ? packet_bytes : {VDL_CHARGE_W{1'b0}};
      sq_sched_backlog <= claimed_desc >= BACKLOG_MIN;
      sq_sched_room <= room && bytes_room && !grant_out_valid;
      sq_tmr_arm_valid <= send_now && !rsp_rdresp;
      sq_tmr_arm_qpn <= rsp_qpn_s1;
      msg_wr_valid <= send_now && rsp_new && row_start;
      msg_wr_qpn <= rsp_qpn_s1;
      msg_wr_data <= {
        1'b0,
        packet_msn,
        row_msg_len,
        row_wop,
        new_psn + row_npkts - 1'b1,
        new_psn,
        row_index,
        1'b1
      };
      rdsent_valid <= rsp_valid_s1 && rsp_rdresp && rdresp_live;
      rdsent_job <= rsp_job_s1;
      rdsent_ok <= rsp_ok_s1;
      resent_valid <= rsp_valid_s1 && rsp_resend && !rsp_stale_s1;
      resent_qpn <= rsp_qpn_s1;
    end
  end

  // Prepared bits
  // The scheduler sees a QP's bits change in the same cycle as the charge of its grant, so it
  // never grants a packet that has already left. Other changes wait in a pending vector.
  reg [VDL_NUM_QP-1:0] new_vec;
  reg [VDL_NUM_QP-1:0] second_vec;
  reg [VDL_NUM_QP-1:0] retx_vec;
  reg [VDL_NUM_QP-1:0] retx_second_vec;
  reg [VDL_NUM_QP-1:0] pending_vec;
  wire pending_found;
  wire [VDL_QPN_W-1:0] pending_qpn;
  wire consume_new = rsp_valid_s1 && rsp_new && (rsp_ok_s1 || rsp_stale_s1);
  wire advance_head = rsp_valid_s1 && rsp_new && rsp_ok_s1;
  wire rsp_head = head_vec[rsp_qpn_s1];
  wire rsp_head_next = rsp_head ^ advance_head;
  // Prepared bits of the two rows, new_vec for row 0 and second_vec for row 1
  wire rsp_ready_next = advance_head ? (rsp_head ? new_vec[rsp_qpn_s1] : second_vec[rsp_qpn_s1]) :
      !consume_new && (rsp_head ? second_vec[rsp_qpn_s1] : new_vec[rsp_qpn_s1]);
  wire pending_ready = head_vec[pending_qpn] ? second_vec[pending_qpn] : new_vec[pending_qpn];
  wire consume_retx = rsp_valid_s1 && rsp_resend;
  // A stale resend is prepared again in its own row, which stays the head.
  wire advance_retx = consume_retx && !rsp_stale_s1;
  wire rsp_retx_head = retx_head_vec[rsp_qpn_s1];
  wire rsp_retx_head_next = rsp_retx_head ^ advance_retx;
  wire rsp_retx_next = advance_retx ?
      (rsp_retx_head ? retx_vec[rsp_qpn_s1] : retx_second_vec[rsp_qpn_s1]) :
      !consume_retx && (rsp_retx_head ? retx_second_vec[rsp_qpn_s1] : retx_vec[rsp_qpn_s1]);
  wire pending_retx = retx_head_vec[pending_qpn] ? retx_second_vec[pending_qpn] : retx_vec[pending_qpn];
  // A new step is offered in the row it was written to, the second row taken if both are.
  wire offer_retx_slot = retx_head_vec[offer_retx_qpn] ^
      (retx_taken_0[offer_retx_qpn] && retx_taken_1[offer_retx_qpn]);
  wire refresh_slot = retx_head_vec[refresh_offer_qpn];
  wire consume_rdresp = rsp_valid_s1 && rsp_rdresp;
  wire pending_send = pending_found && !rsp_valid_s1;

  // Rows of QPs in error or reset are retracted one at a time, in cycles without a READ-response
  // result, so a row is either sent or retracted, never both. The reset is seen a cycle late, so
  // that a row written in its cycle is already in the prepared bits.
  wire retract_found;
  reg [VDL_NUM_QP-1:0] rdclear_vec;
  reg rdclear_valid_r;
  reg [VDL_QPN_W-1:0] rdclear_qpn_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdclear_valid_r <= 1'b0;
      rdclear_qpn_r   <= {VDL_QPN_W{1'b0}};
    end else begin
      rdclear_valid_r <= rdclear_valid;
      rdclear_qpn_r   <= rdclear_qpn;
    end
  end

  vdl_pri_enc #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_retract_enc (
      .vec  (rdresp_vec & (error_vec | rdclear_vec)),
      .found(retract_found),
      .index(retract_qpn)
  );

  assign retract_valid = retract_found && !consume_rdresp;

  vdl_pri_enc #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_pending_enc (
      .vec  (pending_vec),
      .found(pending_found),
      .index(pending_qpn)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_vec <= {VDL_NUM_QP{1'b0}};
      second_vec <= {VDL_NUM_QP{1'b0}};
      head_vec <= {VDL_NUM_QP{1'b0}};
      retx_vec <= {VDL_NUM_QP{1'b0}};
      retx_second_vec <= {VDL_NUM_QP{1'b0}};
      retx_head_vec <= {VDL_NUM_QP{1'b0}};
      retx_taken_0 <= {VDL_NUM_QP{1'b0}};
      retx_taken_1 <= {VDL_NUM_QP{1'b0}};
      rdresp_vec <= {VDL_NUM_QP{1'b0}};
      rdclear_vec <= {VDL_NUM_QP{1'b0}};
      pending_vec <= {VDL_NUM_QP{1'b0}};
      sq_sched_prep_valid <= 1'b0;
      sq_sched_prep_qpn <= {VDL_QPN_W{1'b0}};
      sq_sched_prep_new <= 1'b0;
      sq_sched_prep_retx <= 1'b0;
      sq_sched_prep_rdresp <= 1'b0;
      sq_sched_prep_end <= 1'b0;
    end else begin
      if (rsp_valid_s1) pending_vec[rsp_qpn_s1] <= 1'b0;
      if (pending_send) pending_vec[pending_qpn] <= 1'b0;
      // The state loop gives up the row ahead of a QP in ERROR, so its bit drops here too.
      new_vec <= new_vec & ~(error_vec & head_vec);
      second_vec <= second_vec & ~(error_vec & ~head_vec);
      if (consume_new) begin
        if (rsp_head) second_vec[rsp_qpn_s1] <= 1'b0;
        else new_vec[rsp_qpn_s1] <= 1'b0;
      end
      if (advance_head) head_vec[rsp_qpn_s1] <= !rsp_head;
      if (row_wr_en && row_wr_retx) begin
        if (row_wr_slot) retx_taken_1[row_wr_qpn] <= 1'b1;
        else retx_taken_0[row_wr_qpn] <= 1'b1;
      end
      if (consume_retx) begin
        if (rsp_retx_head) retx_second_vec[rsp_qpn_s1] <= 1'b0;
        else retx_vec[rsp_qpn_s1] <= 1'b0;
      end
      if (advance_retx) begin
        retx_head_vec[rsp_qpn_s1] <= !rsp_retx_head;
        if (rsp_retx_head) retx_taken_1[rsp_qpn_s1] <= 1'b0;
        else retx_taken_0[rsp_qpn_s1] <= 1'b0;
      end
      if (rdclear_valid_r) rdclear_vec[rdclear_qpn_r] <= rdresp_vec[rdclear_qpn_r];
      if (consume_rdresp) begin
        rdresp_vec[rsp_qpn_s1]  <= 1'b0;
        rdclear_vec[rsp_qpn_s1] <= 1'b0;
      end
      if (retract_valid) begin
        rdresp_vec[retract_qpn]  <= 1'b0;
        rdclear_vec[retract_qpn] <= 1'b0;
        pending_vec[retract_qpn] <= 1'b1;
      end
      if (rdrow_wr_en) begin
        rdresp_vec[rdrow_wr_qpn]  <= 1'b1;
        pending_vec[rdrow_wr_qpn] <= 1'b1;
      end
      if (offer_new_valid) begin
        if (offer_new_slot) second_vec[offer_new_qpn] <= 1'b1;
        else new_vec[offer_new_qpn] <= 1'b1;
        pending_vec[offer_new_qpn] <= 1'b1;
      end
      if (offer_retx_valid) begin
        if (offer_retx_slot) retx_second_vec[offer_retx_qpn] <= 1'b1;
        else retx_vec[offer_retx_qpn] <= 1'b1;
        pending_vec[offer_retx_qpn] <= 1'b1;
      end
      if (refresh_offer_valid) begin
        if (refresh_slot) retx_second_vec[refresh_offer_qpn] <= 1'b1;
        else retx_vec[refresh_offer_qpn] <= 1'b1;
        pending_vec[refresh_offer_qpn] <= 1'b1;
      end
      if (drop_valid) begin
        retx_vec[drop_qpn] <= 1'b0;
        retx_second_vec[drop_qpn] <= 1'b0;
        retx_head_vec[drop_qpn] <= 1'b0;
        retx_taken_0[drop_qpn] <= 1'b0;
        retx_taken_1[drop_qpn] <= 1'b0;
        pending_vec[drop_qpn] <= 1'b1;
      end
      if (clear_valid) begin
        new_vec[clear_qpn] <= 1'b0;
        second_vec[clear_qpn] <= 1'b0;
        head_vec[clear_qpn] <= 1'b0;
        retx_vec[clear_qpn] <= 1'b0;
        retx_second_vec[clear_qpn] <= 1'b0;
        retx_head_vec[clear_qpn] <= 1'b0;
        retx_taken_0[clear_qpn] <= 1'b0;
        retx_taken_1[clear_qpn] <= 1'b0;
        pending_vec[clear_qpn] <= 1'b1;
      end
      sq_sched_prep_valid <= rsp_valid_s1 || pending_found;
      if (rsp_valid_s1) begin
        sq_sched_prep_qpn <= rsp_qpn_s1;
        sq_sched_prep_new <= rsp_ready_next;
        sq_sched_prep_retx <= rsp_retx_next;
        sq_sched_prep_rdresp <= rdresp_vec[rsp_qpn_s1] && !consume_rdresp;
        // Nothing is prepared ahead of the last packet of a message or of a READ request
        sq_sched_prep_end <= advance_head && (row_last || row_read);
      end else begin
        sq_sched_prep_qpn <= pending_qpn;
        sq_sched_prep_new <= pending_ready;
        sq_sched_prep_retx <= pending_retx;
        sq_sched_prep_rdresp <= rdresp_vec[pending_qpn];
        sq_sched_prep_end <= 1'b0;
      end
    end
  end

  // Wire length of each prepared row, read with the prepared bits
  wire prep_read = rsp_valid_s1 || pending_found;
  wire [VDL_QPN_W-1:0] prep_read_qpn = rsp_valid_s1 ? rsp_qpn_s1 : pending_qpn;
  wire prep_read_slot = rsp_valid_s1 ? rsp_head_next : head_vec[pending_qpn];
  wire prep_read_retx_slot = rsp_valid_s1 ? rsp_retx_head_next : retx_head_vec[pending_qpn];
  wire [VDL_CHARGE_W-1:0] row_wr_bytes = {
    {(VDL_CHARGE_W - VDL_DMA_LEN_W) {1'b0}}, row_wr_data[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W]
  } + FRAME_EXTRA;
  wire [VDL_CHARGE_W-1:0] new_bytes;
  wire [VDL_CHARGE_W-1:0] retx_bytes;

  vdl_ram_1r1w #(
      .WIDTH (VDL_CHARGE_W),
      .DEPTH (2 * VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W + 1)
  ) u_new_bytes (
      .clk    (clk),
      .wr_en  (row_wr_en && !row_wr_retx),
      .wr_addr({row_wr_slot, row_wr_qpn}),
      .wr_data(row_wr_bytes),
      .rd_en  (prep_read),
      .rd_addr({prep_read_slot, prep_read_qpn}),
      .rd_data(new_bytes)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_CHARGE_W),
      .DEPTH (2 * VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W + 1)
  ) u_retx_bytes (
      .clk    (clk),
      .wr_en  (row_wr_en && row_wr_retx),
      .wr_addr({row_wr_slot, row_wr_qpn}),
      .wr_data(row_wr_bytes),
      .rd_en  (prep_read),
      .rd_addr({prep_read_retx_slot, prep_read_qpn}),
      .rd_data(retx_bytes)
  );

  assign sq_sched_prep_bytes = sq_sched_prep_retx ? retx_bytes : new_bytes;

  // Stale retransmissions go back to preparation
  wire [REFRESH_W-1:0] refresh_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before the grant, see refresh_room
  wire refresh_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (REFRESH_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_refresh_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid_s1 && rsp_stale_s1 && rsp_resend),
      .in_ready (refresh_in_ready),
      .in_data  ({rsp_qpn_s1, row[SQ_PR_SAVED_W-1:0]}),
      .out_valid(refresh_valid),
      .out_ready(refresh_ready),
      .out_data (refresh_out_data),
      .count    (refresh_fill)
  );

  assign {refresh_qpn, refresh_row} = refresh_out_data;
  assign refresh_index = refresh_row[SQ_PR_INDEX_LSB+:IDX_W];
  assign refresh_offset = refresh_row[SQ_PR_OFFSET_LSB+:VDL_LEN_W];
  assign refresh_mtu = refresh_row[SQ_PR_MTU_LSB+:VDL_MTU_W];
  assign refresh_psn = refresh_row[SQ_PR_PSN_LSB+:VDL_PSN_W];
  assign refresh_msn = refresh_row[SQ_PR_MSN_LSB+:VDL_MSN_W];

  // Work in flight per epoch
  // Each op counts from its transmit op to its result, and each payload read from the result
  // to its last beat, which carries the epoch in its tag. Ops, results and beats can meet in
  // one cycle, so the three changes are summed.
  reg [FLIGHT_W-1:0] flight_0;
  reg [FLIGHT_W-1:0] flight_1;
  wire result_counted = rsp_valid_s1 && !rsp_stale_s1;
  wire [FLIGHT_W-1:0] result_reads = pl_push ?
      {{(FLIGHT_W - VDL_SEG_COUNT_W) {1'b0}}, row_segs} : {FLIGHT_W{1'b0}};
  wire [FLIGHT_W-1:0] op_up_0 = {{(FLIGHT_W - 1) {1'b0}}, op_counted && !op_epoch};
  wire [FLIGHT_W-1:0] op_up_1 = {{(FLIGHT_W - 1) {1'b0}}, op_counted && op_epoch};
  wire [FLIGHT_W-1:0] result_up_0 = result_counted && !rsp_epoch_s1 ? result_reads : {FLIGHT_W{1'b0}};
  wire [FLIGHT_W-1:0] result_up_1 = result_counted && rsp_epoch_s1 ? result_reads : {FLIGHT_W{1'b0}};
  wire [FLIGHT_W-1:0] result_down_0 = {{(FLIGHT_W - 1) {1'b0}}, result_counted && !rsp_epoch_s1};
  wire [FLIGHT_W-1:0] result_down_1 = {{(FLIGHT_W - 1) {1'b0}}, result_counted && rsp_epoch_s1};
  wire [FLIGHT_W-1:0] beat_down_0 = {
    {(FLIGHT_W - 1) {1'b0}}, pl_done_valid && !pl_done_tag[TAG_EPOCH]
  };
  wire [FLIGHT_W-1:0] beat_down_1 = {
    {(FLIGHT_W - 1) {1'b0}}, pl_done_valid && pl_done_tag[TAG_EPOCH]
  };

  // READ-response rows answered before the flip that are neither sent nor retracted
  reg rdresp_old;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_0   <= {FLIGHT_W{1'b0}};
      flight_1   <= {FLIGHT_W{1'b0}};
      rdresp_old <= 1'b0;
      old_busy   <= 1'b0;
    end else begin
      flight_0   <= flight_0 + op_up_0 + result_up_0 - result_down_0 - beat_down_0;
      flight_1   <= flight_1 + op_up_1 + result_up_1 - result_down_1 - beat_down_1;
      rdresp_old <= |(rdresp_vec & ~rdresp_fresh_vec);
      old_busy   <= rdresp_old || (mpt_epoch ? flight_0 : flight_1) != {FLIGHT_W{1'b0}};
    end
  end

  // Grants in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_vec <= {VDL_NUM_QP{1'b0}};
    end else begin
      if (rsp_valid_s1) busy_vec[rsp_qpn_s1] <= 1'b0;
      if (grant_valid) busy_vec[grant_qpn] <= 1'b1;
    end
  end

  // Results owed to the state loop
  // A new-packet result keeps its QP busy until the state loop has applied its issued event.
  // Otherwise an event of an errored QP that passes the loop in between finds it idle, and the
  // flush walk steps over the message whose packet was just sent.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_vec <= {VDL_NUM_QP{1'b0}};
    end else begin
      if (applied_valid) owed_vec[applied_qpn] <= 1'b0;
      if (rsp_valid_s1 && rsp_new) owed_vec[rsp_qpn_s1] <= 1'b1;
    end
  end

endmodule
