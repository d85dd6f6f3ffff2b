// Packet preparation: segmentation and local translation of the next packet of a QP.
// A request names the WQE (in the store, or the re-read copy for a retransmission) and the byte
// offset of the packet, and a stale resend brings its whole row instead. We derive opcode, flags
// and lengths, then ask for the translation of the payload range and park the packet fields
// under the translation tag until the answer comes. The finished row goes to the
// prepared-packet table and the QP is reported as prepared.
module vdl_sq_prep (
    clk,
    rst_n,
    pd_valid,
    pd_qpn,
    pd_value,
    class_valid,
    class_qpn,
    class_value,
    setup_valid,
    setup_qpn,
    restart_valid,
    restart_qpn,
    store_wr_en,
    store_wr_addr,
    store_wr_data,
    retx_wr_en,
    retx_wr_addr,
    retx_wr_data,
    new_valid,
    new_qpn,
    new_index,
    new_offset,
    new_mtu,
    new_flush,
    new_slot,
    new_ahead,
    new_room,
    retx_valid,
    retx_ready,
    retx_qpn,
    retx_index,
    retx_offset,
    retx_mtu,
    retx_psn,
    retx_msn,
    retx_refresh,
    retx_row,
    mpt_epoch,
    sq_mpt_req_valid,
    sq_mpt_req_key,
    sq_mpt_req_pd,
    sq_mpt_req_va,
    sq_mpt_req_len,
    sq_mpt_req_access,
    sq_mpt_req_tag,
    sq_mpt_req_qpn,
    mpt_sq_req_ready,
    mpt_sq_rsp_valid,
    mpt_sq_rsp_tag,
    mpt_sq_rsp_ok,
    mpt_sq_rsp_pa0,
    mpt_sq_rsp_len0,
    mpt_sq_rsp_pa1,
    row_wr_en,
    row_wr_addr,
    row_wr_data,
    row_wr_epoch,
    done_valid,
    done_ready,
    done_retx,
    done_refresh,
    done_qpn,
    done_ok,
    done_slot,
    done_past,
    done_stale,
    retx_head_vec,
    retx_tail_vec,
    err_valid,
    err_ready,
    err_qpn,
    err_resend,
    err_psn,
    entry_valid,
    entry_qpn,
    entry_data,
    entry_room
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
  localparam REQ_W = 3 + VDL_QPN_W + IDX_W + VDL_LEN_W + VDL_MTU_W;
  localparam NUM_TAG = 16;
  localparam TAG_IDX_W = 4;
  localparam SAVED_W = 4 + VDL_QPN_W + SQ_PR_SAVED_W;
  localparam DONE_W = 5 + VDL_QPN_W;
  localparam [VDL_COUNT_W-1:0] READ_COUNT_MAX = 5'd16;

  input wire clk;
  input wire rst_n;

  // Protection domain and class tables
  input wire pd_valid;
  input wire [VDL_QPN_W-1:0] pd_qpn;
  input wire [VDL_PD_W-1:0] pd_value;
  input wire class_valid;
  input wire [VDL_QPN_W-1:0] class_qpn;
  input wire [VDL_CLASS_W-1:0] class_value;

  // SQ set-ups. New packets of the QP asked for before one are stale: they write no row and
  // report no failure, and their done entries are marked for the state loop to drop.
  input wire setup_valid;
  input wire [VDL_QPN_W-1:0] setup_qpn;

  // QP table writes of a move to RESET, which end the QP's queued failures two cycles before
  // its set-up pass
  input wire restart_valid;
  input wire [VDL_QPN_W-1:0] restart_qpn;

  // WQE store and re-read buffer writes
  input wire store_wr_en;
  input wire [VDL_QPN_W+1:0] store_wr_addr;
  input wire [SQ_WQE_W-1:0] store_wr_data;
  input wire retx_wr_en;
  input wire [VDL_QPN_W-1:0] retx_wr_addr;
  input wire [SQ_WQE_W-1:0] retx_wr_data;

  // New packets
  input wire new_valid;
  input wire [VDL_QPN_W-1:0] new_qpn;
  input wire [IDX_W-1:0] new_index;
  input wire [VDL_LEN_W-1:0] new_offset;
  input wire [VDL_MTU_W-1:0] new_mtu;
  input wire new_flush;
  input wire new_slot;
  input wire new_ahead;
  output wire new_room;

  // Retransmitted packets
  input wire retx_valid;
  output wire retx_ready;
  input wire [VDL_QPN_W-1:0] retx_qpn;
  input wire [IDX_W-1:0] retx_index;
  input wire [VDL_LEN_W-1:0] retx_offset;
  input wire [VDL_MTU_W-1:0] retx_mtu;
  input wire [VDL_PSN_W-1:0] retx_psn;
  input wire [VDL_MSN_W-1:0] retx_msn;
  // A retransmission whose translation went stale before its grant, prepared again from its row
  input wire retx_refresh;
  input wire [SQ_PR_SAVED_W-1:0] retx_row;

  // Translation
  output reg sq_mpt_req_valid;
  output reg [VDL_KEY_W-1:0] sq_mpt_req_key;
  output reg [VDL_PD_W-1:0] sq_mpt_req_pd;
  output reg [VDL_ADDR_W-1:0] sq_mpt_req_va;
  output reg [VDL_DMA_LEN_W-1:0] sq_mpt_req_len;
  output reg [VDL_ACCESS_W-1:0] sq_mpt_req_access;
  output reg [VDL_TAG_W-1:0] sq_mpt_req_tag;
  output reg [VDL_QPN_W-1:0] sq_mpt_req_qpn;
  input wire mpt_sq_req_ready;
  input wire mpt_sq_rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only tags below 16 are issued
  input wire [VDL_TAG_W-1:0] mpt_sq_rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire mpt_sq_rsp_ok;
  input wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa0;
  input wire [VDL_DMA_LEN_W-1:0] mpt_sq_rsp_len0;
  input wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa1;
  input wire mpt_epoch;

  // Prepared-packet table writes
  output reg row_wr_en;
  output reg [VDL_QPN_W+1:0] row_wr_addr;
  output reg [SQ_PR_W-1:0] row_wr_data;
  output reg row_wr_epoch;

  // Prepared QPs
  output wire done_valid;
  input wire done_ready;
  output wire done_retx;
  output wire done_refresh;
  output wire [VDL_QPN_W-1:0] done_qpn;
  output wire done_ok;
  output wire done_slot;
  output wire done_past;
  output wire done_stale;

  // Retransmission rows in use
  input wire [VDL_NUM_QP-1:0] retx_head_vec;
  input wire [VDL_NUM_QP-1:0] retx_tail_vec;

  // Protection failures
  output wire err_valid;
  input wire err_ready;
  output wire [VDL_QPN_W-1:0] err_qpn;
  output wire err_resend;
  output wire [VDL_PSN_W-1:0] err_psn;

  // Flush entries for the message table
  output reg entry_valid;
  output reg [VDL_QPN_W-1:0] entry_qpn;
  output reg [SQ_MT_W-1:0] entry_data;
  input wire entry_room;

  // Request queue
  wire new_out_valid;
  wire new_out_ready;
  wire [REQ_W-1:0] new_out_data;
  wire [3:0] new_fill;
  wire new_in_ready;

  vdl_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_new_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (new_valid),
      .in_ready (new_in_ready),
      .in_data  ({new_ahead, new_slot, new_flush, new_qpn, new_index, new_offset, new_mtu}),
      .out_valid(new_out_valid),
      .out_ready(new_out_ready),
      .out_data (new_out_data),
      .count    (new_fill)
  );

  assign new_room = new_in_ready && new_fill <= 4'd4;

  wire new_stale;
  /* verilator lint_off UNUSEDSIGNAL */  // requests and done entries use the marks of this cycle
  wire new_marked;
  wire done_marked;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_sq_marks #(
      .DEPTH (8),
      .ADDR_W(3)
  ) u_new_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push(new_valid),
      .push_qpn(new_qpn),
      .push_stale(1'b0),
      .push_exempt(1'b0),
      .pop(new_out_ready),
      .mark_valid(setup_valid),
      .mark_qpn(setup_qpn),
      .head_stale(new_stale),
      .head_marked(new_marked)
  );

  // Stage control
  reg  valid_s1;
  reg  valid_s2;
  wire advance_s2;
  wire free_s2 = !valid_s2 || advance_s2;
  wire advance_s1 = valid_s1 && free_s2;
  wire free_s1 = !valid_s1 || advance_s1;
  wire pick = free_s1 && (retx_valid || new_out_valid);

  assign retx_ready = pick && retx_valid;
  assign new_out_ready = pick && !retx_valid;

  wire [VDL_QPN_W-1:0] pick_qpn = retx_valid ? retx_qpn : new_out_data[REQ_W-4-:VDL_QPN_W];
  wire [IDX_W-1:0] pick_index = retx_valid ? retx_index : new_out_data[VDL_LEN_W+VDL_MTU_W+:IDX_W];

  // Tables
  wire [SQ_WQE_W-1:0] store_rd_data;
  wire [SQ_WQE_W-1:0] reread_rd_data;
  wire [VDL_PD_W-1:0] pd_rd_data;
  wire [VDL_CLASS_W-1:0] class_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (SQ_WQE_W),
      .DEPTH (VDL_NUM_QP * 4),
      .ADDR_W(VDL_QPN_W + 2)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_en  (pick),
      .rd_addr({pick_qpn, pick_index[1:0]}),
      .rd_data(store_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (SQ_WQE_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_reread (
      .clk    (clk),
      .wr_en  (retx_wr_en),
      .wr_addr(retx_wr_addr),
      .wr_data(retx_wr_data),
      .rd_en  (pick),
      .rd_addr(pick_qpn),
      .rd_data(reread_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_PD_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_pd (
      .clk    (clk),
      .wr_en  (pd_valid),
      .wr_addr(pd_qpn),
      .wr_data(pd_value),
      .rd_en  (pick),
      .rd_addr(pick_qpn),
      .rd_data(pd_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_CLASS_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_class (
      .clk    (clk),
      .wr_en  (class_valid),
      .wr_addr(class_qpn),
      .wr_data(class_value),
      .rd_en  (pick),
      .rd_addr(pick_qpn),
      .rd_data(class_rd_data)
  );

  // Request held while the tables are read
  reg retx_s1;
  reg stale_s1;
  reg refresh_s1;
  reg flush_s1;
  reg slot_s1;
  reg ahead_s1;
  reg [VDL_QPN_W-1:0] qpn_s1;
  reg [IDX_W-1:0] index_s1;
  reg [VDL_LEN_W-1:0] offset_s1;
  reg [VDL_MTU_W-1:0] mtu_s1;
  reg [VDL_PSN_W-1:0] psn_s1;
  reg [VDL_MSN_W-1:0] msn_s1;
  reg [SQ_PR_SAVED_W-1:0] row_s1;
  wire hit_s1 = setup_valid && !retx_s1 && qpn_s1 == setup_qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      retx_s1 <= 1'b0;
      stale_s1 <= 1'b0;
      refresh_s1 <= 1'b0;
      flush_s1 <= 1'b0;
      slot_s1 <= 1'b0;
      ahead_s1 <= 1'b0;
      qpn_s1 <= {VDL_QPN_W{1'b0}};
      index_s1 <= {IDX_W{1'b0}};
      offset_s1 <= {VDL_LEN_W{1'b0}};
      mtu_s1 <= {VDL_MTU_W{1'b0}};
      psn_s1 <= {VDL_PSN_W{1'b0}};
      msn_s1 <= {VDL_MSN_W{1'b0}};
      row_s1 <= {SQ_PR_SAVED_W{1'b0}};
    end else begin
      if (pick) begin
        valid_s1 <= 1'b1;
        retx_s1 <= retx_valid;
        stale_s1 <= !retx_valid && new_stale;
        refresh_s1 <= retx_valid && retx_refresh;
        flush_s1 <= !retx_valid && new_out_data[REQ_W-3];
        slot_s1 <= !retx_valid && new_out_data[REQ_W-2];
        ahead_s1 <= !retx_valid && new_out_data[REQ_W-1];
        qpn_s1 <= pick_qpn;
        index_s1 <= pick_index;
        offset_s1 <= retx_valid ? retx_offset : new_out_data[VDL_MTU_W+:VDL_LEN_W];
        mtu_s1 <= retx_valid ? retx_mtu : new_out_data[VDL_MTU_W-1:0];
        psn_s1 <= retx_valid ? retx_psn : {VDL_PSN_W{1'b0}};
        msn_s1 <= retx_valid ? retx_msn : {VDL_MSN_W{1'b0}};
        row_s1 <= retx_row;
      end else begin
        if (advance_s1) valid_s1 <= 1'b0;
        if (hit_s1) stale_s1 <= 1'b1;
      end
    end
  end

  // WQE fields
  /* verilator lint_off UNUSEDSIGNAL */  // WQE flags and reserved bytes are not used
  wire [SQ_WQE_W-1:0] wqe = retx_s1 ? reread_rd_data : store_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_WOP_W-1:0] wop = wqe[8*VDL_WQE_OPCODE+:VDL_WOP_W];
  wire [VDL_LEN_W-1:0] length = wqe[8*VDL_WQE_LENGTH+:VDL_LEN_W];
  wire [VDL_ADDR_W-1:0] laddr = wqe[8*VDL_WQE_LADDR+:VDL_ADDR_W];
  wire [VDL_KEY_W-1:0] lkey = wqe[8*VDL_WQE_LKEY+:VDL_KEY_W];
  wire [VDL_IMM_W-1:0] imm = wqe[8*VDL_WQE_IMM+:VDL_IMM_W];
  wire [VDL_ADDR_W-1:0] raddr = wqe[8*VDL_WQE_RADDR+:VDL_ADDR_W];
  wire [VDL_KEY_W-1:0] rkey = wqe[8*VDL_WQE_RKEY+:VDL_KEY_W];

  // Segmentation
  // MTU is 256 << code, so every division by it is a shift and every remainder a mask.
  wire [3:0] mtu_shift = 4'd8 + {1'b0, mtu_s1};
  wire [VDL_LEN_W-1:0] mtu_bytes = {{(VDL_LEN_W - 1) {1'b0}}, 1'b1} << mtu_shift;
  wire [VDL_LEN_W-1:0] mtu_mask = mtu_bytes - 1'b1;
  wire [VDL_LEN_W-1:0] remaining = length - offset_s1;
  wire [VDL_LEN_W-1:0] whole_packets = length >> mtu_shift;
  wire [VDL_LEN_W-1:0] message_packets = whole_packets +
      {{(VDL_LEN_W - 1) {1'b0}}, (length & mtu_mask) != {VDL_LEN_W{1'b0}}};
  wire [VDL_LEN_W-1:0] left_packets = message_packets - (offset_s1 >> mtu_shift);
  wire is_read = wop == VDL_WOP_READ;
  wire is_send = wop == VDL_WOP_SEND;
  wire is_imm = wop == VDL_WOP_WRITE_IMM;
  wire start = offset_s1 == {VDL_LEN_W{1'b0}};
  wire fits = remaining <= mtu_bytes;
  // A retransmitted READ request asks for the one response of its PSN.
  wire read_fits = retx_s1 ? left_packets <= {{(VDL_LEN_W - 1) {1'b0}}, 1'b1} :
      left_packets <= {{(VDL_LEN_W - VDL_COUNT_W) {1'b0}}, READ_COUNT_MAX};
  wire last = is_read ? read_fits : fits;
  // A packet asked for ahead of the head exists only inside a message that is not a READ.
  wire past = ahead_s1 && (is_read || offset_s1 >= length);
  wire [VDL_COUNT_W-1:0] read_count = retx_s1 ? 5'd1 : read_fits ?
      (left_packets == {VDL_LEN_W{1'b0}} ? 5'd1 : left_packets[VDL_COUNT_W-1:0]) : READ_COUNT_MAX;
  wire [VDL_DMA_LEN_W-1:0] pay_len = is_read ? {VDL_DMA_LEN_W{1'b0}} :
      fits ? remaining[VDL_DMA_LEN_W-1:0] : mtu_bytes[VDL_DMA_LEN_W-1:0];
  wire [VDL_LEN_W-1:0] read_span = {{(VDL_LEN_W - VDL_COUNT_W) {1'b0}}, read_count} << mtu_shift;
  wire [VDL_LEN_W-1:0] request_len = read_fits ? remaining : read_span;
  wire [SQ_PR_NPKTS_W-1:0] npkts = message_packets == {VDL_LEN_W{1'b0}} ?
      {{(SQ_PR_NPKTS_W - 1) {1'b0}}, 1'b1} : message_packets[SQ_PR_NPKTS_W-1:0];
  reg [VDL_OPC_W-1:0] opcode;

  always @(*) begin
    case (wop)
      VDL_WOP_SEND:
      opcode = start ? (last ? VDL_OPC_SEND_ONLY : VDL_OPC_SEND_FIRST) :
          (last ? VDL_OPC_SEND_LAST : VDL_OPC_SEND_MIDDLE);
      VDL_WOP_WRITE:
      opcode = start ? (last ? VDL_OPC_WRITE_ONLY : VDL_OPC_WRITE_FIRST) :
          (last ? VDL_OPC_WRITE_LAST : VDL_OPC_WRITE_MIDDLE);
      VDL_WOP_WRITE_IMM:
      opcode = start ? (last ? VDL_OPC_WRITE_ONLY_IMM : VDL_OPC_WRITE_FIRST) :
          (last ? VDL_OPC_WRITE_LAST_IMM : VDL_OPC_WRITE_MIDDLE);
      default: opcode = VDL_OPC_READ_REQ;
    endcase
  end

  reg [VDL_FLAGS_W-1:0] flags;

  always @(*) begin
    flags = {VDL_FLAGS_W{1'b0}};
    flags[VDL_FLAG_ACK_REQ] = last;
    flags[VDL_FLAG_RETX] = retx_s1;
  end

  // Saved row
  reg [SQ_PR_SAVED_W-1:0] saved;

  always @(*) begin
    saved = {SQ_PR_SAVED_W{1'b0}};
    saved[SQ_PR_OPCODE_LSB+:VDL_OPC_W] = opcode;
    saved[SQ_PR_FLAGS_LSB+:VDL_FLAGS_W] = flags;
    saved[SQ_PR_WOP_LSB+:VDL_WOP_W] = wop;
    saved[SQ_PR_SR] = is_send || is_imm;
    saved[SQ_PR_READ] = is_read;
    saved[SQ_PR_START] = start;
    saved[SQ_PR_LAST] = last;
    saved[SQ_PR_COUNT_LSB+:VDL_COUNT_W] = is_read ? read_count : 5'd1;
    saved[SQ_PR_INDEX_LSB+:IDX_W] = index_s1;
    saved[SQ_PR_OFFSET_LSB+:VDL_LEN_W] = offset_s1;
    saved[SQ_PR_MSG_LEN_LSB+:VDL_LEN_W] = length;
    saved[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W] = pay_len;
    saved[SQ_PR_NPKTS_LSB+:SQ_PR_NPKTS_W] = npkts;
    saved[SQ_PR_RADDR_LSB+:VDL_ADDR_W] = is_read ?
        raddr + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, offset_s1} : raddr;
    saved[SQ_PR_RKEY_LSB+:VDL_KEY_W] = rkey;
    saved[SQ_PR_IMM_LSB+:VDL_IMM_W] = is_imm && last ? imm : {VDL_IMM_W{1'b0}};
    saved[SQ_PR_SINK_LSB+:VDL_ADDR_W] = is_read || retx_s1 ? laddr : {VDL_ADDR_W{1'b0}};
    saved[SQ_PR_SINK_KEY_LSB+:VDL_KEY_W] = is_read || retx_s1 ? lkey : {VDL_KEY_W{1'b0}};
    saved[SQ_PR_CLASS_LSB+:VDL_CLASS_W] = class_rd_data;
    saved[SQ_PR_PSN_LSB+:VDL_PSN_W] = psn_s1;
    saved[SQ_PR_MSN_LSB+:VDL_MSN_W] = msn_s1;
    saved[SQ_PR_REQ_LEN_LSB+:VDL_LEN_W] = is_read ? request_len : {VDL_LEN_W{1'b0}};
    saved[SQ_PR_MTU_LSB+:VDL_MTU_W] = mtu_s1;
  end

  // A resend keeps its local address and key in the sink fields of its row. A stale one is
  // translated again from that row, never from the re-read buffer, which by then may hold the
  // WQE of a later message of the QP.
  wire [SQ_PR_SAVED_W-1:0] saved_s1 = refresh_s1 ? row_s1 : saved;
  wire [VDL_ADDR_W-1:0] source_s1 = refresh_s1 ? row_s1[SQ_PR_SINK_LSB+:VDL_ADDR_W] : laddr;
  wire [VDL_KEY_W-1:0] source_key_s1 = refresh_s1 ? row_s1[SQ_PR_SINK_KEY_LSB+:VDL_KEY_W] : lkey;

  // Translation stage
  reg [SAVED_W-1:0] saved_s2;
  reg stale_s2;
  reg flush_s2;
  reg past_s2;
  wire hit_s2;
  reg [VDL_ADDR_W-1:0] laddr_s2;
  reg [VDL_KEY_W-1:0] lkey_s2;
  reg [VDL_PD_W-1:0] pd_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      saved_s2 <= {SAVED_W{1'b0}};
      stale_s2 <= 1'b0;
      flush_s2 <= 1'b0;
      past_s2 <= 1'b0;
      laddr_s2 <= {VDL_ADDR_W{1'b0}};
      lkey_s2  <= {VDL_KEY_W{1'b0}};
      pd_s2    <= {VDL_PD_W{1'b0}};
    end else begin
      if (advance_s1) begin
        valid_s2 <= 1'b1;
        saved_s2 <= {retx_s1, refresh_s1, slot_s1, ahead_s1, qpn_s1, saved_s1};
        stale_s2 <= stale_s1 || hit_s1;
        flush_s2 <= flush_s1;
        past_s2 <= past;
        laddr_s2 <= source_s1;
        lkey_s2  <= source_key_s1;
        pd_s2    <= pd_rd_data;
      end else begin
        if (advance_s2) valid_s2 <= 1'b0;
        if (hit_s2) stale_s2 <= 1'b1;
      end
    end
  end

  wire retx_s2 = saved_s2[SAVED_W-1];
  wire refresh_s2 = saved_s2[SAVED_W-2];
  wire slot_s2 = saved_s2[SAVED_W-3];
  wire [VDL_QPN_W-1:0] qpn_s2 = saved_s2[SQ_PR_SAVED_W+:VDL_QPN_W];
  wire [VDL_DMA_LEN_W-1:0] pay_len_s2 = saved_s2[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  wire [VDL_LEN_W-1:0] offset_s2 = saved_s2[SQ_PR_OFFSET_LSB+:VDL_LEN_W];
  wire needs_xlate = pay_len_s2 != {VDL_DMA_LEN_W{1'b0}} && !past_s2;
  assign hit_s2 = setup_valid && !retx_s2 && qpn_s2 == setup_qpn;
  wire dead_s2 = stale_s2 || hit_s2;

  // Tags
  reg [NUM_TAG-1:0] tag_busy;
  wire tag_found;
  wire [TAG_IDX_W-1:0] tag_free;

  vdl_pri_enc #(
      .N    (NUM_TAG),
      .IDX_W(TAG_IDX_W)
  ) u_tag_enc (
      .vec  (~tag_busy),
      .found(tag_found),
      .index(tag_free)
  );

  // Responses write the row table first, so a packet without payload waits for a quiet cycle.
  reg  rsp_valid_s1;
  wire mpt_free = !sq_mpt_req_valid || mpt_sq_req_ready;
  wire done_room;
  wire xlate_go = valid_s2 && !flush_s2 && needs_xlate && tag_found && mpt_free;
  wire direct_go = valid_s2 && !flush_s2 && !needs_xlate && !rsp_valid_s1 && done_room;
  wire flush_go = valid_s2 && flush_s2 && !rsp_valid_s1 && done_room && entry_room;

  assign advance_s2 = xlate_go || direct_go || flush_go;

  // Flush entries
  // The entry is marked as a flush, so the completion side never reports it OK.
  wire [SQ_MT_W-1:0] flush_entry = {
    1'b1,
    {VDL_MSN_W{1'b0}},
    saved_s2[SQ_PR_MSG_LEN_LSB+:VDL_LEN_W],
    saved_s2[SQ_PR_WOP_LSB+:VDL_WOP_W],
    {(2 * VDL_PSN_W) {1'b0}},
    saved_s2[SQ_PR_INDEX_LSB+:IDX_W],
    1'b1
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      entry_qpn <= {VDL_QPN_W{1'b0}};
      entry_data <= {SQ_MT_W{1'b0}};
    end else begin
      entry_valid <= flush_go && !dead_s2;
      entry_qpn <= qpn_s2;
      entry_data <= flush_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_mpt_req_valid <= 1'b0;
      sq_mpt_req_key <= {VDL_KEY_W{1'b0}};
      sq_mpt_req_pd <= {VDL_PD_W{1'b0}};
      sq_mpt_req_va <= {VDL_ADDR_W{1'b0}};
      sq_mpt_req_len <= {VDL_DMA_LEN_W{1'b0}};
      sq_mpt_req_access <= {VDL_ACCESS_W{1'b0}};
      sq_mpt_req_tag <= {VDL_TAG_W{1'b0}};
      sq_mpt_req_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      if (xlate_go) begin
        sq_mpt_req_valid <= 1'b1;
        sq_mpt_req_key <= lkey_s2;
        sq_mpt_req_pd <= pd_s2;
        sq_mpt_req_va <= laddr_s2 + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, offset_s2};
        sq_mpt_req_len <= pay_len_s2;
        sq_mpt_req_access <= 4'd1 << VDL_RIGHT_LOCAL_READ;
        sq_mpt_req_tag <= {{(VDL_TAG_W - TAG_IDX_W) {1'b0}}, tag_free};
        sq_mpt_req_qpn <= qpn_s2;
      end else if (mpt_sq_req_ready) begin
        sq_mpt_req_valid <= 1'b0;
      end
    end
  end

  // Rows waiting for their translation
  wire [SAVED_W-1:0] parked_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (SAVED_W),
      .DEPTH (NUM_TAG),
      .ADDR_W(TAG_IDX_W)
  ) u_parked (
      .clk    (clk),
      .wr_en  (xlate_go),
      .wr_addr(tag_free),
      .wr_data(saved_s2),
      .rd_en  (mpt_sq_rsp_valid),
      .rd_addr(mpt_sq_rsp_tag[TAG_IDX_W-1:0]),
      .rd_data(parked_rd_data)
  );

  // Responses
  reg [TAG_IDX_W-1:0] rsp_tag_s1;
  reg rsp_ok_s1;
  reg [VDL_ADDR_W-1:0] rsp_pa0_s1;
  reg [VDL_DMA_LEN_W-1:0] rsp_len0_s1;
  reg [VDL_ADDR_W-1:0] rsp_pa1_s1;
  reg rsp_epoch_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= 1'b0;
      rsp_tag_s1 <= {TAG_IDX_W{1'b0}};
      rsp_ok_s1 <= 1'b0;
      rsp_pa0_s1 <= {VDL_ADDR_W{1'b0}};
      rsp_len0_s1 <= {VDL_DMA_LEN_W{1'b0}};
      rsp_pa1_s1 <= {VDL_ADDR_W{1'b0}};
      rsp_epoch_s1 <= 1'b0;
    end else begin
      rsp_valid_s1 <= mpt_sq_rsp_valid;
      rsp_tag_s1 <= mpt_sq_rsp_tag[TAG_IDX_W-1:0];
      rsp_ok_s1 <= mpt_sq_rsp_ok;
      rsp_pa0_s1 <= mpt_sq_rsp_pa0;
      rsp_len0_s1 <= mpt_sq_rsp_len0;
      rsp_pa1_s1 <= mpt_sq_rsp_pa1;
      rsp_epoch_s1 <= mpt_epoch;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy <= {NUM_TAG{1'b0}};
    end else begin
      if (rsp_valid_s1) tag_busy[rsp_tag_s1] <= 1'b0;
      if (xlate_go) tag_busy[tag_free] <= 1'b1;
    end
  end

  // Stale marks of the translations in flight
  reg [NUM_TAG-1:0] tag_stale;
  reg [NUM_TAG-1:0] tag_retx;
  reg [VDL_QPN_W-1:0] tag_qpn[0:NUM_TAG-1];
  reg [NUM_TAG-1:0] tag_hit;
  integer tag;

  always @(*) begin
    for (tag = 0; tag < NUM_TAG; tag = tag + 1) begin
      tag_hit[tag] = setup_valid && !tag_retx[tag] && tag_qpn[tag] == setup_qpn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_stale <= {NUM_TAG{1'b0}};
      tag_retx  <= {NUM_TAG{1'b0}};
    end else begin
      tag_stale <= tag_stale | tag_hit;
      if (xlate_go) begin
        tag_stale[tag_free] <= dead_s2;
        tag_retx[tag_free]  <= retx_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (xlate_go) tag_qpn[tag_free] <= qpn_s2;
  end

  // The row write uses the marks registered with the answer, without a set-up in its own
  // cycle, to keep the compare off the write enables. Such a row is never offered, and the new
  // ring writes its own row before it offers one.
  reg rsp_marked_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_marked_s1 <= 1'b0;
    end else begin
      rsp_marked_s1 <= tag_stale[mpt_sq_rsp_tag[TAG_IDX_W-1:0]] ||
          tag_hit[mpt_sq_rsp_tag[TAG_IDX_W-1:0]];
    end
  end

  wire rsp_stale = rsp_marked_s1 || tag_hit[rsp_tag_s1];

  // Segments of the translated range
  wire [VDL_DMA_LEN_W-1:0] parked_pay_len = parked_rd_data[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  wire parked_ahead_failed = !rsp_ok_s1 && parked_rd_data[SAVED_W-4];
  wire one_segment = rsp_len0_s1 >= parked_pay_len;
  wire [VDL_SEG_COUNT_W-1:0] segments = one_segment ? 2'd1 : 2'd2;
  wire [VDL_DMA_LEN_W-1:0] seg0_len = one_segment ? parked_pay_len : rsp_len0_s1;

  // A resend goes to the free retransmission row of its QP, and a stale one prepared again goes
  // back to the head row it came from.
  wire [VDL_QPN_W-1:0] row_qpn = rsp_valid_s1 ? parked_rd_data[SQ_PR_SAVED_W+:VDL_QPN_W] : qpn_s2;
  wire row_refresh = rsp_valid_s1 ? parked_rd_data[SAVED_W-2] : refresh_s2;
  wire row_retx_slot = row_refresh ? retx_head_vec[row_qpn] : retx_tail_vec[row_qpn];

  always @(*) begin
    row_wr_en = 1'b0;
    row_wr_addr = {retx_s2, retx_s2 ? row_retx_slot : slot_s2, qpn_s2};
    row_wr_data = {{(SQ_PR_W - SQ_PR_SAVED_W) {1'b0}}, saved_s2[SQ_PR_SAVED_W-1:0]};
    row_wr_epoch = mpt_epoch;
    if (rsp_valid_s1) begin
      row_wr_epoch = rsp_epoch_s1;
      row_wr_en = rsp_ok_s1 && !rsp_marked_s1;
      row_wr_addr = {parked_rd_data[SAVED_W-1],
                     parked_rd_data[SAVED_W-1] ? row_retx_slot : parked_rd_data[SAVED_W-3], row_qpn};
      row_wr_data = {rsp_pa1_s1, rsp_pa0_s1, seg0_len, segments, parked_rd_data[SQ_PR_SAVED_W-1:0]};
    end else if (direct_go) begin
      row_wr_en = !past_s2 && !stale_s2;
    end
  end

  // Done queue
  // Its depth covers every tag plus the direct rows admitted while it had room, so responses,
  // which cannot wait, always find a place.
  /* verilator lint_off UNUSEDSIGNAL */  // sized for every tag, see above
  wire done_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] done_fill;
  reg done_push;
  reg [DONE_W-1:0] done_push_data;
  wire [DONE_W-1:0] done_out_data;

  always @(*) begin
    done_push = rsp_valid_s1 || direct_go || flush_go;
    done_push_data = rsp_valid_s1 ?
        {parked_ahead_failed, parked_rd_data[SAVED_W-1-:3], parked_rd_data[SQ_PR_SAVED_W+:VDL_QPN_W],
         rsp_ok_s1} :
        {past_s2 && direct_go, retx_s2, refresh_s2, slot_s2, qpn_s2, 1'b1};
  end

  assign done_room = done_fill < 6'd16;

  vdl_fifo #(
      .WIDTH (DONE_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_in_ready),
      .in_data  (done_push_data),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done_out_data),
      .count    (done_fill)
  );

  assign done_past = done_out_data[DONE_W-1];
  assign done_retx = done_out_data[DONE_W-2];
  assign done_refresh = done_out_data[DONE_W-3];
  assign done_slot = done_out_data[DONE_W-4];
  assign done_qpn = done_out_data[1+:VDL_QPN_W];
  assign done_ok = done_out_data[0];

  vdl_sq_marks #(
      .DEPTH (32),
      .ADDR_W(5)
  ) u_done_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push(done_push),
      .push_qpn(done_push_data[1+:VDL_QPN_W]),
      .push_stale(rsp_valid_s1 ? rsp_stale : dead_s2),
      .push_exempt(done_push_data[DONE_W-2]),
      .pop(done_valid && done_ready),
      .mark_valid(setup_valid),
      .mark_qpn(setup_qpn),
      .head_stale(done_stale),
      .head_marked(done_marked)
  );

  // Protection failures
  // A failure of a packet asked for ahead is not reported, because the head before it must
  // still leave. It goes back as past the end, so the state loop translates it again once it
  // is the head, and that failure is reported. A resend's first failure carries its PSN, and
  // the context drops it once UNA has passed that PSN, since an ACK has cancelled the resend.
  // A refresh keeps its row taken, so its failure is always reported and the error frees it.
  // A failure queued when its QP is restarted or set up belongs to the old ring and is dropped
  // at the head. The table write marks it at once, so none leaves after the command completes,
  // and the set-up pass marks those pushed in the two cycles before it.
  wire [VDL_QPN_W+VDL_PSN_W:0] err_out_data;
  wire err_in_valid = rsp_valid_s1 && !rsp_ok_s1 && !parked_rd_data[SAVED_W-4] && !rsp_stale;
  wire err_head_valid;
  wire err_head_stale;
  wire err_pop = err_head_valid && (err_ready || err_head_stale);

  wire err_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // one entry per tag at most
  wire [4:0] err_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (VDL_QPN_W + VDL_PSN_W + 1),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_in_valid),
      .in_ready (err_in_ready),
      .in_data  ({
        parked_rd_data[SAVED_W-1] && !parked_rd_data[SAVED_W-2],
        parked_rd_data[SQ_PR_PSN_LSB+:VDL_PSN_W],
        parked_rd_data[SQ_PR_SAVED_W+:VDL_QPN_W]
      }),
      .out_valid(err_head_valid),
      .out_ready(err_ready || err_head_stale),
      .out_data (err_out_data),
      .count    (err_fill)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the head is dropped in the cycle of its mark
  wire err_head_marked;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_sq_marks #(
      .DEPTH (16),
      .ADDR_W(4),
      .MARKS (2)
  ) u_err_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push(err_in_valid && err_in_ready),
      .push_qpn(parked_rd_data[SQ_PR_SAVED_W+:VDL_QPN_W]),
      .push_stale(1'b0),
      .push_exempt(1'b0),
      .pop(err_pop),
      .mark_valid({restart_valid, setup_valid}),
      .mark_qpn({restart_qpn, setup_qpn}),
      .head_stale(err_head_stale),
      .head_marked(err_head_marked)
  );

  assign err_valid = err_head_valid && !err_head_stale;
  assign {err_resend, err_psn, err_qpn} = err_out_data;

endmodule
