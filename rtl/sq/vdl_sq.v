// Send queues: WQE prefetch, packet preparation, transmit sequencing and send completions.
// Doorbells and fetched WQEs drive a per-QP state loop that keeps each QP's next packet
// segmented and translated before the scheduler may pick it. Grants turn prepared packets into
// transmit ops, payload reads and descriptors, and a message table maps PSNs back to WQEs for
// completions in post order and for retransmissions, which re-read the WQE from the ring.
// READ requests accepted by the receive side come back as jobs that feed READ-response rows to
// the same transmit sequencer.
module vdl_sq (
    clk,
    rst_n,
    sq_ctx_drained_valid,
    sq_ctx_drained_qpn,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    host_sq_db_valid,
    host_sq_db_qpn,
    host_sq_db_pi,
    sq_host_db_ready,
    sq_host_cqe_valid,
    sq_host_cqe_cq,
    sq_host_cqe_qpn,
    sq_host_cqe_opcode,
    sq_host_cqe_status,
    sq_host_cqe_wqe_index,
    sq_host_cqe_byte_len,
    sq_host_cqe_imm,
    sq_host_cqe_fence,
    host_sq_cqe_ready,
    sq_ctx_err_valid,
    sq_ctx_err_qpn,
    sq_ctx_err_cause,
    sq_ctx_err_syn,
    sq_ctx_err_psn,
    sq_ctx_err_resend,
    ctx_sq_err_ready,
    sq_ctx_req_valid,
    sq_ctx_req_qpn,
    sq_ctx_req_op,
    sq_ctx_req_arg,
    sq_ctx_req_tag,
    ctx_sq_req_ready,
    ctx_sq_rsp_valid,
    ctx_sq_rsp_qpn,
    ctx_sq_rsp_op,
    ctx_sq_rsp_ok,
    ctx_sq_rsp_res,
    ctx_sq_rsp_tag,
    ctx_upd_valid,
    ctx_upd_qpn,
    ctx_upd_state,
    ctx_upd_class,
    ctx_upd_window_open,
    ctx_upd_retx_pending,
    ctx_upd_una,
    ctx_upd_next_psn,
    ctx_upd_epsn,
    ctx_upd_to_error,
    ctx_upd_err_cause,
    sq_sched_prep_valid,
    sq_sched_prep_qpn,
    sq_sched_prep_new,
    sq_sched_prep_retx,
    sq_sched_prep_rdresp,
    sq_sched_prep_bytes,
    sq_sched_prep_end,
    sched_sq_grant_valid,
    sched_sq_grant_qpn,
    sched_sq_grant_kind,
    sq_sched_charge_valid,
    sq_sched_charge_qpn,
    sq_sched_charge_class,
    sq_sched_charge_bytes,
    sq_sched_backlog,
    sq_sched_room,
    sq_dma_wqe_valid,
    sq_dma_wqe_addr,
    sq_dma_wqe_len,
    sq_dma_wqe_qpn,
    sq_dma_wqe_tag,
    dma_sq_wqe_ready,
    dma_sq_wqe_rd_valid,
    dma_sq_wqe_rd_data,
    dma_sq_wqe_rd_first,
    dma_sq_wqe_rd_last,
    dma_sq_wqe_rd_err,
    dma_sq_wqe_rd_tag,
    sq_dma_wqe_rd_ready,
    sq_dma_pl_valid,
    sq_dma_pl_addr,
    sq_dma_pl_len,
    sq_dma_pl_qpn,
    sq_dma_pl_tag,
    dma_sq_pl_ready,
    dma_wr_done_seq,
    dma_err_valid,
    dma_err_qpn,
    dma_err_ready,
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
    mpt_sq_rsp_status,
    mpt_sq_rsp_pa0,
    mpt_sq_rsp_len0,
    mpt_sq_rsp_pa1,
    mpt_sq_epoch,
    sq_mpt_old_busy,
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
    txb_obs_evt_valid,
    txb_obs_evt_id,
    sq_tmr_arm_valid,
    sq_tmr_arm_qpn,
    sq_rxo_rdjob_avail,
    rxo_sq_rdjob_reserve,
    rxo_sq_rdjob_release,
    rxo_sq_rdjob_exec_valid,
    rxo_sq_rdjob_exec_qpn,
    sq_rxo_rdjob_free_valid,
    sq_rxo_rdjob_free_qpn,
    rxo_sq_rdjob_valid,
    rxo_sq_rdjob_qpn,
    rxo_sq_rdjob_psn,
    rxo_sq_rdjob_count,
    rxo_sq_rdjob_addr,
    rxo_sq_rdjob_key,
    rxo_sq_rdjob_offset,
    rxo_sq_rdjob_msg_len,
    rxo_sq_rdjob_sink_addr,
    rxo_sq_rdjob_sink_key,
    rxo_sq_rdjob_ts,
    rxo_sq_rdfence_valid,
    rxo_sq_rdfence_qpn,
    rxo_sq_rdfence_psn,
    rxo_sq_rdfence_seq,
    rxo_sq_rderr_valid,
    rxo_sq_rderr_qpn,
    sq_obs_evt_valid,
    sq_obs_evt_id,
    sq_obs_evt_qpn,
    sq_obs_evt_bytes
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_sq_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Drain reports
  output wire sq_ctx_drained_valid;
  output wire [VDL_QPN_W-1:0] sq_ctx_drained_qpn;

  // Init sweep
  input wire ctx_init_done;

  // Time base
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  /* verilator lint_off UNUSEDSIGNAL */  // time is taken from tmr_now_ts only
  input wire tmr_tick;
  /* verilator lint_on UNUSEDSIGNAL */

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // other units own the other words
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // SQ doorbells
  input wire host_sq_db_valid;
  input wire [VDL_QPN_W-1:0] host_sq_db_qpn;
  input wire [VDL_WQE_IDX_W-1:0] host_sq_db_pi;
  output wire sq_host_db_ready;

  // Completions from sq
  output wire sq_host_cqe_valid;
  output wire [VDL_CQ_W-1:0] sq_host_cqe_cq;
  output wire [VDL_QPN_W-1:0] sq_host_cqe_qpn;
  output wire [VDL_COP_W-1:0] sq_host_cqe_opcode;
  output wire [VDL_ST_W-1:0] sq_host_cqe_status;
  output wire [VDL_WQE_IDX_W-1:0] sq_host_cqe_wqe_index;
  output wire [VDL_LEN_W-1:0] sq_host_cqe_byte_len;
  output wire [VDL_IMM_W-1:0] sq_host_cqe_imm;
  output wire [VDL_WSEQ_W-1:0] sq_host_cqe_fence;
  input wire host_sq_cqe_ready;

  // Error requests
  output wire sq_ctx_err_valid;
  output wire [VDL_QPN_W-1:0] sq_ctx_err_qpn;
  output wire [VDL_ST_W-1:0] sq_ctx_err_cause;
  output wire [VDL_SYN_W-1:0] sq_ctx_err_syn;
  output wire [VDL_PSN_W-1:0] sq_ctx_err_psn;
  output wire sq_ctx_err_resend;
  input wire ctx_sq_err_ready;

  // Transmit client
  output wire sq_ctx_req_valid;
  output wire [VDL_QPN_W-1:0] sq_ctx_req_qpn;
  output wire [VDL_OP_W-1:0] sq_ctx_req_op;
  output wire [VDL_CTX_ARG_W-1:0] sq_ctx_req_arg;
  output wire [VDL_TAG_W-1:0] sq_ctx_req_tag;
  input wire ctx_sq_req_ready;
  input wire ctx_sq_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_sq_rsp_qpn;
  /* verilator lint_off UNUSEDSIGNAL */  // the tag tells the responses apart
  input wire [VDL_OP_W-1:0] ctx_sq_rsp_op;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_sq_rsp_ok;
  input wire [VDL_CTX_RES_W-1:0] ctx_sq_rsp_res;
  input wire [VDL_TAG_W-1:0] ctx_sq_rsp_tag;

  // Context updates
  input wire ctx_upd_valid;
  input wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  input wire [VDL_QPS_W-1:0] ctx_upd_state;
  /* verilator lint_off UNUSEDSIGNAL */  // class and window are the scheduler's, the rest is not needed here
  input wire [VDL_CLASS_W-1:0] ctx_upd_class;
  input wire ctx_upd_window_open;
  input wire ctx_upd_retx_pending;
  input wire [VDL_PSN_W-1:0] ctx_upd_una;
  input wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  input wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  input wire ctx_upd_to_error;
  input wire [VDL_ST_W-1:0] ctx_upd_err_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prepared packets
  output wire sq_sched_prep_valid;
  output wire [VDL_QPN_W-1:0] sq_sched_prep_qpn;
  output wire sq_sched_prep_new;
  output wire sq_sched_prep_retx;
  output wire sq_sched_prep_rdresp;
  output wire [VDL_CHARGE_W-1:0] sq_sched_prep_bytes;
  output wire sq_sched_prep_end;

  // Grants
  input wire sched_sq_grant_valid;
  input wire [VDL_QPN_W-1:0] sched_sq_grant_qpn;
  input wire [VDL_GRANT_W-1:0] sched_sq_grant_kind;

  // Charges
  output wire sq_sched_charge_valid;
  output wire [VDL_QPN_W-1:0] sq_sched_charge_qpn;
  output wire [VDL_CLASS_W-1:0] sq_sched_charge_class;
  output wire [VDL_CHARGE_W-1:0] sq_sched_charge_bytes;
  output wire sq_sched_backlog;
  output wire sq_sched_room;

  // WQE fetch
  output wire sq_dma_wqe_valid;
  output wire [VDL_ADDR_W-1:0] sq_dma_wqe_addr;
  output wire [VDL_DMA_LEN_W-1:0] sq_dma_wqe_len;
  output wire [VDL_QPN_W-1:0] sq_dma_wqe_qpn;
  output wire [VDL_TAG_W-1:0] sq_dma_wqe_tag;
  input wire dma_sq_wqe_ready;
  input wire dma_sq_wqe_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_sq_wqe_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */  // beats are placed by count and last
  input wire dma_sq_wqe_rd_first;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dma_sq_wqe_rd_last;
  input wire dma_sq_wqe_rd_err;
  /* verilator lint_off UNUSEDSIGNAL */  // reads return in request order
  input wire [VDL_TAG_W-1:0] dma_sq_wqe_rd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sq_dma_wqe_rd_ready;

  // Payload reads
  output wire sq_dma_pl_valid;
  output wire [VDL_ADDR_W-1:0] sq_dma_pl_addr;
  output wire [VDL_DMA_LEN_W-1:0] sq_dma_pl_len;
  output wire [VDL_QPN_W-1:0] sq_dma_pl_qpn;
  output wire [VDL_TAG_W-1:0] sq_dma_pl_tag;
  input wire dma_sq_pl_ready;

  // Write fence
  input wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // Transfer errors taken by the context
  input wire dma_err_valid;
  input wire [VDL_QPN_W-1:0] dma_err_qpn;
  input wire dma_err_ready;

  // Translation for sq
  output wire sq_mpt_req_valid;
  output wire [VDL_KEY_W-1:0] sq_mpt_req_key;
  output wire [VDL_PD_W-1:0] sq_mpt_req_pd;
  output wire [VDL_ADDR_W-1:0] sq_mpt_req_va;
  output wire [VDL_DMA_LEN_W-1:0] sq_mpt_req_len;
  output wire [VDL_ACCESS_W-1:0] sq_mpt_req_access;
  output wire [VDL_TAG_W-1:0] sq_mpt_req_tag;
  output wire [VDL_QPN_W-1:0] sq_mpt_req_qpn;
  input wire mpt_sq_req_ready;
  input wire mpt_sq_rsp_valid;
  input wire [VDL_TAG_W-1:0] mpt_sq_rsp_tag;
  input wire mpt_sq_rsp_ok;
  input wire [VDL_ST_W-1:0] mpt_sq_rsp_status;
  input wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa0;
  input wire [VDL_DMA_LEN_W-1:0] mpt_sq_rsp_len0;
  input wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa1;
  input wire mpt_sq_epoch;
  output wire sq_mpt_old_busy;

  // Transmit descriptors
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

  // Payload beats, passed on to vdl_txb unless their packet was dropped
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

  // Frames leaving the header builder
  input wire txb_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] txb_obs_evt_id;

  // Timer commands
  output wire sq_tmr_arm_valid;
  output wire [VDL_QPN_W-1:0] sq_tmr_arm_qpn;

  // READ jobs
  output wire sq_rxo_rdjob_avail;
  input wire rxo_sq_rdjob_reserve;
  input wire rxo_sq_rdjob_release;
  input wire rxo_sq_rdjob_exec_valid;
  input wire [VDL_QPN_W-1:0] rxo_sq_rdjob_exec_qpn;
  output wire sq_rxo_rdjob_free_valid;
  output wire [VDL_QPN_W-1:0] sq_rxo_rdjob_free_qpn;
  input wire rxo_sq_rdjob_valid;
  input wire [VDL_QPN_W-1:0] rxo_sq_rdjob_qpn;
  input wire [VDL_PSN_W-1:0] rxo_sq_rdjob_psn;
  input wire [VDL_COUNT_W-1:0] rxo_sq_rdjob_count;
  input wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_addr;
  input wire [VDL_KEY_W-1:0] rxo_sq_rdjob_key;
  input wire [VDL_LEN_W-1:0] rxo_sq_rdjob_offset;
  input wire [VDL_LEN_W-1:0] rxo_sq_rdjob_msg_len;
  input wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_sink_addr;
  input wire [VDL_KEY_W-1:0] rxo_sq_rdjob_sink_key;
  input wire [VDL_TS_W-1:0] rxo_sq_rdjob_ts;

  // READ placement fences
  input wire rxo_sq_rdfence_valid;
  input wire [VDL_QPN_W-1:0] rxo_sq_rdfence_qpn;
  input wire [VDL_PSN_W-1:0] rxo_sq_rdfence_psn;
  input wire [VDL_WSEQ_W-1:0] rxo_sq_rdfence_seq;

  // READ responses that failed their sink check
  input wire rxo_sq_rderr_valid;
  input wire [VDL_QPN_W-1:0] rxo_sq_rderr_qpn;

  // Counter events
  output wire sq_obs_evt_valid;
  output wire [VDL_EVT_W-1:0] sq_obs_evt_id;
  output wire [VDL_QPN_W-1:0] sq_obs_evt_qpn;
  output wire [VDL_CHARGE_W-1:0] sq_obs_evt_bytes;


  localparam IDX_W = VDL_WQE_IDX_W;

  // Core init sweep of the unit's own tables
  reg sweep_active;
  reg [VDL_QPN_W-1:0] sweep_qpn;
  reg sweep_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_qpn <= {VDL_QPN_W{1'b0}};
      sweep_done <= 1'b0;
    end else if (sweep_active) begin
      sweep_qpn <= sweep_qpn + 1'b1;
      if (&sweep_qpn) begin
        sweep_active <= 1'b0;
        sweep_done   <= 1'b1;
      end
    end
  end

  wire unit_ready = sweep_done && ctx_init_done;

  // Modify QP words
  wire [VDL_AXIL_DATA_W-1:0] word_sq_lo =
      host_qp_wr_arg[VDL_MQ_ARG_SQ_BASE_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  wire [VDL_AXIL_DATA_W-1:0] word_sq_hi =
      host_qp_wr_arg[VDL_MQ_ARG_SQ_BASE_HI*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  wire [VDL_RING_LOG_W-1:0] cfg_log =
      host_qp_wr_arg[VDL_MQ_ARG_SQ_LOG*VDL_AXIL_DATA_W+:VDL_RING_LOG_W];
  wire [VDL_PD_W-1:0] cfg_pd = host_qp_wr_arg[VDL_MQ_ARG_PD*VDL_AXIL_DATA_W+:VDL_PD_W];
  wire [VDL_QPS_W-1:0] cfg_state = host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W];
  wire cfg_sq = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_SQ];
  wire cfg_basic = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_BASIC];
  // A move to RESET restarts the ring as an SQ write does, but the ring keeps its base and size,
  // so only the SQ group writes the fetch table.
  wire cfg_restart = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      cfg_state == VDL_QPS_RESET;
  wire ring_setup = cfg_sq || cfg_restart;
  wire [VDL_MTU_W-1:0] cfg_mtu =
      host_qp_wr_arg[VDL_MQ_ARG_BASIC*VDL_AXIL_DATA_W+VDL_MQ_MTU_LSB+:VDL_MTU_W];
  wire [VDL_CLASS_W-1:0] cfg_class =
      host_qp_wr_arg[VDL_MQ_ARG_BASIC*VDL_AXIL_DATA_W+VDL_MQ_CLASS_LSB+:VDL_CLASS_W];
  wire [VDL_CQ_W-1:0] cfg_cq =
      host_qp_wr_arg[VDL_MQ_ARG_BASIC*VDL_AXIL_DATA_W+VDL_MQ_SEND_CQ_LSB+:VDL_CQ_W];

  // QP state seen from the context
  // A QP in RESET is kicked when it leaves, since its passes in RESET fetched and prepared
  // nothing. Every QP is in RESET after a core reset, so every bit of reset_vec starts set.
  reg [VDL_NUM_QP-1:0] rts_vec;
  reg [VDL_NUM_QP-1:0] error_vec;
  reg [VDL_NUM_QP-1:0] reset_vec;
  wire error_set = ctx_upd_valid && ctx_upd_to_error;
  wire reset_set = ctx_upd_valid && ctx_upd_state == VDL_QPS_RESET;
  wire init_set = ctx_upd_valid && ctx_upd_state == VDL_QPS_INIT;
  wire reset_leave = ctx_upd_valid && ctx_upd_state != VDL_QPS_RESET && reset_vec[ctx_upd_qpn];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rts_vec   <= {VDL_NUM_QP{1'b0}};
      error_vec <= {VDL_NUM_QP{1'b0}};
      reset_vec <= {VDL_NUM_QP{1'b1}};
    end else if (ctx_upd_valid) begin
      rts_vec[ctx_upd_qpn]   <= ctx_upd_state == VDL_QPS_RTS;
      error_vec[ctx_upd_qpn] <= ctx_upd_state == VDL_QPS_ERROR || ctx_upd_to_error;
      reset_vec[ctx_upd_qpn] <= ctx_upd_state == VDL_QPS_RESET;
    end
  end

  // Wires between the parts
  wire issued_valid;
  wire issued_ready;
  wire [VDL_QPN_W-1:0] issued_qpn;
  wire issued_ok;
  wire issued_last;
  wire done_valid;
  wire done_ready;
  wire done_retx;
  wire [VDL_QPN_W-1:0] done_qpn;
  wire done_ok;
  wire main_prepared_ready;
  wire fetched_valid;
  wire fetched_ready;
  wire [VDL_QPN_W-1:0] fetched_qpn;
  wire [2:0] fetched_count;
  wire fetched_err;
  wire fetched_stale;
  wire setup_valid;
  wire [VDL_QPN_W-1:0] setup_qpn;
  wire refetched_valid;
  wire [VDL_QPN_W-1:0] refetched_qpn;
  wire refetched_err;
  wire credit_valid;
  wire credit_ready;
  wire [VDL_QPN_W-1:0] credit_qpn;
  wire [IDX_W-1:0] credit_index;
  wire flushed_valid;
  wire flushed_ready;
  wire [VDL_QPN_W-1:0] flushed_qpn;
  wire [IDX_W-1:0] flushed_index;
  wire main_db_ready;
  wire [VDL_NUM_QP-1:0] issue_busy_vec;
  wire [VDL_NUM_QP-1:0] issue_owed_vec;
  wire [VDL_QPN_W-1:0] probe_qpn;
  wire probe_busy;
  wire issued_applied_valid;
  wire [VDL_QPN_W-1:0] issued_applied_qpn;
  wire [VDL_NUM_QP-1:0] retx_head_vec;
  wire [VDL_NUM_QP-1:0] retx_tail_vec;
  wire [VDL_NUM_QP-1:0] retx_busy_vec;
  wire fetch_room;
  wire prep_room;
  wire flush_room;
  wire fetch_valid;
  wire [VDL_QPN_W-1:0] fetch_qpn;
  wire [IDX_W-1:0] fetch_index;
  wire [2:0] fetch_count;
  wire prep_valid;
  wire [VDL_QPN_W-1:0] prep_qpn;
  wire [IDX_W-1:0] prep_index;
  wire [VDL_LEN_W-1:0] prep_offset;
  wire [VDL_MTU_W-1:0] prep_mtu;
  wire flush_valid;
  wire [VDL_QPN_W-1:0] flush_qpn;
  wire [IDX_W-1:0] flush_pi;
  wire offer_new_valid;
  wire [VDL_QPN_W-1:0] offer_new_qpn;
  wire offer_new_slot;
  wire prep_slot;
  wire prep_ahead;
  wire done_slot;
  wire done_past;
  wire done_stale;
  wire offer_retx_valid;
  wire [VDL_QPN_W-1:0] offer_retx_qpn;
  wire drop_valid;
  wire [VDL_QPN_W-1:0] drop_qpn;
  wire store_wr_en;
  wire [VDL_QPN_W+1:0] store_wr_addr;
  wire [SQ_WQE_W-1:0] store_wr_data;
  wire reread_wr_en;
  wire [VDL_QPN_W-1:0] reread_wr_addr;
  wire [SQ_WQE_W-1:0] reread_wr_data;
  wire row_wr_en;
  wire [VDL_QPN_W+1:0] row_wr_addr;
  wire [SQ_PR_W-1:0] row_wr_data;
  wire msg_wr_valid;
  wire prep_flush;
  wire entry_valid;
  wire [VDL_QPN_W-1:0] entry_qpn;
  wire [SQ_MT_W-1:0] entry_data;
  wire entry_room;
  wire [VDL_QPN_W-1:0] msg_wr_qpn;
  wire [SQ_MT_W-1:0] msg_wr_data;
  wire resent_valid;
  wire [VDL_QPN_W-1:0] resent_qpn;
  wire retx_op_valid;
  wire retx_op_ready;
  wire [VDL_QPN_W-1:0] retx_op_qpn;
  wire retx_rsp_valid;
  wire [VDL_QPN_W-1:0] retx_rsp_qpn;
  wire retx_rsp_ok;
  wire [VDL_CTX_RES_W-1:0] retx_rsp_res;
  wire lookup_valid;
  wire lookup_ready;
  wire [VDL_QPN_W-1:0] lookup_qpn;
  wire [VDL_PSN_W-1:0] lookup_psn;
  wire found_valid;
  wire found_hit;
  wire [VDL_QPN_W-1:0] found_qpn;
  wire [IDX_W-1:0] found_index;
  wire [VDL_PSN_W-1:0] found_first;
  wire [VDL_MSN_W-1:0] found_msn;
  wire reread_valid;
  wire reread_ready;
  wire [VDL_QPN_W-1:0] reread_qpn;
  wire [IDX_W-1:0] reread_index;
  wire retx_prep_valid;
  wire retx_prep_ready;
  wire [VDL_QPN_W-1:0] retx_prep_qpn;
  wire [IDX_W-1:0] retx_prep_index;
  wire [VDL_LEN_W-1:0] retx_prep_offset;
  wire [VDL_MTU_W-1:0] retx_prep_mtu;
  wire [VDL_PSN_W-1:0] retx_prep_psn;
  wire [VDL_MSN_W-1:0] retx_prep_msn;
  wire err_valid;
  wire [VDL_QPN_W-1:0] err_qpn;
  wire err_ready;
  wire err_resend;
  wire [VDL_PSN_W-1:0] err_psn;
  wire [VDL_COUNT_W-1:0] issued_count;
  wire issued_stale;
  wire row_wr_epoch;
  wire refresh_valid;
  wire refresh_ready;
  wire [VDL_QPN_W-1:0] refresh_qpn;
  wire [VDL_WQE_IDX_W-1:0] refresh_index;
  wire [VDL_LEN_W-1:0] refresh_offset;
  wire [VDL_MTU_W-1:0] refresh_mtu;
  wire [VDL_PSN_W-1:0] refresh_psn;
  wire [VDL_MSN_W-1:0] refresh_msn;
  wire [SQ_PR_SAVED_W-1:0] refresh_row;
  wire done_refresh;
  wire prep_retx_ready;

  // Stale retransmissions go ahead of new steps into preparation.
  assign refresh_ready   = prep_retx_ready && refresh_valid;
  assign retx_prep_ready = prep_retx_ready && !refresh_valid;
  wire rdrow_wr_en;
  wire [SQ_RJ_W-1:0] rdrow_wr_job;
  wire [VDL_QPN_W-1:0] rdrow_wr_qpn;
  wire [SQ_PR_W-1:0] rdrow_wr_data;
  wire rdsent_valid;
  wire [SQ_RJ_W-1:0] rdsent_job;
  wire rdsent_ok;
  wire retract_valid;
  wire [VDL_QPN_W-1:0] retract_qpn;
  wire rdwithdraw_valid;
  wire [VDL_QPN_W-1:0] rdwithdraw_qpn;
  wire job_err_valid;
  wire job_err_ready;
  wire [VDL_QPN_W-1:0] job_err_qpn;
  wire [VDL_ST_W-1:0] job_err_cause;
  wire [VDL_PSN_W-1:0] job_err_psn;
  wire prep_mpt_valid;
  wire prep_mpt_ready;
  wire [VDL_KEY_W-1:0] prep_mpt_key;
  wire [VDL_PD_W-1:0] prep_mpt_pd;
  wire [VDL_ADDR_W-1:0] prep_mpt_va;
  wire [VDL_DMA_LEN_W-1:0] prep_mpt_len;
  wire [VDL_ACCESS_W-1:0] prep_mpt_access;
  wire [VDL_TAG_W-1:0] prep_mpt_tag;
  wire [VDL_QPN_W-1:0] prep_mpt_qpn;
  wire job_mpt_valid;
  wire job_mpt_ready;
  wire [VDL_KEY_W-1:0] job_mpt_key;
  wire [VDL_PD_W-1:0] job_mpt_pd;
  wire [VDL_ADDR_W-1:0] job_mpt_va;
  wire [VDL_DMA_LEN_W-1:0] job_mpt_len;
  wire [VDL_ACCESS_W-1:0] job_mpt_access;
  wire [VDL_TAG_W-1:0] job_mpt_tag;
  wire [VDL_QPN_W-1:0] job_mpt_qpn;

  assign sq_host_db_ready = unit_ready && main_db_ready;
  assign done_ready = done_retx || main_prepared_ready;

  // Epoch of each READ-response translation, by job
  reg [SQ_RJ_NUM-1:0] job_epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_epoch <= {SQ_RJ_NUM{1'b0}};
    end else if (mpt_sq_rsp_valid && mpt_sq_rsp_tag[VDL_TAG_W-1]) begin
      job_epoch[mpt_sq_rsp_tag[SQ_RJ_W-1:0]] <= mpt_sq_epoch;
    end
  end

  // READ placement fences
  // Responses of one QP are placed in arrival order, which need not be PSN order, while the
  // completion side keeps only the newest fence of a QP. We therefore pass on each fence with
  // the highest response PSN seen so far, so a late response never moves the fence back. Its
  // sequence number is newer than every earlier one, so it covers those responses as well.
  reg fence_valid_f1;
  reg [VDL_QPN_W-1:0] fence_qpn_f1;
  reg [VDL_PSN_W-1:0] fence_psn_f1;
  reg [VDL_WSEQ_W-1:0] fence_seq_f1;
  reg fence_written;
  reg [VDL_QPN_W-1:0] fence_written_qpn;
  reg [VDL_PSN_W-1:0] fence_written_psn;
  reg fence_out_valid;
  reg [VDL_QPN_W-1:0] fence_out_qpn;
  reg [VDL_PSN_W-1:0] fence_out_psn;
  reg [VDL_WSEQ_W-1:0] fence_out_seq;
  reg fence_clear_pending;
  reg [VDL_QPN_W-1:0] fence_clear_qpn;
  wire [VDL_PSN_W:0] fence_high_rd;
  wire fence_forward = fence_written && fence_written_qpn == fence_qpn_f1;
  wire fence_high_valid = fence_forward || fence_high_rd[VDL_PSN_W];
  wire [VDL_PSN_W-1:0] fence_high_psn = fence_forward ? fence_written_psn :
      fence_high_rd[VDL_PSN_W-1:0];
  wire [VDL_PSN_W-1:0] fence_ahead = fence_psn_f1 - fence_high_psn;
  wire [VDL_PSN_W-1:0] fence_new_psn = !fence_high_valid || !fence_ahead[VDL_PSN_W-1] ?
      fence_psn_f1 : fence_high_psn;
  wire fence_clear_now = sweep_active || (fence_clear_pending && !fence_valid_f1);

  vdl_ram_1r1w #(
      .WIDTH (VDL_PSN_W + 1),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_fence_high (
      .clk    (clk),
      .wr_en  (fence_valid_f1 || fence_clear_now),
      .wr_addr(fence_valid_f1 ? fence_qpn_f1 : sweep_active ? sweep_qpn : fence_clear_qpn),
      .wr_data(fence_valid_f1 ? {1'b1, fence_new_psn} : {(VDL_PSN_W + 1) {1'b0}}),
      .rd_en  (rxo_sq_rdfence_valid),
      .rd_addr(rxo_sq_rdfence_qpn),
      .rd_data(fence_high_rd)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_f1 <= 1'b0;
      fence_qpn_f1 <= {VDL_QPN_W{1'b0}};
      fence_psn_f1 <= {VDL_PSN_W{1'b0}};
      fence_seq_f1 <= {VDL_WSEQ_W{1'b0}};
      fence_written <= 1'b0;
      fence_written_qpn <= {VDL_QPN_W{1'b0}};
      fence_written_psn <= {VDL_PSN_W{1'b0}};
      fence_out_valid <= 1'b0;
      fence_out_qpn <= {VDL_QPN_W{1'b0}};
      fence_out_psn <= {VDL_PSN_W{1'b0}};
      fence_out_seq <= {VDL_WSEQ_W{1'b0}};
      fence_clear_pending <= 1'b0;
      fence_clear_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      fence_valid_f1 <= rxo_sq_rdfence_valid;
      fence_qpn_f1 <= rxo_sq_rdfence_qpn;
      fence_psn_f1 <= rxo_sq_rdfence_psn;
      fence_seq_f1 <= rxo_sq_rdfence_seq;
      fence_written <= fence_valid_f1;
      fence_written_qpn <= fence_qpn_f1;
      fence_written_psn <= fence_new_psn;
      fence_out_valid <= fence_valid_f1;
      fence_out_qpn <= fence_qpn_f1;
      fence_out_psn <= fence_new_psn;
      fence_out_seq <= fence_seq_f1;
      if (ring_setup) begin
        fence_clear_pending <= 1'b1;
        fence_clear_qpn <= host_qp_wr_qpn;
      end else if (fence_clear_now) begin
        fence_clear_pending <= 1'b0;
      end
    end
  end

  // State loop
  vdl_sq_main u_main (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_active(sweep_active),
      .sweep_qpn(sweep_qpn),
      .cfg_valid(ring_setup || cfg_basic),
      .cfg_qpn(host_qp_wr_qpn),
      .cfg_sq(cfg_sq),
      .cfg_basic(cfg_basic),
      .cfg_restart(cfg_restart),
      .cfg_log(cfg_log),
      .cfg_mtu(cfg_mtu),
      .issued_valid(issued_valid),
      .issued_ready(issued_ready),
      .issued_qpn(issued_qpn),
      .issued_ok(issued_ok),
      .issued_last(issued_last),
      .issued_count(issued_count),
      .issued_stale(issued_stale),
      .applied_valid(issued_applied_valid),
      .applied_qpn(issued_applied_qpn),
      .prepared_valid(done_valid && !done_retx),
      .prepared_ready(main_prepared_ready),
      .prepared_qpn(done_qpn),
      .prepared_ok(done_ok),
      .prepared_slot(done_slot),
      .prepared_past(done_past),
      .prepared_stale(done_stale),
      .fetched_valid(fetched_valid),
      .fetched_ready(fetched_ready),
      .fetched_qpn(fetched_qpn),
      .fetched_count(fetched_count),
      .fetched_err(fetched_err),
      .fetched_stale(fetched_stale),
      .credit_valid(credit_valid),
      .credit_ready(credit_ready),
      .credit_qpn(credit_qpn),
      .credit_index(credit_index),
      .flushed_valid(flushed_valid),
      .flushed_ready(flushed_ready),
      .flushed_qpn(flushed_qpn),
      .flushed_index(flushed_index),
      .db_valid(host_sq_db_valid && unit_ready),
      .db_ready(main_db_ready),
      .db_qpn(host_sq_db_qpn),
      .db_pi(host_sq_db_pi),
      .kick_set_valid(error_set || reset_leave),
      .kick_set_qpn(ctx_upd_qpn),
      .error_vec(error_vec),
      .reset_vec(reset_vec),
      .busy_vec(issue_busy_vec | issue_owed_vec | retx_busy_vec),
      .probe_qpn(probe_qpn),
      .probe_busy(probe_busy),
      .fetch_room(fetch_room),
      .prep_room(prep_room),
      .flush_room(flush_room),
      .fetch_valid(fetch_valid),
      .fetch_qpn(fetch_qpn),
      .fetch_index(fetch_index),
      .fetch_count(fetch_count),
      .prep_valid(prep_valid),
      .prep_qpn(prep_qpn),
      .prep_index(prep_index),
      .prep_offset(prep_offset),
      .prep_mtu(prep_mtu),
      .prep_flush(prep_flush),
      .prep_slot(prep_slot),
      .prep_ahead(prep_ahead),
      .flush_valid(flush_valid),
      .flush_qpn(flush_qpn),
      .flush_pi(flush_pi),
      .offer_valid(offer_new_valid),
      .offer_qpn(offer_new_qpn),
      .offer_slot(offer_new_slot),
      .drained_valid(sq_ctx_drained_valid),
      .drained_qpn(sq_ctx_drained_qpn),
      .setup_valid(setup_valid),
      .setup_qpn(setup_qpn)
  );

  // WQE reads
  vdl_sq_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_sq),
      .cfg_qpn(host_qp_wr_qpn),
      .cfg_base({word_sq_hi, word_sq_lo}),
      .cfg_log(cfg_log),
      .setup_valid(setup_valid),
      .setup_qpn(setup_qpn),
      .req_valid(fetch_valid),
      .req_qpn(fetch_qpn),
      .req_index(fetch_index),
      .req_count(fetch_count),
      .req_room(fetch_room),
      .retx_valid(reread_valid),
      .retx_ready(reread_ready),
      .retx_qpn(reread_qpn),
      .retx_index(reread_index),
      .sq_dma_wqe_valid(sq_dma_wqe_valid),
      .sq_dma_wqe_addr(sq_dma_wqe_addr),
      .sq_dma_wqe_len(sq_dma_wqe_len),
      .sq_dma_wqe_qpn(sq_dma_wqe_qpn),
      .sq_dma_wqe_tag(sq_dma_wqe_tag),
      .dma_sq_wqe_ready(dma_sq_wqe_ready),
      .dma_sq_wqe_rd_valid(dma_sq_wqe_rd_valid),
      .dma_sq_wqe_rd_data(dma_sq_wqe_rd_data),
      .dma_sq_wqe_rd_last(dma_sq_wqe_rd_last),
      .dma_sq_wqe_rd_err(dma_sq_wqe_rd_err),
      .sq_dma_wqe_rd_ready(sq_dma_wqe_rd_ready),
      .store_wr_en(store_wr_en),
      .store_wr_addr(store_wr_addr),
      .store_wr_data(store_wr_data),
      .retx_wr_en(reread_wr_en),
      .retx_wr_addr(reread_wr_addr),
      .retx_wr_data(reread_wr_data),
      .fetched_valid(fetched_valid),
      .fetched_ready(fetched_ready),
      .fetched_qpn(fetched_qpn),
      .fetched_count(fetched_count),
      .fetched_err(fetched_err),
      .fetched_stale(fetched_stale),
      .refetched_valid(refetched_valid),
      .refetched_qpn(refetched_qpn),
      .refetched_err(refetched_err)
  );

  // Segmentation and translation
  vdl_sq_prep u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(cfg_basic),
      .pd_qpn(host_qp_wr_qpn),
      .pd_value(cfg_pd),
      .class_valid(cfg_basic),
      .class_qpn(host_qp_wr_qpn),
      .class_value(cfg_class),
      .setup_valid(setup_valid),
      .setup_qpn(setup_qpn),
      .restart_valid(cfg_restart),
      .restart_qpn(host_qp_wr_qpn),
      .store_wr_en(store_wr_en),
      .store_wr_addr(store_wr_addr),
      .store_wr_data(store_wr_data),
      .retx_wr_en(reread_wr_en),
      .retx_wr_addr(reread_wr_addr),
      .retx_wr_data(reread_wr_data),
      .new_valid(prep_valid),
      .new_qpn(prep_qpn),
      .new_index(prep_index),
      .new_offset(prep_offset),
      .new_mtu(prep_mtu),
      .new_flush(prep_flush),
      .new_slot(prep_slot),
      .new_ahead(prep_ahead),
      .new_room(prep_room),
      .retx_valid(refresh_valid || retx_prep_valid),
      .retx_ready(prep_retx_ready),
      .retx_qpn(refresh_valid ? refresh_qpn : retx_prep_qpn),
      .retx_index(refresh_valid ? refresh_index : retx_prep_index),
      .retx_offset(refresh_valid ? refresh_offset : retx_prep_offset),
      .retx_mtu(refresh_valid ? refresh_mtu : retx_prep_mtu),
      .retx_psn(refresh_valid ? refresh_psn : retx_prep_psn),
      .retx_msn(refresh_valid ? refresh_msn : retx_prep_msn),
      .retx_refresh(refresh_valid),
      .retx_row(refresh_row),
      .mpt_epoch(mpt_sq_epoch),
      .sq_mpt_req_valid(prep_mpt_valid),
      .sq_mpt_req_key(prep_mpt_key),
      .sq_mpt_req_pd(prep_mpt_pd),
      .sq_mpt_req_va(prep_mpt_va),
      .sq_mpt_req_len(prep_mpt_len),
      .sq_mpt_req_access(prep_mpt_access),
      .sq_mpt_req_tag(prep_mpt_tag),
      .sq_mpt_req_qpn(prep_mpt_qpn),
      .mpt_sq_req_ready(prep_mpt_ready),
      .mpt_sq_rsp_valid(mpt_sq_rsp_valid && !mpt_sq_rsp_tag[VDL_TAG_W-1]),
      .mpt_sq_rsp_tag(mpt_sq_rsp_tag),
      .mpt_sq_rsp_ok(mpt_sq_rsp_ok),
      .mpt_sq_rsp_pa0(mpt_sq_rsp_pa0),
      .mpt_sq_rsp_len0(mpt_sq_rsp_len0),
      .mpt_sq_rsp_pa1(mpt_sq_rsp_pa1),
      .row_wr_en(row_wr_en),
      .row_wr_addr(row_wr_addr),
      .row_wr_data(row_wr_data),
      .row_wr_epoch(row_wr_epoch),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_retx(done_retx),
      .done_refresh(done_refresh),
      .done_qpn(done_qpn),
      .done_ok(done_ok),
      .done_slot(done_slot),
      .done_past(done_past),
      .done_stale(done_stale),
      .retx_head_vec(retx_head_vec),
      .retx_tail_vec(retx_tail_vec),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_qpn(err_qpn),
      .err_resend(err_resend),
      .err_psn(err_psn),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_data(entry_data),
      .entry_room(entry_room)
  );

  // READ-response jobs
  vdl_sq_rdjob u_rdjob (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_basic),
      .cfg_qpn(host_qp_wr_qpn),
      .cfg_mtu(cfg_mtu),
      .cfg_pd(cfg_pd),
      .cfg_class(cfg_class),
      .error_vec(error_vec),
      .error_set_valid(error_set),
      .error_set_qpn(ctx_upd_qpn),
      .reset_valid(reset_set),
      .reset_qpn(ctx_upd_qpn),
      .exec_valid(rxo_sq_rdjob_exec_valid),
      .exec_qpn(rxo_sq_rdjob_exec_qpn),
      .avail(sq_rxo_rdjob_avail),
      .reserve(rxo_sq_rdjob_reserve),
      .release_slot(rxo_sq_rdjob_release),
      .free_valid(sq_rxo_rdjob_free_valid),
      .free_qpn(sq_rxo_rdjob_free_qpn),
      .job_valid(rxo_sq_rdjob_valid),
      .job_qpn(rxo_sq_rdjob_qpn),
      .job_psn(rxo_sq_rdjob_psn),
      .job_count(rxo_sq_rdjob_count),
      .job_addr(rxo_sq_rdjob_addr),
      .job_key(rxo_sq_rdjob_key),
      .job_offset(rxo_sq_rdjob_offset),
      .job_msg_len(rxo_sq_rdjob_msg_len),
      .job_sink_addr(rxo_sq_rdjob_sink_addr),
      .job_sink_key(rxo_sq_rdjob_sink_key),
      .job_ts(rxo_sq_rdjob_ts),
      .mpt_req_valid(job_mpt_valid),
      .mpt_req_ready(job_mpt_ready),
      .mpt_req_key(job_mpt_key),
      .mpt_req_pd(job_mpt_pd),
      .mpt_req_va(job_mpt_va),
      .mpt_req_len(job_mpt_len),
      .mpt_req_access(job_mpt_access),
      .mpt_req_tag(job_mpt_tag),
      .mpt_req_qpn(job_mpt_qpn),
      .mpt_rsp_valid(mpt_sq_rsp_valid && mpt_sq_rsp_tag[VDL_TAG_W-1]),
      .mpt_rsp_job(mpt_sq_rsp_tag[SQ_RJ_W-1:0]),
      .mpt_rsp_ok(mpt_sq_rsp_ok),
      .mpt_rsp_status(mpt_sq_rsp_status),
      .mpt_rsp_pa0(mpt_sq_rsp_pa0),
      .mpt_rsp_len0(mpt_sq_rsp_len0),
      .mpt_rsp_pa1(mpt_sq_rsp_pa1),
      .mpt_epoch(mpt_sq_epoch),
      .row_wr_en(rdrow_wr_en),
      .row_wr_job(rdrow_wr_job),
      .row_wr_qpn(rdrow_wr_qpn),
      .row_wr_data(rdrow_wr_data),
      .sent_valid(rdsent_valid),
      .sent_job(rdsent_job),
      .sent_ok(rdsent_ok),
      .retract_valid(retract_valid),
      .retract_qpn(retract_qpn),
      .withdraw_valid(rdwithdraw_valid),
      .withdraw_qpn(rdwithdraw_qpn),
      .err_valid(job_err_valid),
      .err_ready(job_err_ready),
      .err_qpn(job_err_qpn),
      .err_cause(job_err_cause),
      .err_psn(job_err_psn)
  );

  // Translation port
  // The port stays with the side whose request is waiting, so a request never changes under
  // the translation unit, and the sides take turns when both wait.
  reg mpt_owner_job;
  reg mpt_last_job;
  reg mpt_held;
  wire mpt_pick_job = job_mpt_valid && (!prep_mpt_valid || !mpt_last_job);
  wire mpt_select_job = mpt_held ? mpt_owner_job : mpt_pick_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpt_owner_job <= 1'b0;
      mpt_last_job <= 1'b0;
      mpt_held <= 1'b0;
    end else begin
      mpt_held <= sq_mpt_req_valid && !mpt_sq_req_ready;
      mpt_owner_job <= mpt_select_job;
      if (sq_mpt_req_valid && mpt_sq_req_ready) mpt_last_job <= mpt_select_job;
    end
  end

  assign sq_mpt_req_valid = mpt_select_job ? job_mpt_valid : prep_mpt_valid;
  assign sq_mpt_req_key = mpt_select_job ? job_mpt_key : prep_mpt_key;
  assign sq_mpt_req_pd = mpt_select_job ? job_mpt_pd : prep_mpt_pd;
  assign sq_mpt_req_va = mpt_select_job ? job_mpt_va : prep_mpt_va;
  assign sq_mpt_req_len = mpt_select_job ? job_mpt_len : prep_mpt_len;
  assign sq_mpt_req_access = mpt_select_job ? job_mpt_access : prep_mpt_access;
  assign sq_mpt_req_tag = mpt_select_job ? job_mpt_tag : prep_mpt_tag;
  assign sq_mpt_req_qpn = mpt_select_job ? job_mpt_qpn : prep_mpt_qpn;
  assign job_mpt_ready = mpt_select_job && mpt_sq_req_ready;
  assign prep_mpt_ready = !mpt_select_job && mpt_sq_req_ready;

  // Sink check failures wait in a vector, one bit per QP, since their pulses have no ready.
  // The QP table write of a move to RESET drops the QP's failure, waiting or loaded, and wins
  // over a pulse in its own cycle, which the receive side raised for the old connection.
  reg [VDL_NUM_QP-1:0] sink_err_vec;
  reg sink_err_valid;
  reg [VDL_QPN_W-1:0] sink_err_qpn;
  wire sink_err_ready;
  wire sink_err_found;
  wire [VDL_QPN_W-1:0] sink_err_next;
  wire sink_err_restart = cfg_restart && sink_err_valid && sink_err_qpn == host_qp_wr_qpn;
  wire sink_next_restart = cfg_restart && sink_err_next == host_qp_wr_qpn;
  wire sink_err_live = sink_err_valid && !sink_err_restart;
  wire sink_err_load = sink_err_found && !sink_next_restart &&
      (!sink_err_valid || sink_err_ready || sink_err_restart);

  vdl_pri_enc #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_sink_err_enc (
      .vec  (sink_err_vec),
      .found(sink_err_found),
      .index(sink_err_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_err_vec <= {VDL_NUM_QP{1'b0}};
      sink_err_valid <= 1'b0;
      sink_err_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      if (sink_err_load) sink_err_vec[sink_err_next] <= 1'b0;
      if (rxo_sq_rderr_valid) sink_err_vec[rxo_sq_rderr_qpn] <= 1'b1;
      if (cfg_restart) sink_err_vec[host_qp_wr_qpn] <= 1'b0;
      if (sink_err_load) begin
        sink_err_valid <= 1'b1;
        sink_err_qpn   <= sink_err_next;
      end else if (sink_err_ready || sink_err_restart) begin
        sink_err_valid <= 1'b0;
      end
    end
  end

  // Error requests
  // A send WQE and a READ-response sink fail as local protection. A READ-response source fails
  // as the request would have at the receive side, and its report asks the context for a
  // remote access NAK of the response's PSN. The request stays with its source until taken.
  localparam ERR_PREP = 2'd0;
  localparam ERR_JOB = 2'd1;
  localparam ERR_SINK = 2'd2;
  reg [1:0] err_owner;
  reg err_held;
  wire [1:0] err_pick = err_held ? err_owner : err_valid ? ERR_PREP :
      job_err_valid ? ERR_JOB : ERR_SINK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_owner <= ERR_PREP;
      err_held  <= 1'b0;
    end else begin
      err_owner <= err_pick;
      err_held  <= sq_ctx_err_valid && !ctx_sq_err_ready;
    end
  end

  assign sq_ctx_err_valid = err_pick == ERR_PREP ? err_valid :
      err_pick == ERR_JOB ? job_err_valid : sink_err_live;
  assign sq_ctx_err_qpn = err_pick == ERR_PREP ? err_qpn :
      err_pick == ERR_JOB ? job_err_qpn : sink_err_qpn;
  assign sq_ctx_err_cause = err_pick == ERR_JOB ? job_err_cause : VDL_ST_LOCAL_PROTECTION;
  assign sq_ctx_err_syn = err_pick == ERR_JOB ? VDL_SYN_REMOTE_ACCESS : VDL_SYN_NONE;
  assign sq_ctx_err_psn = err_pick == ERR_PREP ? err_psn : job_err_psn;
  assign sq_ctx_err_resend = err_pick == ERR_PREP && err_resend;
  assign err_ready = err_pick == ERR_PREP && ctx_sq_err_ready;
  assign job_err_ready = err_pick == ERR_JOB && ctx_sq_err_ready;
  assign sink_err_ready = err_pick == ERR_SINK && ctx_sq_err_ready;

  // Grants, transmit ops and descriptors
  // The prepared bits are cleared by the set-up pass of the state loop, not by the write
  // itself, because an offer from a pass ahead of it could otherwise set them again.
  vdl_sq_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .tmr_now_ts(tmr_now_ts),
      .row_wr_en(row_wr_en),
      .row_wr_addr(row_wr_addr),
      .row_wr_data(row_wr_data),
      .row_wr_epoch(row_wr_epoch),
      .mpt_epoch(mpt_sq_epoch),
      .old_busy(sq_mpt_old_busy),
      .pl_done_valid(dma_sq_pl_rd_valid && dma_sq_pl_rd_last && sq_dma_pl_rd_ready),
      .pl_done_tag(dma_sq_pl_rd_tag),
      .refresh_valid(refresh_valid),
      .refresh_ready(refresh_ready),
      .refresh_qpn(refresh_qpn),
      .refresh_index(refresh_index),
      .refresh_offset(refresh_offset),
      .refresh_mtu(refresh_mtu),
      .refresh_psn(refresh_psn),
      .refresh_msn(refresh_msn),
      .refresh_row(refresh_row),
      .refresh_offer_valid(done_valid && done_refresh && done_ok && !error_vec[done_qpn]),
      .refresh_offer_qpn(done_qpn),
      .rdrow_wr_en(rdrow_wr_en),
      .rdrow_wr_job(rdrow_wr_job),
      .rdrow_wr_qpn(rdrow_wr_qpn),
      .rdrow_wr_data(rdrow_wr_data),
      .rdrow_wr_epoch(job_epoch[rdrow_wr_job]),
      .rdsent_valid(rdsent_valid),
      .rdsent_job(rdsent_job),
      .rdsent_ok(rdsent_ok),
      .retract_valid(retract_valid),
      .retract_qpn(retract_qpn),
      .rdclear_valid(reset_set || rdwithdraw_valid),
      .rdclear_qpn(reset_set ? ctx_upd_qpn : rdwithdraw_qpn),
      .error_vec(error_vec),
      .upd_valid(ctx_upd_valid),
      .upd_qpn(ctx_upd_qpn),
      .upd_una(ctx_upd_una),
      .upd_next_psn(ctx_upd_next_psn),
      .grant_valid(sched_sq_grant_valid),
      .grant_qpn(sched_sq_grant_qpn),
      .grant_kind(sched_sq_grant_kind),
      .retx_req_valid(retx_op_valid),
      .retx_req_ready(retx_op_ready),
      .retx_req_qpn(retx_op_qpn),
      .retx_rsp_valid(retx_rsp_valid),
      .retx_rsp_qpn(retx_rsp_qpn),
      .retx_rsp_ok(retx_rsp_ok),
      .retx_rsp_res(retx_rsp_res),
      .sq_ctx_req_valid(sq_ctx_req_valid),
      .sq_ctx_req_qpn(sq_ctx_req_qpn),
      .sq_ctx_req_op(sq_ctx_req_op),
      .sq_ctx_req_arg(sq_ctx_req_arg),
      .sq_ctx_req_tag(sq_ctx_req_tag),
      .ctx_sq_req_ready(ctx_sq_req_ready),
      .ctx_sq_rsp_valid(ctx_sq_rsp_valid),
      .ctx_sq_rsp_qpn(ctx_sq_rsp_qpn),
      .ctx_sq_rsp_ok(ctx_sq_rsp_ok),
      .ctx_sq_rsp_res(ctx_sq_rsp_res),
      .ctx_sq_rsp_tag(ctx_sq_rsp_tag),
      .offer_new_valid(offer_new_valid),
      .offer_new_qpn(offer_new_qpn),
      .offer_new_slot(offer_new_slot),
      .offer_retx_valid(offer_retx_valid),
      .offer_retx_qpn(offer_retx_qpn),
      .clear_valid(setup_valid),
      .clear_qpn(setup_qpn),
      .drop_valid(drop_valid),
      .drop_qpn(drop_qpn),
      .sq_sched_prep_valid(sq_sched_prep_valid),
      .sq_sched_prep_qpn(sq_sched_prep_qpn),
      .sq_sched_prep_new(sq_sched_prep_new),
      .sq_sched_prep_retx(sq_sched_prep_retx),
      .sq_sched_prep_rdresp(sq_sched_prep_rdresp),
      .sq_sched_prep_bytes(sq_sched_prep_bytes),
      .sq_sched_prep_end(sq_sched_prep_end),
      .sq_sched_charge_valid(sq_sched_charge_valid),
      .sq_sched_charge_qpn(sq_sched_charge_qpn),
      .sq_sched_charge_class(sq_sched_charge_class),
      .sq_sched_charge_bytes(sq_sched_charge_bytes),
      .sq_sched_backlog(sq_sched_backlog),
      .sq_sched_room(sq_sched_room),
      .sq_dma_pl_valid(sq_dma_pl_valid),
      .sq_dma_pl_addr(sq_dma_pl_addr),
      .sq_dma_pl_len(sq_dma_pl_len),
      .sq_dma_pl_qpn(sq_dma_pl_qpn),
      .sq_dma_pl_tag(sq_dma_pl_tag),
      .dma_sq_pl_ready(dma_sq_pl_ready),
      .sq_txb_desc_valid(sq_txb_desc_valid),
      .sq_txb_desc_qpn(sq_txb_desc_qpn),
      .sq_txb_desc_opcode(sq_txb_desc_opcode),
      .sq_txb_desc_flags(sq_txb_desc_flags),
      .sq_txb_desc_psn(sq_txb_desc_psn),
      .sq_txb_desc_msn(sq_txb_desc_msn),
      .sq_txb_desc_offset(sq_txb_desc_offset),
      .sq_txb_desc_msg_len(sq_txb_desc_msg_len),
      .sq_txb_desc_raddr(sq_txb_desc_raddr),
      .sq_txb_desc_rkey(sq_txb_desc_rkey),
      .sq_txb_desc_imm(sq_txb_desc_imm),
      .sq_txb_desc_ts(sq_txb_desc_ts),
      .sq_txb_desc_sink_addr(sq_txb_desc_sink_addr),
      .sq_txb_desc_sink_key(sq_txb_desc_sink_key),
      .sq_txb_desc_pay_len(sq_txb_desc_pay_len),
      .sq_txb_desc_seg_count(sq_txb_desc_seg_count),
      .sq_txb_desc_seg0_len(sq_txb_desc_seg0_len),
      .sq_txb_desc_class(sq_txb_desc_class),
      .txb_sq_desc_ready(txb_sq_desc_ready),
      .txb_sq_frame_done(txb_obs_evt_valid && txb_obs_evt_id == VDL_EVT_TX_PACKET),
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
      .txb_sq_pl_rd_ready(txb_sq_pl_rd_ready),
      .sq_tmr_arm_valid(sq_tmr_arm_valid),
      .sq_tmr_arm_qpn(sq_tmr_arm_qpn),
      .msg_wr_valid(msg_wr_valid),
      .msg_wr_qpn(msg_wr_qpn),
      .msg_wr_data(msg_wr_data),
      .issued_valid(issued_valid),
      .issued_ready(issued_ready),
      .issued_qpn(issued_qpn),
      .issued_ok(issued_ok),
      .issued_last(issued_last),
      .issued_count(issued_count),
      .issued_stale(issued_stale),
      .applied_valid(issued_applied_valid),
      .applied_qpn(issued_applied_qpn),
      .resent_valid(resent_valid),
      .resent_qpn(resent_qpn),
      .busy_vec(issue_busy_vec),
      .owed_vec(issue_owed_vec),
      .probe_qpn(probe_qpn),
      .probe_busy(probe_busy),
      .retx_head_vec(retx_head_vec),
      .retx_tail_vec(retx_tail_vec)
  );

  // Message table and completions
  // A transfer error taken while the QP is in RESET belongs to the old connection and is
  // dropped by the context, so its flush mark also goes when the QP enters INIT.
  vdl_sq_cmpl u_cmpl (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_active(sweep_active),
      .sweep_qpn(sweep_qpn),
      .cfg_valid(ring_setup),
      .cfg_qpn(host_qp_wr_qpn),
      .cfg_sq(ring_setup),
      .cq_valid(cfg_basic),
      .cq_qpn(host_qp_wr_qpn),
      .cq_value(cfg_cq),
      .msg_wr_valid(msg_wr_valid),
      .msg_wr_qpn(msg_wr_qpn),
      .msg_wr_data(msg_wr_data),
      .entry_valid(entry_valid),
      .entry_qpn(entry_qpn),
      .entry_data(entry_data),
      .entry_room(entry_room),
      .upd_valid(ctx_upd_valid),
      .upd_qpn(ctx_upd_qpn),
      .upd_una(ctx_upd_una),
      .error_vec(error_vec),
      .reset_valid(reset_set || init_set),
      .reset_qpn(ctx_upd_qpn),
      .dma_err_valid(dma_err_valid),
      .dma_err_qpn(dma_err_qpn),
      .dma_err_ready(dma_err_ready),
      .dma_wr_done_seq(dma_wr_done_seq),
      .rdfence_valid(fence_out_valid),
      .rdfence_qpn(fence_out_qpn),
      .rdfence_psn(fence_out_psn),
      .rdfence_seq(fence_out_seq),
      .flush_valid(flush_valid),
      .flush_qpn(flush_qpn),
      .flush_pi(flush_pi),
      .flush_room(flush_room),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup_qpn(lookup_qpn),
      .lookup_psn(lookup_psn),
      .found_valid(found_valid),
      .found_hit(found_hit),
      .found_qpn(found_qpn),
      .found_index(found_index),
      .found_first(found_first),
      .found_msn(found_msn),
      .credit_valid(credit_valid),
      .credit_ready(credit_ready),
      .credit_qpn(credit_qpn),
      .credit_index(credit_index),
      .sq_host_cqe_valid(sq_host_cqe_valid),
      .sq_host_cqe_cq(sq_host_cqe_cq),
      .sq_host_cqe_qpn(sq_host_cqe_qpn),
      .sq_host_cqe_opcode(sq_host_cqe_opcode),
      .sq_host_cqe_status(sq_host_cqe_status),
      .sq_host_cqe_wqe_index(sq_host_cqe_wqe_index),
      .sq_host_cqe_byte_len(sq_host_cqe_byte_len),
      .sq_host_cqe_imm(sq_host_cqe_imm),
      .sq_host_cqe_fence(sq_host_cqe_fence),
      .host_sq_cqe_ready(host_sq_cqe_ready),
      .flushed_valid(flushed_valid),
      .flushed_ready(flushed_ready),
      .flushed_qpn(flushed_qpn),
      .flushed_index(flushed_index)
  );

  // Retransmissions
  vdl_sq_retx u_retx (
      .clk(clk),
      .rst_n(rst_n),
      .mtu_valid(cfg_basic),
      .mtu_qpn(host_qp_wr_qpn),
      .mtu_value(cfg_mtu),
      .clear_valid(ring_setup),
      .clear_qpn(host_qp_wr_qpn),
      .upd_valid(ctx_upd_valid),
      .upd_qpn(ctx_upd_qpn),
      .upd_retx_pending(ctx_upd_retx_pending),
      .rts_vec(rts_vec),
      .error_vec(error_vec),
      .error_set_valid(error_set),
      .error_set_qpn(ctx_upd_qpn),
      .op_valid(retx_op_valid),
      .op_ready(retx_op_ready),
      .op_qpn(retx_op_qpn),
      .op_rsp_valid(retx_rsp_valid),
      .op_rsp_qpn(retx_rsp_qpn),
      .op_rsp_ok(retx_rsp_ok),
      .op_rsp_res(retx_rsp_res),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup_qpn(lookup_qpn),
      .lookup_psn(lookup_psn),
      .found_valid(found_valid),
      .found_hit(found_hit),
      .found_qpn(found_qpn),
      .found_index(found_index),
      .found_first(found_first),
      .found_msn(found_msn),
      .reread_valid(reread_valid),
      .reread_ready(reread_ready),
      .reread_qpn(reread_qpn),
      .reread_index(reread_index),
      .refetched_valid(refetched_valid),
      .refetched_qpn(refetched_qpn),
      .refetched_err(refetched_err),
      .prep_valid(retx_prep_valid),
      .prep_ready(retx_prep_ready),
      .prep_qpn(retx_prep_qpn),
      .prep_index(retx_prep_index),
      .prep_offset(retx_prep_offset),
      .prep_mtu(retx_prep_mtu),
      .prep_psn(retx_prep_psn),
      .prep_msn(retx_prep_msn),
      .done_valid(done_valid && done_retx && !done_refresh),
      .done_qpn(done_qpn),
      .done_ok(done_ok),
      .offer_valid(offer_retx_valid),
      .offer_qpn(offer_retx_qpn),
      .drop_valid(drop_valid),
      .drop_qpn(drop_qpn),
      .resent_valid(resent_valid),
      .resent_qpn(resent_qpn),
      .busy_vec(retx_busy_vec)
  );

  // Counter events
  // Every retransmission handed to vdl_txb is sent as event 2, and vdl_obs moves it to the
  // cause of the QP's last marking.
  assign sq_obs_evt_valid = sq_txb_desc_valid && txb_sq_desc_ready &&
      sq_txb_desc_flags[VDL_FLAG_RETX];
  assign sq_obs_evt_id = VDL_EVT_RETX_DUPACK;
  assign sq_obs_evt_qpn = sq_txb_desc_qpn;
  assign sq_obs_evt_bytes = {VDL_CHARGE_W{1'b0}};

endmodule
