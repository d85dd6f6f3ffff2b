// Packet intake for vdl_rxo: slot allocation, QP lookup, target resolution and translation.
// Each packet takes one of 16 slots, whose index is the tag of its translation and context op.
// Translation responses come back in any order. A slot goes to its op once it is resolved and
// every earlier request of its QP has gone, so a miss holds up later requests of its own QP
// only. SEND packets first visit vdl_rxo_rwqe for their buffer. The slot table also goes to
// vdl_rxo_hold, which picks the next packet and keeps a QP that waits within its share.
module vdl_rxo_ingress (
    clk,
    rst_n,
    enable,
    restart_valid,
    restart_qpn,
    pkt_valid,
    pkt_qpn,
    pkt_opcode,
    pkt_flags,
    pkt_psn,
    pkt_msn,
    pkt_offset,
    pkt_msg_len,
    pkt_raddr,
    pkt_rkey,
    pkt_imm,
    pkt_ts,
    pkt_sink_addr,
    pkt_sink_key,
    pkt_pay_len,
    pkt_handle,
    pkt_drop,
    pkt_ready,
    lookup_valid,
    lookup_qpn,
    qpn_i1,
    pd_i1,
    mtu_i1,
    cq_i1,
    rq_base_i1,
    rq_log_i1,
    pi_i1,
    err_i1,
    rec_free,
    rec_spare,
    rec_qp_full_i1,
    head_ci_i1,
    rec_alloc,
    rec_qpn,
    rec_msn,
    rec_psn,
    rec_byte_len,
    rec_imm,
    rec_opcode,
    rec_cq,
    rec_wqe_index,
    rec_index,
    wqe_valid,
    wqe_slot,
    wqe_qpn,
    wqe_msn,
    wqe_addr,
    wqe_pd,
    wqe_offset,
    wqe_pay_len,
    wqe_ready,
    send_valid,
    send_slot,
    send_ok,
    send_key,
    send_pd,
    send_va,
    send_len,
    send_ready,
    mpt_req_valid,
    mpt_req_key,
    mpt_req_pd,
    mpt_req_va,
    mpt_req_len,
    mpt_req_access,
    mpt_req_tag,
    mpt_req_qpn,
    mpt_req_ready,
    mpt_rsp_valid,
    mpt_rsp_tag,
    mpt_rsp_ok,
    mpt_rsp_status,
    mpt_rsp_pa0,
    mpt_rsp_len0,
    mpt_rsp_pa1,
    opq_valid,
    opq_slot,
    opq_ready,
    op_slot,
    op_fields,
    msn_rd_slot,
    msn_rd_data,
    place_rd_en,
    place_rd_slot,
    place_fields,
    seg_slot,
    seg_pa0,
    seg_len0,
    seg_pa1,
    seg_ok,
    slot_free_valid,
    slot_free,
    slot_busy,
    slot_wait,
    slot_long,
    slot_qpns,
    slot_chunks,
    slot_stale
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire enable;

  // QP reset or new RQ, which makes every packet of the QP in a slot stale
  input wire restart_valid;
  input wire [VDL_QPN_W-1:0] restart_qpn;

  // Received packets
  input wire pkt_valid;
  input wire [VDL_QPN_W-1:0] pkt_qpn;
  input wire [VDL_OPC_W-1:0] pkt_opcode;
  input wire [VDL_FLAGS_W-1:0] pkt_flags;
  input wire [VDL_PSN_W-1:0] pkt_psn;
  // Receive WQEs are named by the low 16 bits of the message number.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_MSN_W-1:0] pkt_msn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_LEN_W-1:0] pkt_offset;
  input wire [VDL_LEN_W-1:0] pkt_msg_len;
  input wire [VDL_ADDR_W-1:0] pkt_raddr;
  input wire [VDL_KEY_W-1:0] pkt_rkey;
  input wire [VDL_IMM_W-1:0] pkt_imm;
  input wire [VDL_TS_W-1:0] pkt_ts;
  input wire [VDL_ADDR_W-1:0] pkt_sink_addr;
  input wire [VDL_KEY_W-1:0] pkt_sink_key;
  input wire [VDL_DMA_LEN_W-1:0] pkt_pay_len;
  input wire [VDL_BUF_HANDLE_W-1:0] pkt_handle;
  input wire pkt_drop;
  output wire pkt_ready;

  // QP tables
  output wire lookup_valid;
  output wire [VDL_QPN_W-1:0] lookup_qpn;
  output wire [VDL_QPN_W-1:0] qpn_i1;
  input wire [VDL_PD_W-1:0] pd_i1;
  input wire [VDL_MTU_W-1:0] mtu_i1;
  input wire [VDL_CQ_W-1:0] cq_i1;
  input wire [VDL_ADDR_W-1:0] rq_base_i1;
  input wire [VDL_RING_LOG_W-1:0] rq_log_i1;
  input wire [VDL_WQE_IDX_W-1:0] pi_i1;
  input wire err_i1;

  // Completion records
  input wire rec_free;
  input wire rec_spare;
  input wire rec_qp_full_i1;
  input wire [VDL_WQE_IDX_W-1:0] head_ci_i1;
  output wire rec_alloc;
  output wire [VDL_QPN_W-1:0] rec_qpn;
  output wire [VDL_WQE_IDX_W-1:0] rec_msn;
  output wire [VDL_PSN_W-1:0] rec_psn;
  output wire [VDL_LEN_W-1:0] rec_byte_len;
  output wire [VDL_IMM_W-1:0] rec_imm;
  output wire [VDL_COP_W-1:0] rec_opcode;
  output wire [VDL_CQ_W-1:0] rec_cq;
  output wire [VDL_WQE_IDX_W-1:0] rec_wqe_index;
  input wire [RXO_REC_W-1:0] rec_index;

  // SEND packets to the receive WQE stage
  output wire wqe_valid;
  output wire [RXO_SLOT_W-1:0] wqe_slot;
  output wire [VDL_QPN_W-1:0] wqe_qpn;
  output wire [VDL_WQE_IDX_W-1:0] wqe_msn;
  output wire [VDL_ADDR_W-1:0] wqe_addr;
  output wire [VDL_PD_W-1:0] wqe_pd;
  output wire [VDL_LEN_W-1:0] wqe_offset;
  output wire [VDL_DMA_LEN_W-1:0] wqe_pay_len;
  input wire wqe_ready;

  // SEND packets back with their buffer
  input wire send_valid;
  input wire [RXO_SLOT_W-1:0] send_slot;
  input wire send_ok;
  input wire [VDL_KEY_W-1:0] send_key;
  input wire [VDL_PD_W-1:0] send_pd;
  input wire [VDL_ADDR_W-1:0] send_va;
  input wire [VDL_DMA_LEN_W-1:0] send_len;
  output wire send_ready;

  // Translation
  output reg mpt_req_valid;
  output reg [VDL_KEY_W-1:0] mpt_req_key;
  output reg [VDL_PD_W-1:0] mpt_req_pd;
  output reg [VDL_ADDR_W-1:0] mpt_req_va;
  output reg [VDL_DMA_LEN_W-1:0] mpt_req_len;
  output reg [VDL_ACCESS_W-1:0] mpt_req_access;
  output reg [VDL_TAG_W-1:0] mpt_req_tag;
  output reg [VDL_QPN_W-1:0] mpt_req_qpn;
  input wire mpt_req_ready;
  input wire mpt_rsp_valid;
  // Translation tags are slot indices, so the upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_TAG_W-1:0] mpt_rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire mpt_rsp_ok;
  input wire [VDL_ST_W-1:0] mpt_rsp_status;
  input wire [VDL_ADDR_W-1:0] mpt_rsp_pa0;
  input wire [VDL_DMA_LEN_W-1:0] mpt_rsp_len0;
  input wire [VDL_ADDR_W-1:0] mpt_rsp_pa1;

  // Op queue and slot contents
  output wire opq_valid;
  output wire [RXO_SLOT_W-1:0] opq_slot;
  input wire opq_ready;
  input wire [RXO_SLOT_W-1:0] op_slot;
  output wire [RXO_OPF_W-1:0] op_fields;
  input wire [RXO_SLOT_W-1:0] msn_rd_slot;
  output wire [VDL_WQE_IDX_W-1:0] msn_rd_data;
  input wire place_rd_en;
  input wire [RXO_SLOT_W-1:0] place_rd_slot;
  output wire [RXO_PLF_W-1:0] place_fields;
  input wire [RXO_SLOT_W-1:0] seg_slot;
  output wire [VDL_ADDR_W-1:0] seg_pa0;
  output wire [VDL_DMA_LEN_W-1:0] seg_len0;
  output wire [VDL_ADDR_W-1:0] seg_pa1;
  output wire seg_ok;
  input wire slot_free_valid;
  input wire [RXO_SLOT_W-1:0] slot_free;

  // Slot table for the hold stage
  output reg [RXO_NUM_SLOT-1:0] slot_busy;
  output wire [RXO_NUM_SLOT-1:0] slot_wait;
  output wire [RXO_NUM_SLOT-1:0] slot_long;
  output wire [RXO_NUM_SLOT*VDL_QPN_W-1:0] slot_qpns;
  output wire [RXO_NUM_SLOT*RXO_CHUNK_W-1:0] slot_chunks;

  // Slots of an old connection, which take no op and place nothing
  output reg [RXO_NUM_SLOT-1:0] slot_stale;

  // Slots
  reg [RXO_OPF_W-1:0] op_store[0:RXO_NUM_SLOT-1];
  reg [VDL_WQE_IDX_W-1:0] msn_store[0:RXO_NUM_SLOT-1];
  reg [VDL_ADDR_W-1:0] pa0_store[0:RXO_NUM_SLOT-1];
  reg [VDL_DMA_LEN_W-1:0] len0_store[0:RXO_NUM_SLOT-1];
  reg [VDL_ADDR_W-1:0] pa1_store[0:RXO_NUM_SLOT-1];
  wire slot_found;
  wire [RXO_SLOT_W-1:0] slot_next;

  // Stage i1
  reg v_i1;
  reg [RXO_SLOT_W-1:0] slot_i1;
  reg [VDL_QPN_W-1:0] qpn_i1_r;
  reg ack_req_i1;
  reg retx_i1;
  reg held_drop_i1;
  reg [VDL_PSN_W-1:0] psn_i1;
  reg [VDL_WQE_IDX_W-1:0] msn_i1;
  reg [VDL_LEN_W-1:0] offset_i1;
  reg [VDL_LEN_W-1:0] msg_len_i1;
  reg [VDL_ADDR_W-1:0] raddr_i1;
  reg [VDL_KEY_W-1:0] rkey_i1;
  reg [VDL_IMM_W-1:0] imm_i1;
  reg [VDL_TS_W-1:0] ts_i1;
  reg [VDL_ADDR_W-1:0] sink_addr_i1;
  reg [VDL_KEY_W-1:0] sink_key_i1;
  reg [VDL_DMA_LEN_W-1:0] pay_len_i1;
  reg [VDL_BUF_HANDLE_W-1:0] handle_i1;
  reg [RXO_KIND_W-1:0] kind_i1;
  reg msg_end_i1;
  reg sr_end_i1;
  wire [VDL_WQE_IDX_W-1:0] rq_mask_i1;
  wire [VDL_WQE_IDX_W-1:0] posted_gap_i1;
  wire posted_i1;
  wire wants_rq_i1;

  // Stage i2
  reg v_i2;
  reg [RXO_SLOT_W-1:0] slot_i2;
  reg [VDL_QPN_W-1:0] qpn_i2;
  reg [RXO_KIND_W-1:0] kind_i2;
  reg [VDL_DROP_W-1:0] drop_i2;
  reg [VDL_PSN_W-1:0] psn_i2;
  reg [VDL_WQE_IDX_W-1:0] msn_i2;
  reg [VDL_WQE_IDX_W-1:0] rq_index_i2;
  reg [VDL_LEN_W-1:0] offset_i2;
  reg [VDL_LEN_W-1:0] msg_len_i2;
  reg [VDL_ADDR_W-1:0] raddr_i2;
  reg [VDL_KEY_W-1:0] rkey_i2;
  reg [VDL_IMM_W-1:0] imm_i2;
  reg [VDL_TS_W-1:0] ts_i2;
  reg [VDL_ADDR_W-1:0] sink_addr_i2;
  reg [VDL_KEY_W-1:0] sink_key_i2;
  reg [VDL_DMA_LEN_W-1:0] pay_len_i2;
  reg [VDL_BUF_HANDLE_W-1:0] handle_i2;
  reg ack_req_i2;
  reg retx_i2;
  reg msg_end_i2;
  reg sr_end_i2;
  reg rnr_i2;
  reg head_i2;
  reg stale_i2;
  reg rec_qp_full_i2;
  reg [VDL_PD_W-1:0] pd_i2;
  reg [VDL_MTU_W-1:0] mtu_i2;
  reg [VDL_CQ_W-1:0] cq_i2;
  reg [VDL_ADDR_W-1:0] wqe_addr_i2;
  reg [VDL_ADDR_W-1:0] va_i2;
  reg [VDL_ADDR_W-1:0] end_i2;
  reg [VDL_LEN_W-1:0] remain_i2;
  wire [VDL_LEN_W-1:0] mtu_bytes_i2;
  wire [VDL_LEN_W:0] count_sum_i2;
  wire [VDL_LEN_W:0] count_full_i2;
  wire [VDL_COUNT_W-1:0] count_i2;
  wire want_rec_i2;
  wire no_rec_i2;
  wire rec_ok_i2;
  wire [RXO_KIND_W-1:0] kind_final_i2;
  wire [VDL_DROP_W-1:0] drop_final_i2;
  wire to_mpt_i2;
  wire to_wqe_i2;
  wire to_direct_i2;
  wire done_i2;
  wire adv_i1;
  wire accept_i0;

  // Translation requests and resolved slots
  reg mreq_second;
  reg [VDL_ADDR_W-1:0] second_va;
  wire mreq_load;
  wire mreq_open;
  wire mreq_next;
  wire mreq_from_send;
  wire send_stale;
  wire mreq_from_i2;
  wire direct_send;
  wire direct_i2;
  wire rsp_fire;
  wire rsp_final;
  wire [RXO_SLOT_W-1:0] rsp_slot;
  reg [RXO_NUM_SLOT-1:0] check_two;
  reg [RXO_NUM_SLOT-1:0] check_first;

  // Op order
  reg [VDL_QPN_W-1:0] slot_qpn[0:RXO_NUM_SLOT-1];
  reg [RXO_NUM_SLOT-1:0] behind[0:RXO_NUM_SLOT-1];
  reg [RXO_NUM_SLOT-1:0] waiting;
  reg [RXO_NUM_SLOT-1:0] resolved;
  reg [RXO_NUM_SLOT-1:0] unresolved;
  reg [RXO_CHUNK_W-1:0] chunk_count[0:RXO_NUM_SLOT-1];
  reg [RXO_AGE_W-1:0] age[0:RXO_NUM_SLOT-1];
  localparam [RXO_AGE_W-1:0] LONG_AGE = RXO_LONG_WAIT;
  reg opq_valid_r;
  reg [RXO_SLOT_W-1:0] opq_slot_r;
  wire ordered_i0;
  wire [RXO_NUM_SLOT-1:0] same_qp_i0;
  wire [RXO_NUM_SLOT-1:0] blocked;
  wire [RXO_NUM_SLOT-1:0] resolve_set;
  wire [RXO_NUM_SLOT-1:0] eligible;
  wire [RXO_NUM_SLOT-1:0] pick_grant;
  wire [RXO_SLOT_W-1:0] pick_index;
  wire issue;
  wire [RXO_NUM_SLOT-1:0] issue_vec;
  wire [RXO_OPF_W-1:0] op_new_i2;
  wire [RXO_PLF_W-1:0] place_new_i2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RXO_OPF_W-1:0] seg_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot allocation
  vdl_pri_enc #(
      .N(RXO_NUM_SLOT),
      .IDX_W(RXO_SLOT_W)
  ) u_slot_pick (
      .vec  (~slot_busy),
      .found(slot_found),
      .index(slot_next)
  );

  assign accept_i0 = pkt_valid && enable && slot_found && (!v_i1 || adv_i1);
  assign pkt_ready = accept_i0;
  assign lookup_valid = accept_i0;
  assign lookup_qpn = pkt_qpn;
  assign qpn_i1 = qpn_i1_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_busy <= {RXO_NUM_SLOT{1'b0}};
    else begin
      if (slot_free_valid) slot_busy[slot_free] <= 1'b0;
      if (accept_i0) slot_busy[slot_next] <= 1'b1;
    end
  end

  // Stage i1: decode, with the QP tables arriving from RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_i1 <= 1'b0;
    else if (accept_i0) v_i1 <= 1'b1;
    else if (adv_i1) v_i1 <= 1'b0;
  end

  always @(posedge clk) begin
    if (accept_i0) begin
      slot_i1 <= slot_next;
      qpn_i1_r <= pkt_qpn;
      ack_req_i1 <= pkt_flags[VDL_FLAG_ACK_REQ];
      retx_i1 <= pkt_flags[VDL_FLAG_RETX];
      held_drop_i1 <= pkt_drop;
      psn_i1 <= pkt_psn;
      msn_i1 <= pkt_msn[VDL_WQE_IDX_W-1:0];
      offset_i1 <= pkt_offset;
      msg_len_i1 <= pkt_msg_len;
      raddr_i1 <= pkt_raddr;
      rkey_i1 <= pkt_rkey;
      imm_i1 <= pkt_imm;
      ts_i1 <= pkt_ts;
      sink_addr_i1 <= pkt_sink_addr;
      sink_key_i1 <= pkt_sink_key;
      pay_len_i1 <= pkt_pay_len;
      handle_i1 <= pkt_handle;
      kind_i1 <= pkt_drop ? RXO_KIND_DROP : rxo_kind(pkt_opcode);
      msg_end_i1 <= pkt_opcode == VDL_OPC_SEND_LAST || pkt_opcode == VDL_OPC_SEND_ONLY ||
          pkt_opcode == VDL_OPC_WRITE_LAST || pkt_opcode == VDL_OPC_WRITE_ONLY ||
          pkt_opcode == VDL_OPC_WRITE_LAST_IMM || pkt_opcode == VDL_OPC_WRITE_ONLY_IMM ||
          pkt_opcode == VDL_OPC_READ_REQ;
      sr_end_i1 <= pkt_opcode == VDL_OPC_SEND_LAST || pkt_opcode == VDL_OPC_SEND_ONLY ||
          pkt_opcode == VDL_OPC_WRITE_LAST_IMM || pkt_opcode == VDL_OPC_WRITE_ONLY_IMM;
    end
  end

  // A message number names a posted receive WQE while it is below the producer index.
  assign rq_mask_i1 = ~({VDL_WQE_IDX_W{1'b1}} << rq_log_i1);
  assign posted_gap_i1 = pi_i1 - msn_i1;
  assign posted_i1 = posted_gap_i1 != {VDL_WQE_IDX_W{1'b0}} && !posted_gap_i1[VDL_WQE_IDX_W-1];
  assign wants_rq_i1 = kind_i1 == RXO_KIND_SEND || kind_i1 == RXO_KIND_WRITE_IMM;
  assign adv_i1 = v_i1 && (!v_i2 || done_i2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_i2 <= 1'b0;
    else if (adv_i1) v_i2 <= 1'b1;
    else if (done_i2) v_i2 <= 1'b0;
  end

  // Stale slots
  // A reset marks every slot of its QP, including one taken in the same cycle. The flags come
  // from flops everywhere else, and the stage i2 copy keeps the mark off the dispatch path.
  wire [RXO_NUM_SLOT-1:0] restart_hit;
  wire [RXO_NUM_SLOT-1:0] slot_gone = slot_stale | restart_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_stale <= {RXO_NUM_SLOT{1'b0}};
    else begin
      slot_stale <= slot_stale | restart_hit;
      if (accept_i0) slot_stale[slot_next] <= restart_valid && pkt_qpn == restart_qpn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_i2 <= 1'b0;
    else if (adv_i1) stale_i2 <= slot_gone[slot_i1];
    else if (restart_valid && qpn_i2 == restart_qpn) stale_i2 <= 1'b1;
  end

  always @(posedge clk) begin
    if (adv_i1) begin
      slot_i2 <= slot_i1;
      qpn_i2 <= qpn_i1_r;
      kind_i2 <= err_i1 ? RXO_KIND_DROP : kind_i1;
      drop_i2 <= err_i1 ? VDL_DROP_QP_STATE : held_drop_i1 ? VDL_DROP_BUFFER_FULL : VDL_DROP_OPCODE;
      psn_i2 <= psn_i1;
      msn_i2 <= msn_i1;
      rq_index_i2 <= msn_i1 & rq_mask_i1;
      offset_i2 <= offset_i1;
      msg_len_i2 <= msg_len_i1;
      raddr_i2 <= raddr_i1;
      rkey_i2 <= rkey_i1;
      imm_i2 <= imm_i1;
      ts_i2 <= ts_i1;
      sink_addr_i2 <= sink_addr_i1;
      sink_key_i2 <= sink_key_i1;
      pay_len_i2 <= pay_len_i1;
      handle_i2 <= handle_i1;
      ack_req_i2 <= ack_req_i1;
      retx_i2 <= retx_i1;
      msg_end_i2 <= msg_end_i1;
      sr_end_i2 <= sr_end_i1;
      rnr_i2 <= wants_rq_i1 && !posted_i1;
      head_i2 <= msn_i1 == head_ci_i1;
      rec_qp_full_i2 <= rec_qp_full_i1;
      pd_i2 <= pd_i1;
      mtu_i2 <= mtu_i1;
      cq_i2 <= cq_i1;
      wqe_addr_i2 <= rq_base_i1 + {{(VDL_ADDR_W - VDL_WQE_IDX_W - 5) {1'b0}},
                                   msn_i1 & rq_mask_i1, 5'd0};
      // A READ request names the address to read and its own length, so its offset only places
      // the responses. A READ response carries the requester's sink as its remote address.
      va_i2 <= raddr_i1 + (kind_i1 == RXO_KIND_READ_REQ ? {VDL_ADDR_W{1'b0}} :
                                                          {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, offset_i1});
      end_i2 <= raddr_i1 + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, msg_len_i1};
      remain_i2 <= msg_len_i1;
    end
  end

  // Stage i2: dispatch
  // A READ request asks for ceil(length / MTU) responses, at most 16. Its source range is
  // checked whole by two checks of zero length, at its first byte and just past its last, which
  // need no page list and so never miss. vdl_sq translates each response again.
  assign mtu_bytes_i2 = 32'd256 << mtu_i2;
  assign count_sum_i2 = {1'b0, remain_i2} + {1'b0, mtu_bytes_i2} - 1'b1;
  assign count_full_i2 = count_sum_i2 >> ({1'b0, mtu_i2} + 4'd8);
  assign count_i2 = remain_i2 == 0 ? 5'd1 : count_full_i2 > 33'd16 ? 5'd16 :
      count_full_i2[VDL_COUNT_W-1:0];

  // The completion record is taken before the op, so an accepted last packet always has one.
  assign want_rec_i2 = sr_end_i2 && !rnr_i2 && !stale_i2 &&
      (kind_i2 == RXO_KIND_SEND || kind_i2 == RXO_KIND_WRITE_IMM);
  assign rec_ok_i2 = rec_free && (head_i2 || (rec_spare && !rec_qp_full_i2));
  assign no_rec_i2 = want_rec_i2 && !rec_ok_i2;
  assign kind_final_i2 = no_rec_i2 || stale_i2 ? RXO_KIND_DROP : kind_i2;
  assign drop_final_i2 = stale_i2 ? VDL_DROP_QP_STATE : no_rec_i2 ? VDL_DROP_BUFFER_FULL : drop_i2;

  assign to_wqe_i2 = kind_final_i2 == RXO_KIND_SEND && !rnr_i2;
  assign to_mpt_i2 = !rnr_i2 && (
      ((kind_final_i2 == RXO_KIND_WRITE || kind_final_i2 == RXO_KIND_WRITE_IMM ||
        kind_final_i2 == RXO_KIND_READ_RESP) && pay_len_i2 != 0) ||
      kind_final_i2 == RXO_KIND_READ_REQ);
  assign to_direct_i2 = !to_wqe_i2 && !to_mpt_i2;

  // The upper check of a READ request follows its lower one from the request register itself.
  assign mreq_next = mpt_req_valid && mpt_req_ready && mreq_second;
  assign mreq_open = !mpt_req_valid || (mpt_req_ready && !mreq_second);
  assign send_stale = slot_stale[send_slot];
  assign mreq_from_send = send_valid && send_ok && !send_stale && mreq_open;
  assign mreq_from_i2 = v_i2 && to_mpt_i2 && mreq_open && !mreq_from_send;
  assign mreq_load = mreq_from_send || mreq_from_i2;

  // Resolved slots
  assign rsp_fire = mpt_rsp_valid;
  assign rsp_slot = mpt_rsp_tag[RXO_SLOT_W-1:0];
  assign rsp_final = rsp_fire && (!check_two[rsp_slot] || check_first[rsp_slot]);
  assign direct_i2 = v_i2 && to_direct_i2;
  assign direct_send = send_valid && (!send_ok || send_stale);

  assign send_ready = send_ok && !send_stale ? mreq_from_send : direct_send;
  assign wqe_valid = v_i2 && to_wqe_i2;
  assign done_i2 = v_i2 && (to_wqe_i2 ? wqe_ready : to_mpt_i2 ? mreq_from_i2 : 1'b1);
  assign rec_alloc = done_i2 && want_rec_i2 && rec_ok_i2;

  // Receive WQE request
  assign wqe_slot = slot_i2;
  assign wqe_qpn = qpn_i2;
  assign wqe_msn = msn_i2;
  assign wqe_addr = wqe_addr_i2;
  assign wqe_pd = pd_i2;
  assign wqe_offset = offset_i2;
  assign wqe_pay_len = pay_len_i2;

  // Completion record
  assign rec_qpn = qpn_i2;
  assign rec_msn = msn_i2;
  assign rec_psn = psn_i2;
  assign rec_byte_len = msg_len_i2;
  assign rec_imm = imm_i2;
  assign rec_opcode = kind_i2 == RXO_KIND_SEND ? VDL_COP_RECV : VDL_COP_RECV_IMM;
  assign rec_cq = cq_i2;
  assign rec_wqe_index = rq_index_i2;

  // Translation request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpt_req_valid <= 1'b0;
      mpt_req_key <= {VDL_KEY_W{1'b0}};
      mpt_req_pd <= {VDL_PD_W{1'b0}};
      mpt_req_va <= {VDL_ADDR_W{1'b0}};
      mpt_req_len <= {VDL_DMA_LEN_W{1'b0}};
      mpt_req_access <= {VDL_ACCESS_W{1'b0}};
      mpt_req_tag <= {VDL_TAG_W{1'b0}};
      mpt_req_qpn <= {VDL_QPN_W{1'b0}};
      mreq_second <= 1'b0;
      second_va <= {VDL_ADDR_W{1'b0}};
    end else if (mreq_next) begin
      mpt_req_va  <= second_va;
      mreq_second <= 1'b0;
    end else if (mreq_open) begin
      mpt_req_valid <= mreq_load;
      mreq_second   <= mreq_from_i2 && kind_i2 == RXO_KIND_READ_REQ;
      if (mreq_from_send) begin
        mpt_req_key <= send_key;
        mpt_req_pd <= send_pd;
        mpt_req_va <= send_va;
        mpt_req_len <= send_len;
        mpt_req_access <= 4'd1 << VDL_RIGHT_LOCAL_WRITE;
        mpt_req_tag <= {{(VDL_TAG_W - RXO_SLOT_W) {1'b0}}, send_slot};
        mpt_req_qpn <= slot_qpn[send_slot];
      end else if (mreq_from_i2) begin
        mpt_req_key <= rkey_i2;
        mpt_req_pd <= pd_i2;
        mpt_req_va <= va_i2;
        mpt_req_len <= kind_i2 == RXO_KIND_READ_REQ ? {VDL_DMA_LEN_W{1'b0}} : pay_len_i2;
        mpt_req_access <= kind_i2 == RXO_KIND_READ_RESP ? 4'd1 << VDL_RIGHT_LOCAL_WRITE :
            kind_i2 == RXO_KIND_READ_REQ ? 4'd1 << VDL_RIGHT_REMOTE_READ :
            4'd1 << VDL_RIGHT_REMOTE_WRITE;
        mpt_req_tag <= {{(VDL_TAG_W - RXO_SLOT_W) {1'b0}}, slot_i2};
        mpt_req_qpn <= qpn_i2;
        second_va <= end_i2;
      end
    end
  end

  // Slot contents
  assign op_new_i2 = rxo_op_pack(
      qpn_i2,
      psn_i2,
      ts_i2,
      kind_final_i2 == RXO_KIND_READ_REQ ? count_i2 : 5'd1,
      kind_final_i2 != RXO_KIND_DROP && kind_final_i2 != RXO_KIND_READ_RESP,
      kind_final_i2 == RXO_KIND_READ_REQ,
      ack_req_i2,
      msg_end_i2,
      sr_end_i2,
      rnr_i2,
      1'b1,
      VDL_SYN_NONE,
      VDL_ST_OK,
      retx_i2
  );

  assign place_new_i2 = rxo_place_pack(
      qpn_i2,
      kind_final_i2,
      drop_final_i2,
      psn_i2,
      pay_len_i2,
      handle_i2,
      offset_i2,
      msg_len_i2,
      raddr_i2,
      rkey_i2,
      sink_addr_i2,
      sink_key_i2,
      kind_final_i2 == RXO_KIND_READ_REQ ? count_i2 : 5'd1,
      rec_alloc,
      rec_index,
      ts_i2
  );

  // A translation result only fills in the check of the op fields written at dispatch, and a
  // failed one of the two checks of a READ request is kept whatever order they return in.
  integer index;
  always @(posedge clk) begin
    for (index = 0; index < RXO_NUM_SLOT; index = index + 1) begin
      if (done_i2 && {28'd0, slot_i2} == index) begin
        op_store[index]   <= op_new_i2;
        msn_store[index]  <= msn_i2;
        pa0_store[index]  <= {VDL_ADDR_W{1'b0}};
        len0_store[index] <= {VDL_DMA_LEN_W{1'b0}};
        pa1_store[index]  <= {VDL_ADDR_W{1'b0}};
      end
      if (direct_send && {28'd0, send_slot} == index) begin
        op_store[index][RXO_OPF_CHECK_OK] <= 1'b0;
        op_store[index][RXO_OPF_SYN_LSB+:VDL_SYN_W] <= VDL_SYN_INVALID_REQ;
        op_store[index][RXO_OPF_CAUSE_LSB+:VDL_ST_W] <= VDL_ST_LOCAL_LENGTH;
      end
      if (rsp_fire && !mpt_rsp_ok && {28'd0, rsp_slot} == index) begin
        op_store[index][RXO_OPF_CHECK_OK] <= 1'b0;
        op_store[index][RXO_OPF_SYN_LSB+:VDL_SYN_W] <= VDL_SYN_REMOTE_ACCESS;
        op_store[index][RXO_OPF_CAUSE_LSB+:VDL_ST_W] <= mpt_rsp_status;
      end
      if (rsp_fire && {28'd0, rsp_slot} == index) begin
        pa0_store[index]  <= mpt_rsp_pa0;
        len0_store[index] <= mpt_rsp_len0;
        pa1_store[index]  <= mpt_rsp_pa1;
      end
    end
  end

  assign op_fields = op_store[op_slot];
  assign msn_rd_data = msn_store[msn_rd_slot];
  assign seg_fields = op_store[seg_slot];
  assign seg_pa0 = pa0_store[seg_slot];
  assign seg_len0 = len0_store[seg_slot];
  assign seg_pa1 = pa1_store[seg_slot];
  assign seg_ok = seg_fields[RXO_OPF_CHECK_OK];

  vdl_ram_1r1w #(
      .WIDTH (RXO_PLF_W),
      .DEPTH (RXO_NUM_SLOT),
      .ADDR_W(RXO_SLOT_W)
  ) u_place_store (
      .clk    (clk),
      .wr_en  (done_i2),
      .wr_addr(slot_i2),
      .wr_data(place_new_i2),
      .rd_en  (place_rd_en),
      .rd_addr(place_rd_slot),
      .rd_data(place_fields)
  );

  // Checks of READ requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_two   <= {RXO_NUM_SLOT{1'b0}};
      check_first <= {RXO_NUM_SLOT{1'b0}};
    end else begin
      if (done_i2) begin
        check_two[slot_i2]   <= to_mpt_i2 && kind_final_i2 == RXO_KIND_READ_REQ;
        check_first[slot_i2] <= 1'b0;
      end
      if (rsp_fire) check_first[rsp_slot] <= !rsp_final;
    end
  end

  // Op order
  // A READ request that overtook an earlier request of its QP would find it missing and be
  // dropped, so every slot of a QP waits for the slots of that QP that arrived before it. READ
  // responses and packets dropped for their QP's share take no op and wait for nothing.
  assign ordered_i0 = rxo_kind(pkt_opcode) != RXO_KIND_READ_RESP && !pkt_drop;

  genvar slot;
  generate
    for (slot = 0; slot < RXO_NUM_SLOT; slot = slot + 1) begin : g_order
      localparam [RXO_SLOT_W-1:0] SLOT = slot;

      // A new packet never waits for a stale slot of its QP, which may wait long for a read.
      assign same_qp_i0[slot] = waiting[slot] && !slot_stale[slot] && slot_qpn[slot] == pkt_qpn;
      assign restart_hit[slot] = restart_valid && slot_busy[slot] && slot_qpn[slot] == restart_qpn;
      assign blocked[slot] = |behind[slot];
      assign resolve_set[slot] = (rsp_final && rsp_slot == SLOT) ||
          (direct_i2 && slot_i2 == SLOT) || (direct_send && send_slot == SLOT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) behind[slot] <= {RXO_NUM_SLOT{1'b0}};
        else if (accept_i0 && slot_next == SLOT)
          behind[slot] <= ordered_i0 ? same_qp_i0 & ~issue_vec : {RXO_NUM_SLOT{1'b0}};
        else behind[slot] <= behind[slot] & ~issue_vec;
      end

      always @(posedge clk) begin
        if (accept_i0 && slot_next == SLOT) begin
          slot_qpn[slot] <= pkt_qpn;
          chunk_count[slot] <= rxo_chunks(pkt_pay_len);
        end
      end

      // Unresolved age, which stops at the long wait
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) age[slot] <= {RXO_AGE_W{1'b0}};
        else if (accept_i0 && slot_next == SLOT) age[slot] <= {RXO_AGE_W{1'b0}};
        else if (unresolved[slot] && age[slot] != LONG_AGE) age[slot] <= age[slot] + 1'b1;
      end

      // A slot waits on its own QP while it or an earlier slot of its QP is unresolved.
      assign slot_wait[slot] = unresolved[slot] || |(behind[slot] & unresolved);
      assign slot_long[slot] = unresolved[slot] && age[slot] == LONG_AGE;
      assign slot_qpns[slot*VDL_QPN_W+:VDL_QPN_W] = slot_qpn[slot];
      assign slot_chunks[slot*RXO_CHUNK_W+:RXO_CHUNK_W] = chunk_count[slot];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting    <= {RXO_NUM_SLOT{1'b0}};
      resolved   <= {RXO_NUM_SLOT{1'b0}};
      unresolved <= {RXO_NUM_SLOT{1'b0}};
    end else begin
      waiting <= (waiting & ~issue_vec) |
          (accept_i0 && ordered_i0 ? {{(RXO_NUM_SLOT - 1) {1'b0}}, 1'b1} << slot_next :
                                     {RXO_NUM_SLOT{1'b0}});
      resolved <= (resolved | resolve_set) & ~issue_vec;
      unresolved <= (unresolved & ~resolve_set) |
          (accept_i0 && !pkt_drop ? {{(RXO_NUM_SLOT - 1) {1'b0}}, 1'b1} << slot_next :
                                    {RXO_NUM_SLOT{1'b0}});
    end
  end

  // Op issue
  // Resolved slots that wait for nobody take turns, one a cycle, into a register in front of
  // the op stage.
  assign eligible = resolved & ~blocked;
  assign issue = |eligible && (!opq_valid_r || opq_ready);
  assign issue_vec = issue ? pick_grant : {RXO_NUM_SLOT{1'b0}};

  vdl_rr_arb #(
      .N(RXO_NUM_SLOT)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (issue),
      .grant      (pick_grant),
      .grant_index(pick_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opq_valid_r <= 1'b0;
      opq_slot_r  <= {RXO_SLOT_W{1'b0}};
    end else if (!opq_valid_r || opq_ready) begin
      opq_valid_r <= issue;
      if (issue) opq_slot_r <= pick_index;
    end
  end

  assign opq_valid = opq_valid_r;
  assign opq_slot  = opq_slot_r;

endmodule
