// Receive placement and completion.
// Request packets and READ responses are resolved to a target (translation, or receive WQE and
// translation), run through the RX_REQ context op and placed in op order through the placement
// write client. Receive completions leave in message order once EPSN has passed the message,
// each fenced by the newest placement write once the packet that moved EPSN past it is placed.
// READ requests become READ jobs in vdl_sq.
module vdl_rxo (
    clk,
    rst_n,
    rxo_ctx_drained_valid,
    rxo_ctx_drained_qpn,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    host_rxo_db_valid,
    host_rxo_db_qpn,
    host_rxo_db_pi,
    rxo_host_db_ready,
    rxo_host_cqe_valid,
    rxo_host_cqe_cq,
    rxo_host_cqe_qpn,
    rxo_host_cqe_opcode,
    rxo_host_cqe_status,
    rxo_host_cqe_wqe_index,
    rxo_host_cqe_byte_len,
    rxo_host_cqe_imm,
    rxo_host_cqe_fence,
    host_rxo_cqe_ready,
    rxo_ctx_req_valid,
    rxo_ctx_req_qpn,
    rxo_ctx_req_op,
    rxo_ctx_req_arg,
    rxo_ctx_req_tag,
    ctx_rxo_req_ready,
    ctx_rxo_rsp_valid,
    ctx_rxo_rsp_qpn,
    ctx_rxo_rsp_op,
    ctx_rxo_rsp_ok,
    ctx_rxo_rsp_res,
    ctx_rxo_rsp_tag,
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
    ctx_loss_rsp_valid,
    ctx_loss_rsp_op,
    rxo_dma_rwqe_valid,
    rxo_dma_rwqe_addr,
    rxo_dma_rwqe_len,
    rxo_dma_rwqe_qpn,
    rxo_dma_rwqe_tag,
    dma_rxo_rwqe_ready,
    dma_rxo_rwqe_rd_valid,
    dma_rxo_rwqe_rd_data,
    dma_rxo_rwqe_rd_first,
    dma_rxo_rwqe_rd_last,
    dma_rxo_rwqe_rd_err,
    dma_rxo_rwqe_rd_tag,
    rxo_dma_rwqe_rd_ready,
    rxo_dma_pw_valid,
    rxo_dma_pw_addr,
    rxo_dma_pw_len,
    rxo_dma_pw_qpn,
    dma_rxo_pw_ready,
    dma_rxo_pw_seq,
    rxo_dma_pw_data_valid,
    rxo_dma_pw_data,
    rxo_dma_pw_data_last,
    dma_rxo_pw_data_ready,
    dma_wr_done_seq,
    dma_ctx_err_valid,
    dma_ctx_err_qpn,
    ctx_dma_err_ready,
    rxo_mpt_req_valid,
    rxo_mpt_req_key,
    rxo_mpt_req_pd,
    rxo_mpt_req_va,
    rxo_mpt_req_len,
    rxo_mpt_req_access,
    rxo_mpt_req_tag,
    rxo_mpt_req_qpn,
    rxo_mpt_free_valid,
    rxo_mpt_free_tag,
    rxo_mpt_fence,
    mpt_rxo_req_ready,
    mpt_rxo_rsp_valid,
    mpt_rxo_rsp_tag,
    mpt_rxo_rsp_ok,
    mpt_rxo_rsp_status,
    mpt_rxo_rsp_pa0,
    mpt_rxo_rsp_len0,
    mpt_rxo_rsp_pa1,
    rxp_rxo_pkt_valid,
    rxp_rxo_pkt_qpn,
    rxp_rxo_pkt_opcode,
    rxp_rxo_pkt_flags,
    rxp_rxo_pkt_psn,
    rxp_rxo_pkt_msn,
    rxp_rxo_pkt_offset,
    rxp_rxo_pkt_msg_len,
    rxp_rxo_pkt_raddr,
    rxp_rxo_pkt_rkey,
    rxp_rxo_pkt_imm,
    rxp_rxo_pkt_ts,
    rxp_rxo_pkt_sink_addr,
    rxp_rxo_pkt_sink_key,
    rxp_rxo_pkt_pay_len,
    rxp_rxo_pkt_handle,
    rxo_rxp_pkt_ready,
    rxo_rxp_rd_valid,
    rxo_rxp_rd_handle,
    rxo_rxp_free_valid,
    rxo_rxp_free_handle,
    rxp_rxo_rd_ready,
    rxp_rxo_data_valid,
    rxp_rxo_data,
    rxp_rxo_data_last,
    rxo_rxp_data_ready,
    rxo_loss_ackq_valid,
    rxo_loss_ackq_qpn,
    rxo_loss_park_valid,
    rxo_loss_park_qpn,
    rxo_loss_job_freed,
    rxo_loss_job_released,
    rxo_loss_rdresp_valid,
    rxo_loss_rdresp_qpn,
    rxo_loss_rdresp_psn,
    rxo_loss_rdresp_echo_ts,
    loss_rxo_rdresp_ready,
    rxo_tmr_arm_valid,
    rxo_tmr_arm_qpn,
    rxo_tmr_arm_ticks,
    sq_rxo_rdjob_avail,
    rxo_sq_rdjob_reserve,
    sq_rxo_rdjob_free_valid,
    sq_rxo_rdjob_free_qpn,
    rxo_sq_rdjob_release,
    rxo_sq_rdjob_exec_valid,
    rxo_sq_rdjob_exec_qpn,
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
    rxo_obs_evt_valid,
    rxo_obs_evt_id,
    rxo_obs_evt_qpn,
    rxo_obs_evt_bytes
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

  // Drain reports
  output wire rxo_ctx_drained_valid;
  output wire [VDL_QPN_W-1:0] rxo_ctx_drained_qpn;

  // Init sweep
  input wire ctx_init_done;

  // Time base
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  input wire tmr_tick;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;

  // RQ doorbells
  input wire host_rxo_db_valid;
  input wire [VDL_QPN_W-1:0] host_rxo_db_qpn;
  input wire [VDL_WQE_IDX_W-1:0] host_rxo_db_pi;
  output wire rxo_host_db_ready;

  // Completions from rxo
  output wire rxo_host_cqe_valid;
  output wire [VDL_CQ_W-1:0] rxo_host_cqe_cq;
  output wire [VDL_QPN_W-1:0] rxo_host_cqe_qpn;
  output wire [VDL_COP_W-1:0] rxo_host_cqe_opcode;
  output wire [VDL_ST_W-1:0] rxo_host_cqe_status;
  output wire [VDL_WQE_IDX_W-1:0] rxo_host_cqe_wqe_index;
  output wire [VDL_LEN_W-1:0] rxo_host_cqe_byte_len;
  output wire [VDL_IMM_W-1:0] rxo_host_cqe_imm;
  output wire [VDL_WSEQ_W-1:0] rxo_host_cqe_fence;
  input wire host_rxo_cqe_ready;

  // Receive client
  output wire rxo_ctx_req_valid;
  output wire [VDL_QPN_W-1:0] rxo_ctx_req_qpn;
  output wire [VDL_OP_W-1:0] rxo_ctx_req_op;
  output wire [VDL_CTX_ARG_W-1:0] rxo_ctx_req_arg;
  output wire [VDL_TAG_W-1:0] rxo_ctx_req_tag;
  input wire ctx_rxo_req_ready;
  input wire ctx_rxo_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_rxo_rsp_qpn;
  input wire [VDL_OP_W-1:0] ctx_rxo_rsp_op;
  input wire ctx_rxo_rsp_ok;
  input wire [VDL_CTX_RES_W-1:0] ctx_rxo_rsp_res;
  input wire [VDL_TAG_W-1:0] ctx_rxo_rsp_tag;

  // Context updates
  input wire ctx_upd_valid;
  input wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  input wire [VDL_QPS_W-1:0] ctx_upd_state;
  input wire [VDL_CLASS_W-1:0] ctx_upd_class;
  input wire ctx_upd_window_open;
  input wire ctx_upd_retx_pending;
  input wire [VDL_PSN_W-1:0] ctx_upd_una;
  input wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  input wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  input wire ctx_upd_to_error;
  input wire [VDL_ST_W-1:0] ctx_upd_err_cause;

  // Results of the ACK path's ops, of which READ response reports end our hold
  input wire ctx_loss_rsp_valid;
  input wire [VDL_OP_W-1:0] ctx_loss_rsp_op;

  // Receive WQE fetch
  output wire rxo_dma_rwqe_valid;
  output wire [VDL_ADDR_W-1:0] rxo_dma_rwqe_addr;
  output wire [VDL_DMA_LEN_W-1:0] rxo_dma_rwqe_len;
  output wire [VDL_QPN_W-1:0] rxo_dma_rwqe_qpn;
  output wire [VDL_TAG_W-1:0] rxo_dma_rwqe_tag;
  input wire dma_rxo_rwqe_ready;
  input wire dma_rxo_rwqe_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_rxo_rwqe_rd_data;
  input wire dma_rxo_rwqe_rd_first;
  input wire dma_rxo_rwqe_rd_last;
  input wire dma_rxo_rwqe_rd_err;
  input wire [VDL_TAG_W-1:0] dma_rxo_rwqe_rd_tag;
  output wire rxo_dma_rwqe_rd_ready;

  // Placement writes
  output wire rxo_dma_pw_valid;
  output wire [VDL_ADDR_W-1:0] rxo_dma_pw_addr;
  output wire [VDL_DMA_LEN_W-1:0] rxo_dma_pw_len;
  output wire [VDL_QPN_W-1:0] rxo_dma_pw_qpn;
  input wire dma_rxo_pw_ready;
  input wire [VDL_WSEQ_W-1:0] dma_rxo_pw_seq;
  output wire rxo_dma_pw_data_valid;
  output wire [VDL_DATA_W-1:0] rxo_dma_pw_data;
  output wire rxo_dma_pw_data_last;
  input wire dma_rxo_pw_data_ready;

  // Write fence
  input wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // Transfer errors on their way to the context
  input wire dma_ctx_err_valid;
  input wire [VDL_QPN_W-1:0] dma_ctx_err_qpn;
  input wire ctx_dma_err_ready;

  // Translation for rxo
  output wire rxo_mpt_req_valid;
  output wire [VDL_KEY_W-1:0] rxo_mpt_req_key;
  output wire [VDL_PD_W-1:0] rxo_mpt_req_pd;
  output wire [VDL_ADDR_W-1:0] rxo_mpt_req_va;
  output wire [VDL_DMA_LEN_W-1:0] rxo_mpt_req_len;
  output wire [VDL_ACCESS_W-1:0] rxo_mpt_req_access;
  output wire [VDL_TAG_W-1:0] rxo_mpt_req_tag;
  output wire [VDL_QPN_W-1:0] rxo_mpt_req_qpn;
  output wire rxo_mpt_free_valid;
  output wire [VDL_TAG_W-1:0] rxo_mpt_free_tag;
  output wire [VDL_WSEQ_W-1:0] rxo_mpt_fence;
  input wire mpt_rxo_req_ready;
  input wire mpt_rxo_rsp_valid;
  input wire [VDL_TAG_W-1:0] mpt_rxo_rsp_tag;
  input wire mpt_rxo_rsp_ok;
  input wire [VDL_ST_W-1:0] mpt_rxo_rsp_status;
  input wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa0;
  input wire [VDL_DMA_LEN_W-1:0] mpt_rxo_rsp_len0;
  input wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa1;

  // Received requests
  input wire rxp_rxo_pkt_valid;
  input wire [VDL_QPN_W-1:0] rxp_rxo_pkt_qpn;
  input wire [VDL_OPC_W-1:0] rxp_rxo_pkt_opcode;
  input wire [VDL_FLAGS_W-1:0] rxp_rxo_pkt_flags;
  input wire [VDL_PSN_W-1:0] rxp_rxo_pkt_psn;
  input wire [VDL_MSN_W-1:0] rxp_rxo_pkt_msn;
  input wire [VDL_LEN_W-1:0] rxp_rxo_pkt_offset;
  input wire [VDL_LEN_W-1:0] rxp_rxo_pkt_msg_len;
  input wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_raddr;
  input wire [VDL_KEY_W-1:0] rxp_rxo_pkt_rkey;
  input wire [VDL_IMM_W-1:0] rxp_rxo_pkt_imm;
  input wire [VDL_TS_W-1:0] rxp_rxo_pkt_ts;
  input wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_sink_addr;
  input wire [VDL_KEY_W-1:0] rxp_rxo_pkt_sink_key;
  input wire [VDL_DMA_LEN_W-1:0] rxp_rxo_pkt_pay_len;
  input wire [VDL_BUF_HANDLE_W-1:0] rxp_rxo_pkt_handle;
  output wire rxo_rxp_pkt_ready;

  // Receive buffer reads
  output wire rxo_rxp_rd_valid;
  output wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_rd_handle;
  output wire rxo_rxp_free_valid;
  output wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_free_handle;
  input wire rxp_rxo_rd_ready;
  input wire rxp_rxo_data_valid;
  input wire [VDL_DATA_W-1:0] rxp_rxo_data;
  input wire rxp_rxo_data_last;
  output wire rxo_rxp_data_ready;

  // ACK requests
  output wire rxo_loss_ackq_valid;
  output wire [VDL_QPN_W-1:0] rxo_loss_ackq_qpn;
  output wire rxo_loss_park_valid;
  output wire [VDL_QPN_W-1:0] rxo_loss_park_qpn;
  output wire rxo_loss_job_freed;
  output wire rxo_loss_job_released;

  // READ responses
  output wire rxo_loss_rdresp_valid;
  output wire [VDL_QPN_W-1:0] rxo_loss_rdresp_qpn;
  output wire [VDL_PSN_W-1:0] rxo_loss_rdresp_psn;
  output wire [VDL_TS_W-1:0] rxo_loss_rdresp_echo_ts;
  input wire loss_rxo_rdresp_ready;

  // Timer commands
  output wire rxo_tmr_arm_valid;
  output wire [VDL_QPN_W-1:0] rxo_tmr_arm_qpn;
  output wire [VDL_TICK_W-1:0] rxo_tmr_arm_ticks;

  // READ jobs
  input wire sq_rxo_rdjob_avail;
  output wire rxo_sq_rdjob_reserve;
  input wire sq_rxo_rdjob_free_valid;
  input wire [VDL_QPN_W-1:0] sq_rxo_rdjob_free_qpn;
  output wire rxo_sq_rdjob_release;
  output wire rxo_sq_rdjob_exec_valid;
  output wire [VDL_QPN_W-1:0] rxo_sq_rdjob_exec_qpn;
  output wire rxo_sq_rdjob_valid;
  output wire [VDL_QPN_W-1:0] rxo_sq_rdjob_qpn;
  output wire [VDL_PSN_W-1:0] rxo_sq_rdjob_psn;
  output wire [VDL_COUNT_W-1:0] rxo_sq_rdjob_count;
  output wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_addr;
  output wire [VDL_KEY_W-1:0] rxo_sq_rdjob_key;
  output wire [VDL_LEN_W-1:0] rxo_sq_rdjob_offset;
  output wire [VDL_LEN_W-1:0] rxo_sq_rdjob_msg_len;
  output wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_sink_addr;
  output wire [VDL_KEY_W-1:0] rxo_sq_rdjob_sink_key;
  output wire [VDL_TS_W-1:0] rxo_sq_rdjob_ts;

  // READ placement fences
  output wire rxo_sq_rdfence_valid;
  output wire [VDL_QPN_W-1:0] rxo_sq_rdfence_qpn;
  output wire [VDL_PSN_W-1:0] rxo_sq_rdfence_psn;
  output wire [VDL_WSEQ_W-1:0] rxo_sq_rdfence_seq;

  // READ responses that failed their sink check
  output wire rxo_sq_rderr_valid;
  output wire [VDL_QPN_W-1:0] rxo_sq_rderr_qpn;

  // Counter events
  output wire rxo_obs_evt_valid;
  output wire [VDL_EVT_W-1:0] rxo_obs_evt_id;
  output wire [VDL_QPN_W-1:0] rxo_obs_evt_qpn;
  output wire [VDL_CHARGE_W-1:0] rxo_obs_evt_bytes;


  localparam JOB_W = VDL_BUF_HANDLE_W + 2 * VDL_DMA_LEN_W + 3;
  localparam RJ_W = VDL_QPN_W + VDL_PSN_W + VDL_COUNT_W + 2 * VDL_ADDR_W + 2 * VDL_KEY_W +
      2 * VDL_LEN_W + VDL_WSEQ_W + VDL_TS_W;

  // QP tables
  wire sweep_done;
  wire [VDL_QPN_W-1:0] sweep_qpn;
  wire lookup_valid;
  wire [VDL_QPN_W-1:0] lookup_qpn;
  wire [VDL_QPN_W-1:0] qpn_i1;
  wire [VDL_PD_W-1:0] pd_i1;
  wire [VDL_MTU_W-1:0] mtu_i1;
  wire [VDL_CQ_W-1:0] cq_i1;
  wire [VDL_ADDR_W-1:0] rq_base_i1;
  wire [VDL_RING_LOG_W-1:0] rq_log_i1;
  wire [VDL_WQE_IDX_W-1:0] pi_i1;
  wire err_i1;
  wire flush_rd_valid;
  wire [VDL_QPN_W-1:0] flush_rd_qpn;
  wire [VDL_WQE_IDX_W-1:0] flush_pi;
  wire [VDL_CQ_W-1:0] flush_cq;
  wire flush_found;
  wire [VDL_QPN_W-1:0] flush_qpn;
  wire flush_take;
  wire op_err;
  wire fetch_err;
  wire [VDL_QPN_W-1:0] report_qpn;
  wire report_due;
  wire report_take;
  wire qp_reset;
  wire [RXO_NUM_SLOT-1:0] slot_stale;
  wire enable;
  wire [VDL_QPN_W-1:0] place_qpn;
  wire place_halt;
  wire window_rd_en;
  wire [VDL_QPN_W-1:0] window_rd_qpn;
  wire [VDL_PSN_W-1:0] window_una;
  wire [VDL_PSN_W-1:0] window_span;

  // Records
  wire rec_free;
  wire rec_spare;
  wire rec_qp_full;
  wire [VDL_WQE_IDX_W-1:0] head_ci;
  wire [RXO_REC_W-1:0] rec_index;
  wire rec_alloc;
  wire [VDL_QPN_W-1:0] rec_qpn;
  wire [VDL_WQE_IDX_W-1:0] rec_msn;
  wire [VDL_PSN_W-1:0] rec_psn;
  wire [VDL_LEN_W-1:0] rec_byte_len;
  wire [VDL_IMM_W-1:0] rec_imm;
  wire [VDL_COP_W-1:0] rec_opcode;
  wire [VDL_CQ_W-1:0] rec_cq;
  wire [VDL_WQE_IDX_W-1:0] rec_wqe_index;
  wire rec_done_valid;
  wire [RXO_REC_W-1:0] rec_done_index;
  wire rec_done_arm;

  // Packets past the hold stage
  localparam PKT_W = VDL_QPN_W + VDL_OPC_W + VDL_FLAGS_W + VDL_PSN_W + VDL_MSN_W +
      VDL_LEN_W + VDL_LEN_W + VDL_ADDR_W + VDL_KEY_W + VDL_IMM_W +
      VDL_TS_W + VDL_ADDR_W + VDL_KEY_W + VDL_DMA_LEN_W + VDL_BUF_HANDLE_W;
  wire pkt_valid;
  wire pkt_drop;
  wire pkt_ready;
  wire [VDL_QPN_W-1:0] pkt_qpn;
  wire [VDL_OPC_W-1:0] pkt_opcode;
  wire [VDL_FLAGS_W-1:0] pkt_flags;
  wire [VDL_PSN_W-1:0] pkt_psn;
  wire [VDL_MSN_W-1:0] pkt_msn;
  wire [VDL_LEN_W-1:0] pkt_offset;
  wire [VDL_LEN_W-1:0] pkt_msg_len;
  wire [VDL_ADDR_W-1:0] pkt_raddr;
  wire [VDL_KEY_W-1:0] pkt_rkey;
  wire [VDL_IMM_W-1:0] pkt_imm;
  wire [VDL_TS_W-1:0] pkt_ts;
  wire [VDL_ADDR_W-1:0] pkt_sink_addr;
  wire [VDL_KEY_W-1:0] pkt_sink_key;
  wire [VDL_DMA_LEN_W-1:0] pkt_pay_len;
  wire [VDL_BUF_HANDLE_W-1:0] pkt_handle;
  wire [RXO_NUM_SLOT-1:0] slot_busy;
  wire [RXO_NUM_SLOT-1:0] slot_wait;
  wire [RXO_NUM_SLOT-1:0] slot_long;
  wire [RXO_NUM_SLOT*VDL_QPN_W-1:0] slot_qpns;
  wire [RXO_NUM_SLOT*RXO_CHUNK_W-1:0] slot_chunks;

  // Receive WQE stage
  wire wqe_valid;
  wire [RXO_SLOT_W-1:0] wqe_slot;
  wire [VDL_QPN_W-1:0] wqe_qpn;
  wire [VDL_WQE_IDX_W-1:0] wqe_msn;
  wire [VDL_ADDR_W-1:0] wqe_addr;
  wire [VDL_PD_W-1:0] wqe_pd;
  wire [VDL_LEN_W-1:0] wqe_offset;
  wire [VDL_DMA_LEN_W-1:0] wqe_pay_len;
  wire wqe_ready;
  wire send_valid;
  wire [RXO_SLOT_W-1:0] send_slot;
  wire send_ok;
  wire [VDL_KEY_W-1:0] send_key;
  wire [VDL_PD_W-1:0] send_pd;
  wire [VDL_ADDR_W-1:0] send_va;
  wire [VDL_DMA_LEN_W-1:0] send_len;
  wire send_ready;
  wire fetch_busy;
  wire [VDL_QPN_W-1:0] fetch_qpn;
  wire [VDL_QPN_W-1:0] read_qpn;
  wire read_err;

  // Ops and placement
  wire opq_valid;
  wire [RXO_SLOT_W-1:0] opq_slot;
  wire opq_ready;
  wire [RXO_OPF_W-1:0] op_fields;
  wire length_valid;
  wire [VDL_QPN_W-1:0] length_qpn;
  wire [RXO_SLOT_W-1:0] length_slot;
  wire [VDL_WQE_IDX_W-1:0] length_msn;
  wire hold_ops;
  wire op_idle;
  wire pq_valid;
  wire [RXO_PQ_W-1:0] pq_data;
  wire pq_ready;
  wire place_rd_en;
  wire [RXO_SLOT_W-1:0] place_rd_slot;
  wire [RXO_PLF_W-1:0] place_fields;
  wire [RXO_SLOT_W-1:0] seg_slot;
  wire [VDL_ADDR_W-1:0] seg_pa0;
  wire [VDL_DMA_LEN_W-1:0] seg_len0;
  wire [VDL_ADDR_W-1:0] seg_pa1;
  wire seg_ok;
  wire slot_free_valid;
  wire [RXO_SLOT_W-1:0] slot_free;
  wire place_idle;
  wire [VDL_WSEQ_W-1:0] fence;
  wire drained;

  // Data jobs and handle returns
  wire job_valid;
  wire [JOB_W-1:0] job_data;
  wire job_ready;
  wire job_q_valid;
  wire [JOB_W-1:0] job_q_data;
  wire job_q_ready;
  wire [2:0] job_count;
  wire engine_idle;
  wire engine_free;
  wire [VDL_BUF_HANDLE_W-1:0] engine_handle;
  wire place_free;
  wire [VDL_BUF_HANDLE_W-1:0] place_handle;

  // Completion events and READ jobs
  wire ev_valid;
  wire [VDL_QPN_W-1:0] ev_qpn;
  wire [VDL_PSN_W-1:0] ev_epsn;
  wire [VDL_WSEQ_W-1:0] ev_fence;
  wire ev_ready;
  wire rj_valid;
  wire [RJ_W-1:0] rj_data;
  wire rj_ready;

  // No port takes a transfer before both our own sweep and the context sweep have ended.
  assign enable = sweep_done && ctx_init_done;

  vdl_rxo_qp u_qp (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .sweep_qpn       (sweep_qpn),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn  (host_qp_wr_qpn),
      .host_qp_wr_mask (host_qp_wr_mask),
      .host_qp_wr_arg  (host_qp_wr_arg),
      .db_valid        (host_rxo_db_valid),
      .db_qpn          (host_rxo_db_qpn),
      .db_pi           (host_rxo_db_pi),
      .db_ready        (rxo_host_db_ready),
      .upd_valid       (ctx_upd_valid),
      .upd_qpn         (ctx_upd_qpn),
      .upd_to_error    (ctx_upd_to_error),
      .upd_una         (ctx_upd_una),
      .upd_next_psn    (ctx_upd_next_psn),
      .lookup_valid    (lookup_valid),
      .lookup_qpn      (lookup_qpn),
      .lookup_qpn_i1   (qpn_i1),
      .pd_i1           (pd_i1),
      .mtu_i1          (mtu_i1),
      .cq_i1           (cq_i1),
      .rq_base_i1      (rq_base_i1),
      .rq_log_i1       (rq_log_i1),
      .pi_i1           (pi_i1),
      .err_i1          (err_i1),
      .flush_rd_valid  (flush_rd_valid),
      .flush_rd_qpn    (flush_rd_qpn),
      .flush_pi        (flush_pi),
      .flush_cq        (flush_cq),
      .flush_found     (flush_found),
      .flush_qpn       (flush_qpn),
      .flush_take      (flush_take),
      .op_qpn          (op_fields[RXO_OPF_QPN_LSB+:VDL_QPN_W]),
      .op_err          (op_err),
      .fetch_qpn       (fetch_qpn),
      .fetch_err       (fetch_err),
      .read_qpn        (read_qpn),
      .read_err        (read_err),
      .place_qpn       (place_qpn),
      .place_halt      (place_halt),
      .window_rd_en    (window_rd_en),
      .window_rd_qpn   (window_rd_qpn),
      .window_una      (window_una),
      .window_span     (window_span),
      .report_qpn      (report_qpn),
      .report_due      (report_due),
      .report_take     (report_take),
      .qp_reset        (qp_reset)
  );

  // A reset or a new RQ ends the QP's old connection. Whatever of it is still inside is marked
  // stale and dropped, so nothing of it is placed or completed on the new one.
  wire restart = qp_reset || (host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_RQ]);

  // Input slice. The hold decision looks the arriving QP up in every slot, and without the
  // slice that lookup would run from the QPN input to the ready output in one cycle.
  wire in_pkt_valid;
  wire in_pkt_ready;
  wire [PKT_W-1:0] in_pkt;
  wire slice_ready;

  assign rxo_rxp_pkt_ready = slice_ready && enable;

  vdl_skid #(
      .WIDTH(PKT_W)
  ) u_in_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rxp_rxo_pkt_valid && enable),
      .in_ready(slice_ready),
      .in_data({
        rxp_rxo_pkt_qpn,
        rxp_rxo_pkt_opcode,
        rxp_rxo_pkt_flags,
        rxp_rxo_pkt_psn,
        rxp_rxo_pkt_msn,
        rxp_rxo_pkt_offset,
        rxp_rxo_pkt_msg_len,
        rxp_rxo_pkt_raddr,
        rxp_rxo_pkt_rkey,
        rxp_rxo_pkt_imm,
        rxp_rxo_pkt_ts,
        rxp_rxo_pkt_sink_addr,
        rxp_rxo_pkt_sink_key,
        rxp_rxo_pkt_pay_len,
        rxp_rxo_pkt_handle
      }),
      .out_valid(in_pkt_valid),
      .out_ready(in_pkt_ready),
      .out_data(in_pkt)
  );

  vdl_rxo_hold #(
      .DATA_W(PKT_W)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_pkt_valid),
      .in_qpn(in_pkt[PKT_W-1-:VDL_QPN_W]),
      .in_pay_len(in_pkt[VDL_BUF_HANDLE_W+:VDL_DMA_LEN_W]),
      .in_data(in_pkt),
      .in_ready(in_pkt_ready),
      .out_valid(pkt_valid),
      .out_data({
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
        pkt_handle
      }),
      .out_drop(pkt_drop),
      .out_ready(pkt_ready),
      .slot_busy(slot_busy),
      .slot_wait(slot_wait),
      .slot_long(slot_long),
      .slot_qpns(slot_qpns),
      .slot_chunks(slot_chunks),
      .upd_valid(ctx_upd_valid),
      .upd_qpn(ctx_upd_qpn),
      .upd_to_error(ctx_upd_to_error),
      .reset_valid(qp_reset),
      .reset_qpn(host_qp_wr_qpn)
  );

  vdl_rxo_ingress u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .restart_valid  (restart),
      .restart_qpn    (host_qp_wr_qpn),
      .pkt_valid      (pkt_valid),
      .pkt_qpn        (pkt_qpn),
      .pkt_opcode     (pkt_opcode),
      .pkt_flags      (pkt_flags),
      .pkt_psn        (pkt_psn),
      .pkt_msn        (pkt_msn),
      .pkt_offset     (pkt_offset),
      .pkt_msg_len    (pkt_msg_len),
      .pkt_raddr      (pkt_raddr),
      .pkt_rkey       (pkt_rkey),
      .pkt_imm        (pkt_imm),
      .pkt_ts         (pkt_ts),
      .pkt_sink_addr  (pkt_sink_addr),
      .pkt_sink_key   (pkt_sink_key),
      .pkt_pay_len    (pkt_pay_len),
      .pkt_handle     (pkt_handle),
      .pkt_drop       (pkt_drop),
      .pkt_ready      (pkt_ready),
      .lookup_valid   (lookup_valid),
      .lookup_qpn     (lookup_qpn),
      .qpn_i1         (qpn_i1),
      .pd_i1          (pd_i1),
      .mtu_i1         (mtu_i1),
      .cq_i1          (cq_i1),
      .rq_base_i1     (rq_base_i1),
      .rq_log_i1      (rq_log_i1),
      .pi_i1          (pi_i1),
      .err_i1         (err_i1),
      .rec_free       (rec_free),
      .rec_spare      (rec_spare),
      .rec_qp_full_i1 (rec_qp_full),
      .head_ci_i1     (head_ci),
      .rec_alloc      (rec_alloc),
      .rec_qpn        (rec_qpn),
      .rec_msn        (rec_msn),
      .rec_psn        (rec_psn),
      .rec_byte_len   (rec_byte_len),
      .rec_imm        (rec_imm),
      .rec_opcode     (rec_opcode),
      .rec_cq         (rec_cq),
      .rec_wqe_index  (rec_wqe_index),
      .rec_index      (rec_index),
      .wqe_valid      (wqe_valid),
      .wqe_slot       (wqe_slot),
      .wqe_qpn        (wqe_qpn),
      .wqe_msn        (wqe_msn),
      .wqe_addr       (wqe_addr),
      .wqe_pd         (wqe_pd),
      .wqe_offset     (wqe_offset),
      .wqe_pay_len    (wqe_pay_len),
      .wqe_ready      (wqe_ready),
      .send_valid     (send_valid),
      .send_slot      (send_slot),
      .send_ok        (send_ok),
      .send_key       (send_key),
      .send_pd        (send_pd),
      .send_va        (send_va),
      .send_len       (send_len),
      .send_ready     (send_ready),
      .mpt_req_valid  (rxo_mpt_req_valid),
      .mpt_req_key    (rxo_mpt_req_key),
      .mpt_req_pd     (rxo_mpt_req_pd),
      .mpt_req_va     (rxo_mpt_req_va),
      .mpt_req_len    (rxo_mpt_req_len),
      .mpt_req_access (rxo_mpt_req_access),
      .mpt_req_tag    (rxo_mpt_req_tag),
      .mpt_req_qpn    (rxo_mpt_req_qpn),
      .mpt_req_ready  (mpt_rxo_req_ready),
      .mpt_rsp_valid  (mpt_rxo_rsp_valid),
      .mpt_rsp_tag    (mpt_rxo_rsp_tag),
      .mpt_rsp_ok     (mpt_rxo_rsp_ok),
      .mpt_rsp_status (mpt_rxo_rsp_status),
      .mpt_rsp_pa0    (mpt_rxo_rsp_pa0),
      .mpt_rsp_len0   (mpt_rxo_rsp_len0),
      .mpt_rsp_pa1    (mpt_rxo_rsp_pa1),
      .opq_valid      (opq_valid),
      .opq_slot       (opq_slot),
      .opq_ready      (opq_ready),
      .op_slot        (opq_slot),
      .op_fields      (op_fields),
      .msn_rd_slot    (length_slot),
      .msn_rd_data    (length_msn),
      .place_rd_en    (place_rd_en),
      .place_rd_slot  (place_rd_slot),
      .place_fields   (place_fields),
      .seg_slot       (seg_slot),
      .seg_pa0        (seg_pa0),
      .seg_len0       (seg_len0),
      .seg_pa1        (seg_pa1),
      .seg_ok         (seg_ok),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .slot_busy      (slot_busy),
      .slot_wait      (slot_wait),
      .slot_long      (slot_long),
      .slot_qpns      (slot_qpns),
      .slot_chunks    (slot_chunks),
      .slot_stale     (slot_stale)
  );

  vdl_rxo_rwqe u_rwqe (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn  (host_qp_wr_qpn),
      .restart_valid   (restart),
      .slot_stale      (slot_stale),
      .req_valid       (wqe_valid),
      .req_slot        (wqe_slot),
      .req_qpn         (wqe_qpn),
      .req_msn         (wqe_msn),
      .req_addr        (wqe_addr),
      .req_pd          (wqe_pd),
      .req_offset      (wqe_offset),
      .req_pay_len     (wqe_pay_len),
      .req_ready       (wqe_ready),
      .send_valid      (send_valid),
      .send_slot       (send_slot),
      .send_ok         (send_ok),
      .send_key        (send_key),
      .send_pd         (send_pd),
      .send_va         (send_va),
      .send_len        (send_len),
      .send_ready      (send_ready),
      .rwqe_valid      (rxo_dma_rwqe_valid),
      .rwqe_addr       (rxo_dma_rwqe_addr),
      .rwqe_len        (rxo_dma_rwqe_len),
      .rwqe_qpn        (rxo_dma_rwqe_qpn),
      .rwqe_tag        (rxo_dma_rwqe_tag),
      .rwqe_ready      (dma_rxo_rwqe_ready),
      .rwqe_rd_valid   (dma_rxo_rwqe_rd_valid),
      .rwqe_rd_data    (dma_rxo_rwqe_rd_data),
      .rwqe_rd_err     (dma_rxo_rwqe_rd_err),
      .rwqe_rd_tag     (dma_rxo_rwqe_rd_tag),
      .rwqe_rd_ready   (rxo_dma_rwqe_rd_ready),
      .busy_qpn        (flush_qpn),
      .busy            (fetch_busy),
      .fetch_qpn       (fetch_qpn),
      .fetch_err       (fetch_err),
      .read_qpn        (read_qpn),
      .read_err        (read_err)
  );

  vdl_rxo_op u_op (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold            (hold_ops),
      .idle            (op_idle),
      .opq_valid       (opq_valid),
      .opq_slot        (opq_slot),
      .opq_ready       (opq_ready),
      .op_fields       (op_fields),
      .op_stale        (slot_stale[opq_slot]),
      .qp_error        (op_err),
      .rdjob_avail     (sq_rxo_rdjob_avail),
      .rdjob_reserve   (rxo_sq_rdjob_reserve),
      .rdjob_free_valid(sq_rxo_rdjob_free_valid),
      .rdjob_free_qpn  (sq_rxo_rdjob_free_qpn),
      .rdexec_valid    (rxo_sq_rdjob_exec_valid),
      .rdexec_qpn      (rxo_sq_rdjob_exec_qpn),
      .ctx_req_valid   (rxo_ctx_req_valid),
      .ctx_req_qpn     (rxo_ctx_req_qpn),
      .ctx_req_op      (rxo_ctx_req_op),
      .ctx_req_arg     (rxo_ctx_req_arg),
      .ctx_req_tag     (rxo_ctx_req_tag),
      .ctx_req_ready   (ctx_rxo_req_ready),
      .ctx_rsp_valid   (ctx_rxo_rsp_valid),
      .ctx_rsp_qpn     (ctx_rxo_rsp_qpn),
      .ctx_rsp_ok      (ctx_rxo_rsp_ok),
      .ctx_rsp_res     (ctx_rxo_rsp_res),
      .ctx_rsp_tag     (ctx_rxo_rsp_tag),
      .ackq_valid      (rxo_loss_ackq_valid),
      .ackq_qpn        (rxo_loss_ackq_qpn),
      .park_valid      (rxo_loss_park_valid),
      .park_qpn        (rxo_loss_park_qpn),
      .job_freed       (rxo_loss_job_freed),
      .job_released    (rxo_loss_job_released),
      .tmr_arm_valid   (rxo_tmr_arm_valid),
      .tmr_arm_qpn     (rxo_tmr_arm_qpn),
      .tmr_arm_ticks   (rxo_tmr_arm_ticks),
      .length_valid    (length_valid),
      .length_qpn      (length_qpn),
      .length_slot     (length_slot),
      .pq_valid        (pq_valid),
      .pq_data         (pq_data),
      .pq_ready        (pq_ready)
  );

  // Placement stops for a QP in error and for a packet of a reset connection.
  wire place_stop = place_halt || slot_stale[seg_slot] || (restart && host_qp_wr_qpn == place_qpn);

  vdl_rxo_place u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .idle           (place_idle),
      .done_seq       (dma_wr_done_seq),
      .fence          (fence),
      .pq_valid       (pq_valid),
      .pq_data        (pq_data),
      .pq_ready       (pq_ready),
      .item_qpn       (place_qpn),
      .halt           (place_stop),
      .window_rd_en   (window_rd_en),
      .window_rd_qpn  (window_rd_qpn),
      .window_una     (window_una),
      .window_span    (window_span),
      .place_rd_en    (place_rd_en),
      .place_rd_slot  (place_rd_slot),
      .place_fields   (place_fields),
      .seg_slot       (seg_slot),
      .seg_pa0        (seg_pa0),
      .seg_len0       (seg_len0),
      .seg_pa1        (seg_pa1),
      .seg_ok         (seg_ok),
      .rd_valid       (rxo_rxp_rd_valid),
      .rd_handle      (rxo_rxp_rd_handle),
      .rd_ready       (rxp_rxo_rd_ready),
      .pw_valid       (rxo_dma_pw_valid),
      .pw_addr        (rxo_dma_pw_addr),
      .pw_len         (rxo_dma_pw_len),
      .pw_qpn         (rxo_dma_pw_qpn),
      .pw_ready       (dma_rxo_pw_ready),
      .pw_seq         (dma_rxo_pw_seq),
      .job_valid      (job_valid),
      .job_data       (job_data),
      .job_ready      (job_ready),
      .engine_free    (engine_free),
      .free_valid     (place_free),
      .free_handle    (place_handle),
      .rec_done_valid (rec_done_valid),
      .rec_done_index (rec_done_index),
      .rec_done_arm   (rec_done_arm),
      .ev_valid       (ev_valid),
      .ev_qpn         (ev_qpn),
      .ev_epsn        (ev_epsn),
      .ev_fence       (ev_fence),
      .ev_ready       (ev_ready),
      .rj_valid       (rj_valid),
      .rj_data        (rj_data),
      .rj_ready       (rj_ready),
      .rj_release     (rxo_sq_rdjob_release),
      .rdresp_valid   (rxo_loss_rdresp_valid),
      .rdresp_qpn     (rxo_loss_rdresp_qpn),
      .rdresp_psn     (rxo_loss_rdresp_psn),
      .rdresp_echo_ts (rxo_loss_rdresp_echo_ts),
      .rdresp_ready   (loss_rxo_rdresp_ready),
      .report_done    (ctx_loss_rsp_valid && ctx_loss_rsp_op == VDL_OP_ACK_RDRESP),
      .rdfence_valid  (rxo_sq_rdfence_valid),
      .rdfence_qpn    (rxo_sq_rdfence_qpn),
      .rdfence_psn    (rxo_sq_rdfence_psn),
      .rdfence_seq    (rxo_sq_rdfence_seq),
      .rderr_valid    (rxo_sq_rderr_valid),
      .rderr_qpn      (rxo_sq_rderr_qpn),
      .obs_valid      (rxo_obs_evt_valid),
      .obs_id         (rxo_obs_evt_id),
      .obs_qpn        (rxo_obs_evt_qpn),
      .obs_bytes      (rxo_obs_evt_bytes),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free)
  );

  // Slot frees and the placement fence, for region rewrites
  assign rxo_mpt_free_valid = slot_free_valid;
  assign rxo_mpt_free_tag = {{(VDL_TAG_W - RXO_SLOT_W) {1'b0}}, slot_free};
  assign rxo_mpt_fence = fence;

  // Data jobs
  vdl_fifo #(
      .WIDTH (JOB_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (job_ready),
      .in_data  (job_data),
      .out_valid(job_q_valid),
      .out_ready(job_q_ready),
      .out_data (job_q_data),
      .count    (job_count)
  );

  vdl_rxo_data u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .idle       (engine_idle),
      .job_valid  (job_q_valid),
      .job_data   (job_q_data),
      .job_ready  (job_q_ready),
      .in_valid   (rxp_rxo_data_valid),
      .in_data    (rxp_rxo_data),
      .in_last    (rxp_rxo_data_last),
      .in_ready   (rxo_rxp_data_ready),
      .out_valid  (rxo_dma_pw_data_valid),
      .out_data   (rxo_dma_pw_data),
      .out_last   (rxo_dma_pw_data_last),
      .out_ready  (dma_rxo_pw_data_ready),
      .free_valid (engine_free),
      .free_handle(engine_handle)
  );

  assign rxo_rxp_free_valid = engine_free || place_free;
  assign rxo_rxp_free_handle = engine_free ? engine_handle : place_handle;

  // Completions
  // A flush waits for placement to empty and for a receive WQE read of its QP to return.
  assign drained = op_idle && !pq_valid && place_idle && !fetch_busy;

  vdl_rxo_cmpl u_cmpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .sweep_qpn       (sweep_qpn),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn  (host_qp_wr_qpn),
      .host_qp_wr_mask (host_qp_wr_mask),
      .host_rq_log     (host_qp_wr_arg[VDL_MQ_ARG_RQ_LOG*VDL_AXIL_DATA_W+:VDL_RING_LOG_W]),
      .rec_free        (rec_free),
      .rec_spare       (rec_spare),
      .rec_count_qpn   (qpn_i1),
      .rec_qp_full     (rec_qp_full),
      .head_rd_valid   (lookup_valid),
      .head_rd_qpn     (lookup_qpn),
      .head_ci         (head_ci),
      .rec_index       (rec_index),
      .rec_alloc       (rec_alloc),
      .rec_qpn         (rec_qpn),
      .rec_msn         (rec_msn),
      .rec_psn         (rec_psn),
      .rec_byte_len    (rec_byte_len),
      .rec_imm         (rec_imm),
      .rec_opcode      (rec_opcode),
      .rec_cq          (rec_cq),
      .rec_wqe_index   (rec_wqe_index),
      .rec_done_valid  (rec_done_valid),
      .rec_done_index  (rec_done_index),
      .rec_done_arm    (rec_done_arm),
      .ev_valid        (ev_valid),
      .ev_qpn          (ev_qpn),
      .ev_epsn         (ev_epsn),
      .ev_fence        (ev_fence),
      .ev_ready        (ev_ready),
      .flush_found     (flush_found),
      .flush_qpn       (flush_qpn),
      .flush_take      (flush_take),
      .drained         (drained),
      .fence           (fence),
      .done_seq        (dma_wr_done_seq),
      .hold_ops        (hold_ops),
      .flush_rd_valid  (flush_rd_valid),
      .flush_rd_qpn    (flush_rd_qpn),
      .flush_pi        (flush_pi),
      .flush_cq        (flush_cq),
      .cqe_valid       (rxo_host_cqe_valid),
      .cqe_cq          (rxo_host_cqe_cq),
      .cqe_qpn         (rxo_host_cqe_qpn),
      .cqe_opcode      (rxo_host_cqe_opcode),
      .cqe_status      (rxo_host_cqe_status),
      .cqe_wqe_index   (rxo_host_cqe_wqe_index),
      .cqe_byte_len    (rxo_host_cqe_byte_len),
      .cqe_imm         (rxo_host_cqe_imm),
      .cqe_fence       (rxo_host_cqe_fence),
      .cqe_ready       (host_rxo_cqe_ready),
      .dma_err_valid   (dma_ctx_err_valid),
      .dma_err_qpn     (dma_ctx_err_qpn),
      .dma_err_ready   (ctx_dma_err_ready),
      .length_valid    (length_valid),
      .length_qpn      (length_qpn),
      .length_msn      (length_msn),
      .qp_reset        (qp_reset),
      .restart_valid   (restart),
      .report_qpn      (report_qpn),
      .report_due      (report_due),
      .report_take     (report_take),
      .drained_valid   (rxo_ctx_drained_valid),
      .drained_qpn     (rxo_ctx_drained_qpn)
  );

  // READ jobs
  vdl_rxo_rdjob u_rdjob (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (rj_valid),
      .in_data      (rj_data),
      .in_ready     (rj_ready),
      .done_seq     (dma_wr_done_seq),
      .job_valid    (rxo_sq_rdjob_valid),
      .job_qpn      (rxo_sq_rdjob_qpn),
      .job_psn      (rxo_sq_rdjob_psn),
      .job_count    (rxo_sq_rdjob_count),
      .job_addr     (rxo_sq_rdjob_addr),
      .job_key      (rxo_sq_rdjob_key),
      .job_offset   (rxo_sq_rdjob_offset),
      .job_msg_len  (rxo_sq_rdjob_msg_len),
      .job_sink_addr(rxo_sq_rdjob_sink_addr),
      .job_sink_key (rxo_sq_rdjob_sink_key),
      .job_ts       (rxo_sq_rdjob_ts)
  );

  // Unused inputs
  // Time comes with each packet and EPSN with each op result, the receive WQE read is one
  // beat, and op results carry their own op code and the other context fields are not ours.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = ^{tmr_now_ts, tmr_tick, ctx_rxo_rsp_op, ctx_upd_state, ctx_upd_class,
                           ctx_upd_window_open, ctx_upd_retx_pending, ctx_upd_epsn,
                           ctx_upd_err_cause,
                           dma_rxo_rwqe_rd_first, dma_rxo_rwqe_rd_last,
                           job_count, engine_idle};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
