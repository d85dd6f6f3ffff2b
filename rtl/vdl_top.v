module vdl_top #(
    parameter [31:0] IDCODE = 32'h0564C001
) (
    clk,
    rst_n,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq_cq,
    irq_err,
    tx_axis_tdata,
    tx_axis_tkeep,
    tx_axis_tlast,
    tx_axis_tvalid,
    tx_axis_tready,
    rx_axis_tdata,
    rx_axis_tkeep,
    rx_axis_tlast,
    rx_axis_tuser,
    rx_axis_tvalid,
    rx_axis_tready,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused at the top
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Host memory
  output wire [VDL_AXI_ID_W-1:0] m_axi_awid;
  output wire [VDL_ADDR_W-1:0] m_axi_awaddr;
  output wire [VDL_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [3-1:0] m_axi_awsize;
  output wire [2-1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [VDL_DATA_W-1:0] m_axi_wdata;
  output wire [VDL_KEEP_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [VDL_AXI_ID_W-1:0] m_axi_bid;
  input wire [2-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [VDL_AXI_ID_W-1:0] m_axi_arid;
  output wire [VDL_ADDR_W-1:0] m_axi_araddr;
  output wire [VDL_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [3-1:0] m_axi_arsize;
  output wire [2-1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [VDL_AXI_ID_W-1:0] m_axi_rid;
  input wire [VDL_DATA_W-1:0] m_axi_rdata;
  input wire [2-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Registers and interrupts
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [VDL_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [4-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [2-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [VDL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [VDL_NUM_CQ-1:0] irq_cq;
  output wire irq_err;

  // Line transmit
  output wire [VDL_DATA_W-1:0] tx_axis_tdata;
  output wire [VDL_KEEP_W-1:0] tx_axis_tkeep;
  output wire tx_axis_tlast;
  output wire tx_axis_tvalid;
  input wire tx_axis_tready;

  // Line receive
  input wire [VDL_DATA_W-1:0] rx_axis_tdata;
  input wire [VDL_KEEP_W-1:0] rx_axis_tkeep;
  input wire rx_axis_tlast;
  input wire rx_axis_tuser;
  input wire rx_axis_tvalid;
  output wire rx_axis_tready;

  // JTAG
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;
  wire core_rst_n;


  // Init sweep
  wire ctx_init_done;

  // Time base
  wire [VDL_TS_W-1:0] tmr_now_ts;
  wire tmr_tick;

  // Global configuration
  wire [VDL_MAC_W-1:0] host_cfg_mac;
  wire [VDL_IP_W-1:0] host_cfg_ip;
  wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  wire host_cfg_tx_enable;
  wire host_cfg_rx_enable;
  wire [VDL_TICK_W-1:0] host_cfg_tick;
  wire [VDL_TICK_W-1:0] host_cfg_rto_min;
  wire [VDL_TICK_W-1:0] host_cfg_rto_max;
  wire [VDL_TICK_W-1:0] host_cfg_rto_init;

  // Class configuration
  wire [VDL_NUM_CLASS*VDL_CLASS_TYPE_W-1:0] host_cfg_class_type;
  wire [VDL_NUM_CLASS*VDL_SHARE_W-1:0] host_cfg_class_share;
  wire [VDL_NUM_CLASS*VDL_RATE_W-1:0] host_cfg_class_rate;
  wire [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] host_cfg_pool_resv;
  wire [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] host_cfg_pool_limit;

  // Counter selection
  wire [VDL_NUM_CNT_QP*VDL_QPN_W-1:0] host_cfg_cnt_qp_sel;

  // Maintenance client
  wire host_ctx_req_valid;
  wire [VDL_QPN_W-1:0] host_ctx_req_qpn;
  wire [VDL_OP_W-1:0] host_ctx_req_op;
  wire [VDL_CTX_ARG_W-1:0] host_ctx_req_arg;
  wire ctx_host_req_ready;
  wire ctx_host_rsp_valid;
  wire [VDL_CTX_RES_W-1:0] ctx_host_rsp_res;

  // QP table writes
  wire host_qp_wr_valid;
  wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;

  // Region command
  wire host_mpt_wr_valid;
  wire [VDL_WR_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_mpt_wr_arg;
  wire mpt_host_wr_done;
  wire [VDL_CST_W-1:0] mpt_host_wr_status;
  wire [VDL_AXIL_DATA_W-1:0] mpt_host_hit_count;
  wire [VDL_AXIL_DATA_W-1:0] mpt_host_miss_count;

  // Pacer command
  wire host_sched_pacer_valid;
  wire [VDL_QPN_W-1:0] host_sched_pacer_qpn;
  wire [VDL_RATE_W-1:0] host_sched_pacer_rate;
  wire [VDL_RATE_W-1:0] host_sched_pacer_burst;

  // SQ doorbells
  wire host_sq_db_valid;
  wire [VDL_QPN_W-1:0] host_sq_db_qpn;
  wire [VDL_WQE_IDX_W-1:0] host_sq_db_pi;
  wire sq_host_db_ready;

  // RQ doorbells
  wire host_rxo_db_valid;
  wire [VDL_QPN_W-1:0] host_rxo_db_qpn;
  wire [VDL_WQE_IDX_W-1:0] host_rxo_db_pi;
  wire rxo_host_db_ready;

  // Completions from sq
  wire sq_host_cqe_valid;
  wire [VDL_CQ_W-1:0] sq_host_cqe_cq;
  wire [VDL_QPN_W-1:0] sq_host_cqe_qpn;
  wire [VDL_COP_W-1:0] sq_host_cqe_opcode;
  wire [VDL_ST_W-1:0] sq_host_cqe_status;
  wire [VDL_WQE_IDX_W-1:0] sq_host_cqe_wqe_index;
  wire [VDL_LEN_W-1:0] sq_host_cqe_byte_len;
  wire [VDL_IMM_W-1:0] sq_host_cqe_imm;
  wire [VDL_WSEQ_W-1:0] sq_host_cqe_fence;
  wire host_sq_cqe_ready;

  // Completions from rxo
  wire rxo_host_cqe_valid;
  wire [VDL_CQ_W-1:0] rxo_host_cqe_cq;
  wire [VDL_QPN_W-1:0] rxo_host_cqe_qpn;
  wire [VDL_COP_W-1:0] rxo_host_cqe_opcode;
  wire [VDL_ST_W-1:0] rxo_host_cqe_status;
  wire [VDL_WQE_IDX_W-1:0] rxo_host_cqe_wqe_index;
  wire [VDL_LEN_W-1:0] rxo_host_cqe_byte_len;
  wire [VDL_IMM_W-1:0] rxo_host_cqe_imm;
  wire [VDL_WSEQ_W-1:0] rxo_host_cqe_fence;
  wire host_rxo_cqe_ready;

  // Error requests
  wire dma_ctx_err_valid;
  wire [VDL_QPN_W-1:0] dma_ctx_err_qpn;
  wire [VDL_ST_W-1:0] dma_ctx_err_cause;
  wire ctx_dma_err_ready;
  wire sq_ctx_err_valid;
  wire [VDL_QPN_W-1:0] sq_ctx_err_qpn;
  wire [VDL_ST_W-1:0] sq_ctx_err_cause;
  wire [VDL_SYN_W-1:0] sq_ctx_err_syn;
  wire [VDL_PSN_W-1:0] sq_ctx_err_psn;
  wire sq_ctx_err_resend;
  wire ctx_sq_err_ready;
  wire host_ctx_err_valid;
  wire [VDL_QPN_W-1:0] host_ctx_err_qpn;
  wire [VDL_ST_W-1:0] host_ctx_err_cause;
  wire ctx_host_err_ready;

  // Drain reports
  wire sq_ctx_drained_valid;
  wire [VDL_QPN_W-1:0] sq_ctx_drained_qpn;
  wire rxo_ctx_drained_valid;
  wire [VDL_QPN_W-1:0] rxo_ctx_drained_qpn;
  wire [VDL_QPN_W-1:0] ctx_mpt_drain_qpn;
  wire mpt_ctx_drain_busy;

  // Transmit client
  wire sq_ctx_req_valid;
  wire [VDL_QPN_W-1:0] sq_ctx_req_qpn;
  wire [VDL_OP_W-1:0] sq_ctx_req_op;
  wire [VDL_CTX_ARG_W-1:0] sq_ctx_req_arg;
  wire [VDL_TAG_W-1:0] sq_ctx_req_tag;
  wire ctx_sq_req_ready;
  wire ctx_sq_rsp_valid;
  wire [VDL_QPN_W-1:0] ctx_sq_rsp_qpn;
  wire [VDL_OP_W-1:0] ctx_sq_rsp_op;
  wire ctx_sq_rsp_ok;
  wire [VDL_CTX_RES_W-1:0] ctx_sq_rsp_res;
  wire [VDL_TAG_W-1:0] ctx_sq_rsp_tag;

  // Receive client
  wire rxo_ctx_req_valid;
  wire [VDL_QPN_W-1:0] rxo_ctx_req_qpn;
  wire [VDL_OP_W-1:0] rxo_ctx_req_op;
  wire [VDL_CTX_ARG_W-1:0] rxo_ctx_req_arg;
  wire [VDL_TAG_W-1:0] rxo_ctx_req_tag;
  wire ctx_rxo_req_ready;
  wire ctx_rxo_rsp_valid;
  wire [VDL_QPN_W-1:0] ctx_rxo_rsp_qpn;
  wire [VDL_OP_W-1:0] ctx_rxo_rsp_op;
  wire ctx_rxo_rsp_ok;
  wire [VDL_CTX_RES_W-1:0] ctx_rxo_rsp_res;
  wire [VDL_TAG_W-1:0] ctx_rxo_rsp_tag;

  // ACK client
  wire loss_ctx_req_valid;
  wire [VDL_QPN_W-1:0] loss_ctx_req_qpn;
  wire [VDL_OP_W-1:0] loss_ctx_req_op;
  wire [VDL_CTX_ARG_W-1:0] loss_ctx_req_arg;
  wire [VDL_TAG_W-1:0] loss_ctx_req_tag;
  wire ctx_loss_req_ready;
  wire ctx_loss_rsp_valid;
  wire [VDL_QPN_W-1:0] ctx_loss_rsp_qpn;
  wire [VDL_OP_W-1:0] ctx_loss_rsp_op;
  wire ctx_loss_rsp_ok;
  wire [VDL_CTX_RES_W-1:0] ctx_loss_rsp_res;
  wire [VDL_TAG_W-1:0] ctx_loss_rsp_tag;
  wire ctx_loss_ackq_valid;
  wire [VDL_QPN_W-1:0] ctx_loss_ackq_qpn;

  // Timer client
  wire tmr_ctx_req_valid;
  wire [VDL_QPN_W-1:0] tmr_ctx_req_qpn;
  wire [VDL_OP_W-1:0] tmr_ctx_req_op;
  wire [VDL_CTX_ARG_W-1:0] tmr_ctx_req_arg;
  wire [VDL_TAG_W-1:0] tmr_ctx_req_tag;
  wire ctx_tmr_req_ready;
  wire ctx_tmr_rsp_valid;
  wire [VDL_QPN_W-1:0] ctx_tmr_rsp_qpn;
  wire [VDL_OP_W-1:0] ctx_tmr_rsp_op;
  wire ctx_tmr_rsp_ok;
  wire [VDL_CTX_RES_W-1:0] ctx_tmr_rsp_res;
  wire [VDL_TAG_W-1:0] ctx_tmr_rsp_tag;

  // Snapshot
  wire obs_ctx_snap_valid;
  wire [VDL_QPN_W-1:0] obs_ctx_snap_qpn;
  wire ctx_obs_snap_ready;
  wire ctx_obs_snap_done;
  wire [VDL_SNAP_W-1:0] ctx_obs_snap_data;

  // Context updates
  wire ctx_upd_valid;
  wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  wire [VDL_QPS_W-1:0] ctx_upd_state;
  wire [VDL_CLASS_W-1:0] ctx_upd_class;
  wire ctx_upd_window_open;
  wire ctx_upd_retx_pending;
  wire [VDL_PSN_W-1:0] ctx_upd_una;
  wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  wire ctx_upd_to_error;
  wire [VDL_ST_W-1:0] ctx_upd_err_cause;

  // Prepared packets
  wire sq_sched_prep_valid;
  wire [VDL_QPN_W-1:0] sq_sched_prep_qpn;
  wire sq_sched_prep_new;
  wire sq_sched_prep_retx;
  wire sq_sched_prep_rdresp;
  wire [VDL_CHARGE_W-1:0] sq_sched_prep_bytes;
  wire sq_sched_prep_end;

  // Grants
  wire sched_sq_grant_valid;
  wire [VDL_QPN_W-1:0] sched_sq_grant_qpn;
  wire [VDL_GRANT_W-1:0] sched_sq_grant_kind;

  // Charges
  wire sq_sched_charge_valid;
  wire [VDL_QPN_W-1:0] sq_sched_charge_qpn;
  wire [VDL_CLASS_W-1:0] sq_sched_charge_class;
  wire [VDL_CHARGE_W-1:0] sq_sched_charge_bytes;
  wire sq_sched_backlog;
  wire sq_sched_room;

  // ACK slots
  wire loss_sched_ack_req;
  wire sched_loss_ack_grant;

  // WQE fetch
  wire sq_dma_wqe_valid;
  wire [VDL_ADDR_W-1:0] sq_dma_wqe_addr;
  wire [VDL_DMA_LEN_W-1:0] sq_dma_wqe_len;
  wire [VDL_QPN_W-1:0] sq_dma_wqe_qpn;
  wire [VDL_TAG_W-1:0] sq_dma_wqe_tag;
  wire dma_sq_wqe_ready;
  wire dma_sq_wqe_rd_valid;
  wire [VDL_DATA_W-1:0] dma_sq_wqe_rd_data;
  wire dma_sq_wqe_rd_first;
  wire dma_sq_wqe_rd_last;
  wire dma_sq_wqe_rd_err;
  wire [VDL_TAG_W-1:0] dma_sq_wqe_rd_tag;
  wire sq_dma_wqe_rd_ready;

  // Payload reads
  wire sq_dma_pl_valid;
  wire [VDL_ADDR_W-1:0] sq_dma_pl_addr;
  wire [VDL_DMA_LEN_W-1:0] sq_dma_pl_len;
  wire [VDL_QPN_W-1:0] sq_dma_pl_qpn;
  wire [VDL_TAG_W-1:0] sq_dma_pl_tag;
  wire dma_sq_pl_ready;
  wire dma_sq_pl_rd_valid;
  wire [VDL_DATA_W-1:0] dma_sq_pl_rd_data;
  wire dma_sq_pl_rd_first;
  wire dma_sq_pl_rd_last;
  wire dma_sq_pl_rd_err;
  wire [VDL_TAG_W-1:0] dma_sq_pl_rd_tag;
  wire sq_dma_pl_rd_ready;
  wire sq_txb_pl_rd_valid;
  wire [VDL_DATA_W-1:0] sq_txb_pl_rd_data;
  wire sq_txb_pl_rd_first;
  wire sq_txb_pl_rd_last;
  wire sq_txb_pl_rd_err;
  wire [VDL_TAG_W-1:0] sq_txb_pl_rd_tag;
  wire txb_sq_pl_rd_ready;

  // Receive WQE fetch
  wire rxo_dma_rwqe_valid;
  wire [VDL_ADDR_W-1:0] rxo_dma_rwqe_addr;
  wire [VDL_DMA_LEN_W-1:0] rxo_dma_rwqe_len;
  wire [VDL_QPN_W-1:0] rxo_dma_rwqe_qpn;
  wire [VDL_TAG_W-1:0] rxo_dma_rwqe_tag;
  wire dma_rxo_rwqe_ready;
  wire dma_rxo_rwqe_rd_valid;
  wire [VDL_DATA_W-1:0] dma_rxo_rwqe_rd_data;
  wire dma_rxo_rwqe_rd_first;
  wire dma_rxo_rwqe_rd_last;
  wire dma_rxo_rwqe_rd_err;
  wire [VDL_TAG_W-1:0] dma_rxo_rwqe_rd_tag;
  wire rxo_dma_rwqe_rd_ready;

  // Page-list reads
  wire mpt_dma_pgl_valid;
  wire [VDL_ADDR_W-1:0] mpt_dma_pgl_addr;
  wire [VDL_DMA_LEN_W-1:0] mpt_dma_pgl_len;
  wire [VDL_QPN_W-1:0] mpt_dma_pgl_qpn;
  wire mpt_dma_pgl_stale;
  wire [VDL_TAG_W-1:0] mpt_dma_pgl_tag;
  wire dma_mpt_pgl_ready;
  wire dma_mpt_pgl_rd_valid;
  wire [VDL_DATA_W-1:0] dma_mpt_pgl_rd_data;
  wire dma_mpt_pgl_rd_first;
  wire dma_mpt_pgl_rd_last;
  wire dma_mpt_pgl_rd_err;
  wire [VDL_TAG_W-1:0] dma_mpt_pgl_rd_tag;
  wire mpt_dma_pgl_rd_ready;

  // Placement writes
  wire rxo_dma_pw_valid;
  wire [VDL_ADDR_W-1:0] rxo_dma_pw_addr;
  wire [VDL_DMA_LEN_W-1:0] rxo_dma_pw_len;
  wire [VDL_QPN_W-1:0] rxo_dma_pw_qpn;
  wire dma_rxo_pw_ready;
  wire [VDL_WSEQ_W-1:0] dma_rxo_pw_seq;
  wire rxo_dma_pw_data_valid;
  wire [VDL_DATA_W-1:0] rxo_dma_pw_data;
  wire rxo_dma_pw_data_last;
  wire dma_rxo_pw_data_ready;

  // CQE writes
  wire host_dma_cw_valid;
  wire [VDL_ADDR_W-1:0] host_dma_cw_addr;
  wire [VDL_DMA_LEN_W-1:0] host_dma_cw_len;
  wire [VDL_QPN_W-1:0] host_dma_cw_qpn;
  wire dma_host_cw_ready;
  wire [VDL_WSEQ_W-1:0] dma_host_cw_seq;
  wire host_dma_cw_data_valid;
  wire [VDL_DATA_W-1:0] host_dma_cw_data;
  wire host_dma_cw_data_last;
  wire dma_host_cw_data_ready;

  // Write fence
  wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // Translation for sq
  wire sq_mpt_req_valid;
  wire [VDL_KEY_W-1:0] sq_mpt_req_key;
  wire [VDL_PD_W-1:0] sq_mpt_req_pd;
  wire [VDL_ADDR_W-1:0] sq_mpt_req_va;
  wire [VDL_DMA_LEN_W-1:0] sq_mpt_req_len;
  wire [VDL_ACCESS_W-1:0] sq_mpt_req_access;
  wire [VDL_TAG_W-1:0] sq_mpt_req_tag;
  wire [VDL_QPN_W-1:0] sq_mpt_req_qpn;
  wire mpt_sq_req_ready;
  wire mpt_sq_rsp_valid;
  wire [VDL_TAG_W-1:0] mpt_sq_rsp_tag;
  wire mpt_sq_rsp_ok;
  wire [VDL_ST_W-1:0] mpt_sq_rsp_status;
  wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa0;
  wire [VDL_DMA_LEN_W-1:0] mpt_sq_rsp_len0;
  wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa1;
  wire mpt_sq_epoch;
  wire sq_mpt_old_busy;

  // Translation for rxo
  wire rxo_mpt_req_valid;
  wire [VDL_KEY_W-1:0] rxo_mpt_req_key;
  wire [VDL_PD_W-1:0] rxo_mpt_req_pd;
  wire [VDL_ADDR_W-1:0] rxo_mpt_req_va;
  wire [VDL_DMA_LEN_W-1:0] rxo_mpt_req_len;
  wire [VDL_ACCESS_W-1:0] rxo_mpt_req_access;
  wire [VDL_TAG_W-1:0] rxo_mpt_req_tag;
  wire [VDL_QPN_W-1:0] rxo_mpt_req_qpn;
  wire rxo_mpt_free_valid;
  wire [VDL_TAG_W-1:0] rxo_mpt_free_tag;
  wire [VDL_WSEQ_W-1:0] rxo_mpt_fence;
  wire mpt_rxo_req_ready;
  wire mpt_rxo_rsp_valid;
  wire [VDL_TAG_W-1:0] mpt_rxo_rsp_tag;
  wire mpt_rxo_rsp_ok;
  wire [VDL_ST_W-1:0] mpt_rxo_rsp_status;
  wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa0;
  wire [VDL_DMA_LEN_W-1:0] mpt_rxo_rsp_len0;
  wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa1;

  // Transmit descriptors
  wire sq_txb_desc_valid;
  wire [VDL_QPN_W-1:0] sq_txb_desc_qpn;
  wire [VDL_OPC_W-1:0] sq_txb_desc_opcode;
  wire [VDL_FLAGS_W-1:0] sq_txb_desc_flags;
  wire [VDL_PSN_W-1:0] sq_txb_desc_psn;
  wire [VDL_MSN_W-1:0] sq_txb_desc_msn;
  wire [VDL_LEN_W-1:0] sq_txb_desc_offset;
  wire [VDL_LEN_W-1:0] sq_txb_desc_msg_len;
  wire [VDL_ADDR_W-1:0] sq_txb_desc_raddr;
  wire [VDL_KEY_W-1:0] sq_txb_desc_rkey;
  wire [VDL_IMM_W-1:0] sq_txb_desc_imm;
  wire [VDL_TS_W-1:0] sq_txb_desc_ts;
  wire [VDL_ADDR_W-1:0] sq_txb_desc_sink_addr;
  wire [VDL_KEY_W-1:0] sq_txb_desc_sink_key;
  wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_pay_len;
  wire [VDL_SEG_COUNT_W-1:0] sq_txb_desc_seg_count;
  wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_seg0_len;
  wire [VDL_CLASS_W-1:0] sq_txb_desc_class;
  wire txb_sq_desc_ready;

  // ACK and NAK frames
  wire loss_txb_ack_valid;
  wire [VDL_QPN_W-1:0] loss_txb_ack_qpn;
  wire [VDL_OPC_W-1:0] loss_txb_ack_opcode;
  wire [VDL_SYN_W-1:0] loss_txb_ack_syndrome;
  wire [VDL_PSN_W-1:0] loss_txb_ack_psn;
  wire [VDL_MSN_W-1:0] loss_txb_ack_msn;
  wire [VDL_TS_W-1:0] loss_txb_ack_echo_ts;
  wire [VDL_WINDOW-1:0] loss_txb_ack_sack;
  wire [VDL_CLASS_W-1:0] loss_txb_ack_class;
  wire txb_loss_ack_ready;

  // Received requests
  wire rxp_rxo_pkt_valid;
  wire [VDL_QPN_W-1:0] rxp_rxo_pkt_qpn;
  wire [VDL_OPC_W-1:0] rxp_rxo_pkt_opcode;
  wire [VDL_FLAGS_W-1:0] rxp_rxo_pkt_flags;
  wire [VDL_PSN_W-1:0] rxp_rxo_pkt_psn;
  wire [VDL_MSN_W-1:0] rxp_rxo_pkt_msn;
  wire [VDL_LEN_W-1:0] rxp_rxo_pkt_offset;
  wire [VDL_LEN_W-1:0] rxp_rxo_pkt_msg_len;
  wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_raddr;
  wire [VDL_KEY_W-1:0] rxp_rxo_pkt_rkey;
  wire [VDL_IMM_W-1:0] rxp_rxo_pkt_imm;
  wire [VDL_TS_W-1:0] rxp_rxo_pkt_ts;
  wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_sink_addr;
  wire [VDL_KEY_W-1:0] rxp_rxo_pkt_sink_key;
  wire [VDL_DMA_LEN_W-1:0] rxp_rxo_pkt_pay_len;
  wire [VDL_BUF_HANDLE_W-1:0] rxp_rxo_pkt_handle;
  wire rxo_rxp_pkt_ready;

  // Received ACKs
  wire rxp_loss_pkt_valid;
  wire [VDL_QPN_W-1:0] rxp_loss_pkt_qpn;
  wire [VDL_OPC_W-1:0] rxp_loss_pkt_opcode;
  wire [VDL_SYN_W-1:0] rxp_loss_pkt_syndrome;
  wire [VDL_PSN_W-1:0] rxp_loss_pkt_psn;
  wire [VDL_MSN_W-1:0] rxp_loss_pkt_msn;
  wire [VDL_TS_W-1:0] rxp_loss_pkt_echo_ts;
  wire [VDL_WINDOW-1:0] rxp_loss_pkt_sack;
  wire loss_rxp_pkt_ready;

  // Receive buffer reads
  wire rxo_rxp_rd_valid;
  wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_rd_handle;
  wire rxo_rxp_free_valid;
  wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_free_handle;
  wire rxp_rxo_rd_ready;
  wire rxp_rxo_data_valid;
  wire [VDL_DATA_W-1:0] rxp_rxo_data;
  wire rxp_rxo_data_last;
  wire rxo_rxp_data_ready;

  // ACK requests
  wire rxo_loss_ackq_valid;
  wire [VDL_QPN_W-1:0] rxo_loss_ackq_qpn;
  wire rxo_loss_park_valid;
  wire [VDL_QPN_W-1:0] rxo_loss_park_qpn;
  wire rxo_loss_job_freed;
  wire rxo_loss_job_released;
  wire tmr_loss_ackq_valid;
  wire [VDL_QPN_W-1:0] tmr_loss_ackq_qpn;

  // READ responses
  wire rxo_loss_rdresp_valid;
  wire [VDL_QPN_W-1:0] rxo_loss_rdresp_qpn;
  wire [VDL_PSN_W-1:0] rxo_loss_rdresp_psn;
  wire [VDL_TS_W-1:0] rxo_loss_rdresp_echo_ts;
  wire loss_rxo_rdresp_ready;

  // Timer commands
  wire sq_tmr_arm_valid;
  wire [VDL_QPN_W-1:0] sq_tmr_arm_qpn;
  wire loss_tmr_valid;
  wire [VDL_QPN_W-1:0] loss_tmr_qpn;
  wire [VDL_TMR_CMD_W-1:0] loss_tmr_cmd;
  wire [VDL_TICK_W-1:0] loss_tmr_ticks;
  wire loss_obs_mark_valid;
  wire [VDL_QPN_W-1:0] loss_obs_mark_qpn;
  wire [VDL_RETX_CAUSE_W-1:0] loss_obs_mark_cause;
  wire rxo_tmr_arm_valid;
  wire [VDL_QPN_W-1:0] rxo_tmr_arm_qpn;
  wire [VDL_TICK_W-1:0] rxo_tmr_arm_ticks;

  // READ jobs
  wire sq_rxo_rdjob_avail;
  wire rxo_sq_rdjob_reserve;
  wire rxo_sq_rdjob_release;
  wire rxo_sq_rdjob_exec_valid;
  wire [VDL_QPN_W-1:0] rxo_sq_rdjob_exec_qpn;
  wire sq_rxo_rdjob_free_valid;
  wire [VDL_QPN_W-1:0] sq_rxo_rdjob_free_qpn;
  wire rxo_sq_rdjob_valid;
  wire [VDL_QPN_W-1:0] rxo_sq_rdjob_qpn;
  wire [VDL_PSN_W-1:0] rxo_sq_rdjob_psn;
  wire [VDL_COUNT_W-1:0] rxo_sq_rdjob_count;
  wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_addr;
  wire [VDL_KEY_W-1:0] rxo_sq_rdjob_key;
  wire [VDL_LEN_W-1:0] rxo_sq_rdjob_offset;
  wire [VDL_LEN_W-1:0] rxo_sq_rdjob_msg_len;
  wire [VDL_ADDR_W-1:0] rxo_sq_rdjob_sink_addr;
  wire [VDL_KEY_W-1:0] rxo_sq_rdjob_sink_key;
  wire [VDL_TS_W-1:0] rxo_sq_rdjob_ts;

  // READ placement fences
  wire rxo_sq_rdfence_valid;
  wire [VDL_QPN_W-1:0] rxo_sq_rdfence_qpn;
  wire [VDL_PSN_W-1:0] rxo_sq_rdfence_psn;
  wire [VDL_WSEQ_W-1:0] rxo_sq_rdfence_seq;
  wire rxo_sq_rderr_valid;
  wire [VDL_QPN_W-1:0] rxo_sq_rderr_qpn;

  // Counter events
  wire txb_obs_evt_valid;
  wire [VDL_EVT_W-1:0] txb_obs_evt_id;
  wire [VDL_QPN_W-1:0] txb_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] txb_obs_evt_bytes;
  wire rxp_obs_evt_valid;
  wire [VDL_EVT_W-1:0] rxp_obs_evt_id;
  wire [VDL_QPN_W-1:0] rxp_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] rxp_obs_evt_bytes;
  wire rxo_obs_evt_valid;
  wire [VDL_EVT_W-1:0] rxo_obs_evt_id;
  wire [VDL_QPN_W-1:0] rxo_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] rxo_obs_evt_bytes;
  wire sq_obs_evt_valid;
  wire [VDL_EVT_W-1:0] sq_obs_evt_id;
  wire [VDL_QPN_W-1:0] sq_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] sq_obs_evt_bytes;
  wire tmr_obs_evt_valid;
  wire [VDL_EVT_W-1:0] tmr_obs_evt_id;
  wire [VDL_QPN_W-1:0] tmr_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] tmr_obs_evt_bytes;
  wire ctx_obs_evt_valid;
  wire [VDL_EVT_W-1:0] ctx_obs_evt_id;
  wire [VDL_QPN_W-1:0] ctx_obs_evt_qpn;
  wire [VDL_CHARGE_W-1:0] ctx_obs_evt_bytes;

  // Counter readout
  wire host_obs_rd_valid;
  wire [VDL_CNT_INDEX_W-1:0] host_obs_rd_index;
  wire obs_host_rd_done;
  wire [VDL_CNT_W-1:0] obs_host_rd_data;

  // Core reset release
  vdl_rst_sync u_core_rst (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  vdl_ctx u_ctx (
      .clk(clk),
      .rst_n(core_rst_n),
      .sq_ctx_drained_valid(sq_ctx_drained_valid),
      .sq_ctx_drained_qpn(sq_ctx_drained_qpn),
      .rxo_ctx_drained_valid(rxo_ctx_drained_valid),
      .rxo_ctx_drained_qpn(rxo_ctx_drained_qpn),
      .ctx_mpt_drain_qpn(ctx_mpt_drain_qpn),
      .mpt_ctx_drain_busy(mpt_ctx_drain_busy),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_cfg_pool_resv(host_cfg_pool_resv),
      .host_cfg_pool_limit(host_cfg_pool_limit),
      .host_ctx_req_valid(host_ctx_req_valid),
      .host_ctx_req_qpn(host_ctx_req_qpn),
      .host_ctx_req_op(host_ctx_req_op),
      .host_ctx_req_arg(host_ctx_req_arg),
      .ctx_host_req_ready(ctx_host_req_ready),
      .ctx_host_rsp_valid(ctx_host_rsp_valid),
      .ctx_host_rsp_res(ctx_host_rsp_res),
      .dma_ctx_err_valid(dma_ctx_err_valid),
      .dma_ctx_err_qpn(dma_ctx_err_qpn),
      .dma_ctx_err_cause(dma_ctx_err_cause),
      .ctx_dma_err_ready(ctx_dma_err_ready),
      .sq_ctx_err_valid(sq_ctx_err_valid),
      .sq_ctx_err_qpn(sq_ctx_err_qpn),
      .sq_ctx_err_cause(sq_ctx_err_cause),
      .sq_ctx_err_syn(sq_ctx_err_syn),
      .sq_ctx_err_psn(sq_ctx_err_psn),
      .sq_ctx_err_resend(sq_ctx_err_resend),
      .ctx_sq_err_ready(ctx_sq_err_ready),
      .host_ctx_err_valid(host_ctx_err_valid),
      .host_ctx_err_qpn(host_ctx_err_qpn),
      .host_ctx_err_cause(host_ctx_err_cause),
      .ctx_host_err_ready(ctx_host_err_ready),
      .sq_ctx_req_valid(sq_ctx_req_valid),
      .sq_ctx_req_qpn(sq_ctx_req_qpn),
      .sq_ctx_req_op(sq_ctx_req_op),
      .sq_ctx_req_arg(sq_ctx_req_arg),
      .sq_ctx_req_tag(sq_ctx_req_tag),
      .ctx_sq_req_ready(ctx_sq_req_ready),
      .ctx_sq_rsp_valid(ctx_sq_rsp_valid),
      .ctx_sq_rsp_qpn(ctx_sq_rsp_qpn),
      .ctx_sq_rsp_op(ctx_sq_rsp_op),
      .ctx_sq_rsp_ok(ctx_sq_rsp_ok),
      .ctx_sq_rsp_res(ctx_sq_rsp_res),
      .ctx_sq_rsp_tag(ctx_sq_rsp_tag),
      .rxo_ctx_req_valid(rxo_ctx_req_valid),
      .rxo_ctx_req_qpn(rxo_ctx_req_qpn),
      .rxo_ctx_req_op(rxo_ctx_req_op),
      .rxo_ctx_req_arg(rxo_ctx_req_arg),
      .rxo_ctx_req_tag(rxo_ctx_req_tag),
      .ctx_rxo_req_ready(ctx_rxo_req_ready),
      .ctx_rxo_rsp_valid(ctx_rxo_rsp_valid),
      .ctx_rxo_rsp_qpn(ctx_rxo_rsp_qpn),
      .ctx_rxo_rsp_op(ctx_rxo_rsp_op),
      .ctx_rxo_rsp_ok(ctx_rxo_rsp_ok),
      .ctx_rxo_rsp_res(ctx_rxo_rsp_res),
      .ctx_rxo_rsp_tag(ctx_rxo_rsp_tag),
      .loss_ctx_req_valid(loss_ctx_req_valid),
      .loss_ctx_req_qpn(loss_ctx_req_qpn),
      .loss_ctx_req_op(loss_ctx_req_op),
      .loss_ctx_req_arg(loss_ctx_req_arg),
      .loss_ctx_req_tag(loss_ctx_req_tag),
      .ctx_loss_req_ready(ctx_loss_req_ready),
      .ctx_loss_rsp_valid(ctx_loss_rsp_valid),
      .ctx_loss_rsp_qpn(ctx_loss_rsp_qpn),
      .ctx_loss_rsp_op(ctx_loss_rsp_op),
      .ctx_loss_rsp_ok(ctx_loss_rsp_ok),
      .ctx_loss_rsp_res(ctx_loss_rsp_res),
      .ctx_loss_rsp_tag(ctx_loss_rsp_tag),
      .ctx_loss_ackq_valid(ctx_loss_ackq_valid),
      .ctx_loss_ackq_qpn(ctx_loss_ackq_qpn),
      .tmr_ctx_req_valid(tmr_ctx_req_valid),
      .tmr_ctx_req_qpn(tmr_ctx_req_qpn),
      .tmr_ctx_req_op(tmr_ctx_req_op),
      .tmr_ctx_req_arg(tmr_ctx_req_arg),
      .tmr_ctx_req_tag(tmr_ctx_req_tag),
      .ctx_tmr_req_ready(ctx_tmr_req_ready),
      .ctx_tmr_rsp_valid(ctx_tmr_rsp_valid),
      .ctx_tmr_rsp_qpn(ctx_tmr_rsp_qpn),
      .ctx_tmr_rsp_op(ctx_tmr_rsp_op),
      .ctx_tmr_rsp_ok(ctx_tmr_rsp_ok),
      .ctx_tmr_rsp_res(ctx_tmr_rsp_res),
      .ctx_tmr_rsp_tag(ctx_tmr_rsp_tag),
      .obs_ctx_snap_valid(obs_ctx_snap_valid),
      .obs_ctx_snap_qpn(obs_ctx_snap_qpn),
      .ctx_obs_snap_ready(ctx_obs_snap_ready),
      .ctx_obs_snap_done(ctx_obs_snap_done),
      .ctx_obs_snap_data(ctx_obs_snap_data),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .ctx_obs_evt_valid(ctx_obs_evt_valid),
      .ctx_obs_evt_id(ctx_obs_evt_id),
      .ctx_obs_evt_qpn(ctx_obs_evt_qpn),
      .ctx_obs_evt_bytes(ctx_obs_evt_bytes)
  );

  vdl_dma u_dma (
      .clk(clk),
      .rst_n(core_rst_n),
      .m_axi_rready(m_axi_rready),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rid(m_axi_rid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arid(m_axi_arid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bid(m_axi_bid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_awready(m_axi_awready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awid(m_axi_awid),
      .dma_ctx_err_valid(dma_ctx_err_valid),
      .dma_ctx_err_qpn(dma_ctx_err_qpn),
      .dma_ctx_err_cause(dma_ctx_err_cause),
      .ctx_dma_err_ready(ctx_dma_err_ready),
      .sq_dma_wqe_valid(sq_dma_wqe_valid),
      .sq_dma_wqe_addr(sq_dma_wqe_addr),
      .sq_dma_wqe_len(sq_dma_wqe_len),
      .sq_dma_wqe_qpn(sq_dma_wqe_qpn),
      .sq_dma_wqe_tag(sq_dma_wqe_tag),
      .dma_sq_wqe_ready(dma_sq_wqe_ready),
      .dma_sq_wqe_rd_valid(dma_sq_wqe_rd_valid),
      .dma_sq_wqe_rd_data(dma_sq_wqe_rd_data),
      .dma_sq_wqe_rd_first(dma_sq_wqe_rd_first),
      .dma_sq_wqe_rd_last(dma_sq_wqe_rd_last),
      .dma_sq_wqe_rd_err(dma_sq_wqe_rd_err),
      .dma_sq_wqe_rd_tag(dma_sq_wqe_rd_tag),
      .sq_dma_wqe_rd_ready(sq_dma_wqe_rd_ready),
      .sq_dma_pl_valid(sq_dma_pl_valid),
      .sq_dma_pl_addr(sq_dma_pl_addr),
      .sq_dma_pl_len(sq_dma_pl_len),
      .sq_dma_pl_qpn(sq_dma_pl_qpn),
      .sq_dma_pl_tag(sq_dma_pl_tag),
      .dma_sq_pl_ready(dma_sq_pl_ready),
      .dma_txb_pl_rd_valid(dma_sq_pl_rd_valid),
      .dma_txb_pl_rd_data(dma_sq_pl_rd_data),
      .dma_txb_pl_rd_first(dma_sq_pl_rd_first),
      .dma_txb_pl_rd_last(dma_sq_pl_rd_last),
      .dma_txb_pl_rd_err(dma_sq_pl_rd_err),
      .dma_txb_pl_rd_tag(dma_sq_pl_rd_tag),
      .txb_dma_pl_rd_ready(sq_dma_pl_rd_ready),
      .rxo_dma_rwqe_valid(rxo_dma_rwqe_valid),
      .rxo_dma_rwqe_addr(rxo_dma_rwqe_addr),
      .rxo_dma_rwqe_len(rxo_dma_rwqe_len),
      .rxo_dma_rwqe_qpn(rxo_dma_rwqe_qpn),
      .rxo_dma_rwqe_tag(rxo_dma_rwqe_tag),
      .dma_rxo_rwqe_ready(dma_rxo_rwqe_ready),
      .dma_rxo_rwqe_rd_valid(dma_rxo_rwqe_rd_valid),
      .dma_rxo_rwqe_rd_data(dma_rxo_rwqe_rd_data),
      .dma_rxo_rwqe_rd_first(dma_rxo_rwqe_rd_first),
      .dma_rxo_rwqe_rd_last(dma_rxo_rwqe_rd_last),
      .dma_rxo_rwqe_rd_err(dma_rxo_rwqe_rd_err),
      .dma_rxo_rwqe_rd_tag(dma_rxo_rwqe_rd_tag),
      .rxo_dma_rwqe_rd_ready(rxo_dma_rwqe_rd_ready),
      .mpt_dma_pgl_valid(mpt_dma_pgl_valid),
      .mpt_dma_pgl_addr(mpt_dma_pgl_addr),
      .mpt_dma_pgl_len(mpt_dma_pgl_len),
      .mpt_dma_pgl_qpn(mpt_dma_pgl_qpn),
      .mpt_dma_pgl_stale(mpt_dma_pgl_stale),
      .mpt_dma_pgl_tag(mpt_dma_pgl_tag),
      .dma_mpt_pgl_ready(dma_mpt_pgl_ready),
      .dma_mpt_pgl_rd_valid(dma_mpt_pgl_rd_valid),
      .dma_mpt_pgl_rd_data(dma_mpt_pgl_rd_data),
      .dma_mpt_pgl_rd_first(dma_mpt_pgl_rd_first),
      .dma_mpt_pgl_rd_last(dma_mpt_pgl_rd_last),
      .dma_mpt_pgl_rd_err(dma_mpt_pgl_rd_err),
      .dma_mpt_pgl_rd_tag(dma_mpt_pgl_rd_tag),
      .mpt_dma_pgl_rd_ready(mpt_dma_pgl_rd_ready),
      .rxo_dma_pw_valid(rxo_dma_pw_valid),
      .rxo_dma_pw_addr(rxo_dma_pw_addr),
      .rxo_dma_pw_len(rxo_dma_pw_len),
      .rxo_dma_pw_qpn(rxo_dma_pw_qpn),
      .dma_rxo_pw_ready(dma_rxo_pw_ready),
      .dma_rxo_pw_seq(dma_rxo_pw_seq),
      .rxo_dma_pw_data_valid(rxo_dma_pw_data_valid),
      .rxo_dma_pw_data(rxo_dma_pw_data),
      .rxo_dma_pw_data_last(rxo_dma_pw_data_last),
      .dma_rxo_pw_data_ready(dma_rxo_pw_data_ready),
      .host_dma_cw_valid(host_dma_cw_valid),
      .host_dma_cw_addr(host_dma_cw_addr),
      .host_dma_cw_len(host_dma_cw_len),
      .host_dma_cw_qpn(host_dma_cw_qpn),
      .dma_host_cw_ready(dma_host_cw_ready),
      .dma_host_cw_seq(dma_host_cw_seq),
      .host_dma_cw_data_valid(host_dma_cw_data_valid),
      .host_dma_cw_data(host_dma_cw_data),
      .host_dma_cw_data_last(host_dma_cw_data_last),
      .dma_host_cw_data_ready(dma_host_cw_data_ready),
      .dma_wr_done_seq(dma_wr_done_seq),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg)
  );

  vdl_host u_host (
      .clk(clk),
      .rst_n(core_rst_n),
      .irq_err(irq_err),
      .irq_cq(irq_cq),
      .s_axil_rready(s_axil_rready),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_arready(s_axil_arready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_bready(s_axil_bready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_wready(s_axil_wready),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_awready(s_axil_awready),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awaddr(s_axil_awaddr),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_cfg_mac(host_cfg_mac),
      .host_cfg_ip(host_cfg_ip),
      .host_cfg_udp_port(host_cfg_udp_port),
      .host_cfg_tx_enable(host_cfg_tx_enable),
      .host_cfg_rx_enable(host_cfg_rx_enable),
      .host_cfg_tick(host_cfg_tick),
      .host_cfg_rto_min(host_cfg_rto_min),
      .host_cfg_rto_max(host_cfg_rto_max),
      .host_cfg_rto_init(host_cfg_rto_init),
      .host_cfg_class_type(host_cfg_class_type),
      .host_cfg_class_share(host_cfg_class_share),
      .host_cfg_class_rate(host_cfg_class_rate),
      .host_cfg_pool_resv(host_cfg_pool_resv),
      .host_cfg_pool_limit(host_cfg_pool_limit),
      .host_cfg_cnt_qp_sel(host_cfg_cnt_qp_sel),
      .host_ctx_req_valid(host_ctx_req_valid),
      .host_ctx_req_qpn(host_ctx_req_qpn),
      .host_ctx_req_op(host_ctx_req_op),
      .host_ctx_req_arg(host_ctx_req_arg),
      .ctx_host_req_ready(ctx_host_req_ready),
      .ctx_host_rsp_valid(ctx_host_rsp_valid),
      .ctx_host_rsp_res(ctx_host_rsp_res),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .host_mpt_wr_valid(host_mpt_wr_valid),
      .host_mpt_wr_arg(host_mpt_wr_arg),
      .mpt_host_wr_done(mpt_host_wr_done),
      .mpt_host_wr_status(mpt_host_wr_status),
      .mpt_host_hit_count(mpt_host_hit_count),
      .mpt_host_miss_count(mpt_host_miss_count),
      .host_sched_pacer_valid(host_sched_pacer_valid),
      .host_sched_pacer_qpn(host_sched_pacer_qpn),
      .host_sched_pacer_rate(host_sched_pacer_rate),
      .host_sched_pacer_burst(host_sched_pacer_burst),
      .host_sq_db_valid(host_sq_db_valid),
      .host_sq_db_qpn(host_sq_db_qpn),
      .host_sq_db_pi(host_sq_db_pi),
      .sq_host_db_ready(sq_host_db_ready),
      .host_rxo_db_valid(host_rxo_db_valid),
      .host_rxo_db_qpn(host_rxo_db_qpn),
      .host_rxo_db_pi(host_rxo_db_pi),
      .rxo_host_db_ready(rxo_host_db_ready),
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
      .rxo_host_cqe_valid(rxo_host_cqe_valid),
      .rxo_host_cqe_cq(rxo_host_cqe_cq),
      .rxo_host_cqe_qpn(rxo_host_cqe_qpn),
      .rxo_host_cqe_opcode(rxo_host_cqe_opcode),
      .rxo_host_cqe_status(rxo_host_cqe_status),
      .rxo_host_cqe_wqe_index(rxo_host_cqe_wqe_index),
      .rxo_host_cqe_byte_len(rxo_host_cqe_byte_len),
      .rxo_host_cqe_imm(rxo_host_cqe_imm),
      .rxo_host_cqe_fence(rxo_host_cqe_fence),
      .host_rxo_cqe_ready(host_rxo_cqe_ready),
      .host_ctx_err_valid(host_ctx_err_valid),
      .host_ctx_err_qpn(host_ctx_err_qpn),
      .host_ctx_err_cause(host_ctx_err_cause),
      .ctx_host_err_ready(ctx_host_err_ready),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .host_dma_cw_valid(host_dma_cw_valid),
      .host_dma_cw_addr(host_dma_cw_addr),
      .host_dma_cw_len(host_dma_cw_len),
      .host_dma_cw_qpn(host_dma_cw_qpn),
      .dma_host_cw_ready(dma_host_cw_ready),
      .dma_host_cw_seq(dma_host_cw_seq),
      .host_dma_cw_data_valid(host_dma_cw_data_valid),
      .host_dma_cw_data(host_dma_cw_data),
      .host_dma_cw_data_last(host_dma_cw_data_last),
      .dma_host_cw_data_ready(dma_host_cw_data_ready),
      .dma_wr_done_seq(dma_wr_done_seq),
      .host_obs_rd_valid(host_obs_rd_valid),
      .host_obs_rd_index(host_obs_rd_index),
      .obs_host_rd_done(obs_host_rd_done),
      .obs_host_rd_data(obs_host_rd_data)
  );

  vdl_sq u_sq (
      .clk(clk),
      .rst_n(core_rst_n),
      .sq_ctx_drained_valid(sq_ctx_drained_valid),
      .sq_ctx_drained_qpn(sq_ctx_drained_qpn),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .host_sq_db_valid(host_sq_db_valid),
      .host_sq_db_qpn(host_sq_db_qpn),
      .host_sq_db_pi(host_sq_db_pi),
      .sq_host_db_ready(sq_host_db_ready),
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
      .sq_ctx_err_valid(sq_ctx_err_valid),
      .sq_ctx_err_qpn(sq_ctx_err_qpn),
      .sq_ctx_err_cause(sq_ctx_err_cause),
      .sq_ctx_err_syn(sq_ctx_err_syn),
      .sq_ctx_err_psn(sq_ctx_err_psn),
      .sq_ctx_err_resend(sq_ctx_err_resend),
      .ctx_sq_err_ready(ctx_sq_err_ready),
      .sq_ctx_req_valid(sq_ctx_req_valid),
      .sq_ctx_req_qpn(sq_ctx_req_qpn),
      .sq_ctx_req_op(sq_ctx_req_op),
      .sq_ctx_req_arg(sq_ctx_req_arg),
      .sq_ctx_req_tag(sq_ctx_req_tag),
      .ctx_sq_req_ready(ctx_sq_req_ready),
      .ctx_sq_rsp_valid(ctx_sq_rsp_valid),
      .ctx_sq_rsp_qpn(ctx_sq_rsp_qpn),
      .ctx_sq_rsp_op(ctx_sq_rsp_op),
      .ctx_sq_rsp_ok(ctx_sq_rsp_ok),
      .ctx_sq_rsp_res(ctx_sq_rsp_res),
      .ctx_sq_rsp_tag(ctx_sq_rsp_tag),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .sq_sched_prep_valid(sq_sched_prep_valid),
      .sq_sched_prep_qpn(sq_sched_prep_qpn),
      .sq_sched_prep_new(sq_sched_prep_new),
      .sq_sched_prep_retx(sq_sched_prep_retx),
      .sq_sched_prep_rdresp(sq_sched_prep_rdresp),
      .sq_sched_prep_bytes(sq_sched_prep_bytes),
      .sq_sched_prep_end(sq_sched_prep_end),
      .sched_sq_grant_valid(sched_sq_grant_valid),
      .sched_sq_grant_qpn(sched_sq_grant_qpn),
      .sched_sq_grant_kind(sched_sq_grant_kind),
      .sq_sched_charge_valid(sq_sched_charge_valid),
      .sq_sched_charge_qpn(sq_sched_charge_qpn),
      .sq_sched_charge_class(sq_sched_charge_class),
      .sq_sched_charge_bytes(sq_sched_charge_bytes),
      .sq_sched_backlog(sq_sched_backlog),
      .sq_sched_room(sq_sched_room),
      .sq_dma_wqe_valid(sq_dma_wqe_valid),
      .sq_dma_wqe_addr(sq_dma_wqe_addr),
      .sq_dma_wqe_len(sq_dma_wqe_len),
      .sq_dma_wqe_qpn(sq_dma_wqe_qpn),
      .sq_dma_wqe_tag(sq_dma_wqe_tag),
      .dma_sq_wqe_ready(dma_sq_wqe_ready),
      .dma_sq_wqe_rd_valid(dma_sq_wqe_rd_valid),
      .dma_sq_wqe_rd_data(dma_sq_wqe_rd_data),
      .dma_sq_wqe_rd_first(dma_sq_wqe_rd_first),
      .dma_sq_wqe_rd_last(dma_sq_wqe_rd_last),
      .dma_sq_wqe_rd_err(dma_sq_wqe_rd_err),
      .dma_sq_wqe_rd_tag(dma_sq_wqe_rd_tag),
      .sq_dma_wqe_rd_ready(sq_dma_wqe_rd_ready),
      .sq_dma_pl_valid(sq_dma_pl_valid),
      .sq_dma_pl_addr(sq_dma_pl_addr),
      .sq_dma_pl_len(sq_dma_pl_len),
      .sq_dma_pl_qpn(sq_dma_pl_qpn),
      .sq_dma_pl_tag(sq_dma_pl_tag),
      .dma_sq_pl_ready(dma_sq_pl_ready),
      .dma_wr_done_seq(dma_wr_done_seq),
      .dma_err_valid(dma_ctx_err_valid),
      .dma_err_qpn(dma_ctx_err_qpn),
      .dma_err_ready(ctx_dma_err_ready),
      .sq_mpt_req_valid(sq_mpt_req_valid),
      .sq_mpt_req_key(sq_mpt_req_key),
      .sq_mpt_req_pd(sq_mpt_req_pd),
      .sq_mpt_req_va(sq_mpt_req_va),
      .sq_mpt_req_len(sq_mpt_req_len),
      .sq_mpt_req_access(sq_mpt_req_access),
      .sq_mpt_req_tag(sq_mpt_req_tag),
      .sq_mpt_req_qpn(sq_mpt_req_qpn),
      .mpt_sq_req_ready(mpt_sq_req_ready),
      .mpt_sq_rsp_valid(mpt_sq_rsp_valid),
      .mpt_sq_rsp_tag(mpt_sq_rsp_tag),
      .mpt_sq_rsp_ok(mpt_sq_rsp_ok),
      .mpt_sq_rsp_status(mpt_sq_rsp_status),
      .mpt_sq_rsp_pa0(mpt_sq_rsp_pa0),
      .mpt_sq_rsp_len0(mpt_sq_rsp_len0),
      .mpt_sq_rsp_pa1(mpt_sq_rsp_pa1),
      .mpt_sq_epoch(mpt_sq_epoch),
      .sq_mpt_old_busy(sq_mpt_old_busy),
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
      .txb_obs_evt_valid(txb_obs_evt_valid),
      .txb_obs_evt_id(txb_obs_evt_id),
      .sq_tmr_arm_valid(sq_tmr_arm_valid),
      .sq_tmr_arm_qpn(sq_tmr_arm_qpn),
      .sq_rxo_rdjob_avail(sq_rxo_rdjob_avail),
      .rxo_sq_rdjob_reserve(rxo_sq_rdjob_reserve),
      .rxo_sq_rdjob_release(rxo_sq_rdjob_release),
      .rxo_sq_rdjob_exec_valid(rxo_sq_rdjob_exec_valid),
      .rxo_sq_rdjob_exec_qpn(rxo_sq_rdjob_exec_qpn),
      .sq_rxo_rdjob_free_valid(sq_rxo_rdjob_free_valid),
      .sq_rxo_rdjob_free_qpn(sq_rxo_rdjob_free_qpn),
      .rxo_sq_rdjob_valid(rxo_sq_rdjob_valid),
      .rxo_sq_rdjob_qpn(rxo_sq_rdjob_qpn),
      .rxo_sq_rdjob_psn(rxo_sq_rdjob_psn),
      .rxo_sq_rdjob_count(rxo_sq_rdjob_count),
      .rxo_sq_rdjob_addr(rxo_sq_rdjob_addr),
      .rxo_sq_rdjob_key(rxo_sq_rdjob_key),
      .rxo_sq_rdjob_offset(rxo_sq_rdjob_offset),
      .rxo_sq_rdjob_msg_len(rxo_sq_rdjob_msg_len),
      .rxo_sq_rdjob_sink_addr(rxo_sq_rdjob_sink_addr),
      .rxo_sq_rdjob_sink_key(rxo_sq_rdjob_sink_key),
      .rxo_sq_rdjob_ts(rxo_sq_rdjob_ts),
      .rxo_sq_rdfence_valid(rxo_sq_rdfence_valid),
      .rxo_sq_rdfence_qpn(rxo_sq_rdfence_qpn),
      .rxo_sq_rdfence_psn(rxo_sq_rdfence_psn),
      .rxo_sq_rdfence_seq(rxo_sq_rdfence_seq),
      .rxo_sq_rderr_valid(rxo_sq_rderr_valid),
      .rxo_sq_rderr_qpn(rxo_sq_rderr_qpn),
      .sq_obs_evt_valid(sq_obs_evt_valid),
      .sq_obs_evt_id(sq_obs_evt_id),
      .sq_obs_evt_qpn(sq_obs_evt_qpn),
      .sq_obs_evt_bytes(sq_obs_evt_bytes)
  );

  vdl_sched u_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_cfg_tx_enable(host_cfg_tx_enable),
      .host_cfg_class_type(host_cfg_class_type),
      .host_cfg_class_share(host_cfg_class_share),
      .host_cfg_class_rate(host_cfg_class_rate),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .host_sched_pacer_valid(host_sched_pacer_valid),
      .host_sched_pacer_qpn(host_sched_pacer_qpn),
      .host_sched_pacer_rate(host_sched_pacer_rate),
      .host_sched_pacer_burst(host_sched_pacer_burst),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .sq_sched_prep_valid(sq_sched_prep_valid),
      .sq_sched_prep_qpn(sq_sched_prep_qpn),
      .sq_sched_prep_new(sq_sched_prep_new),
      .sq_sched_prep_retx(sq_sched_prep_retx),
      .sq_sched_prep_rdresp(sq_sched_prep_rdresp),
      .sq_sched_prep_bytes(sq_sched_prep_bytes),
      .sq_sched_prep_end(sq_sched_prep_end),
      .sched_sq_grant_valid(sched_sq_grant_valid),
      .sched_sq_grant_qpn(sched_sq_grant_qpn),
      .sched_sq_grant_kind(sched_sq_grant_kind),
      .sq_sched_charge_valid(sq_sched_charge_valid),
      .sq_sched_charge_qpn(sq_sched_charge_qpn),
      .sq_sched_charge_class(sq_sched_charge_class),
      .sq_sched_charge_bytes(sq_sched_charge_bytes),
      .sq_sched_backlog(sq_sched_backlog),
      .sq_sched_room(sq_sched_room),
      .loss_sched_ack_req(loss_sched_ack_req),
      .sched_loss_ack_grant(sched_loss_ack_grant)
  );

  vdl_txb u_txb (
      .clk(clk),
      .rst_n(core_rst_n),
      .tx_axis_tready(tx_axis_tready),
      .tx_axis_tvalid(tx_axis_tvalid),
      .tx_axis_tlast(tx_axis_tlast),
      .tx_axis_tkeep(tx_axis_tkeep),
      .tx_axis_tdata(tx_axis_tdata),
      .host_cfg_mac(host_cfg_mac),
      .host_cfg_ip(host_cfg_ip),
      .host_cfg_udp_port(host_cfg_udp_port),
      .host_cfg_tx_enable(host_cfg_tx_enable),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .dma_txb_pl_rd_valid(sq_txb_pl_rd_valid),
      .dma_txb_pl_rd_data(sq_txb_pl_rd_data),
      .dma_txb_pl_rd_first(sq_txb_pl_rd_first),
      .dma_txb_pl_rd_last(sq_txb_pl_rd_last),
      .dma_txb_pl_rd_err(sq_txb_pl_rd_err),
      .dma_txb_pl_rd_tag(sq_txb_pl_rd_tag),
      .txb_dma_pl_rd_ready(txb_sq_pl_rd_ready),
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
      .loss_txb_ack_valid(loss_txb_ack_valid),
      .loss_txb_ack_qpn(loss_txb_ack_qpn),
      .loss_txb_ack_opcode(loss_txb_ack_opcode),
      .loss_txb_ack_syndrome(loss_txb_ack_syndrome),
      .loss_txb_ack_psn(loss_txb_ack_psn),
      .loss_txb_ack_msn(loss_txb_ack_msn),
      .loss_txb_ack_echo_ts(loss_txb_ack_echo_ts),
      .loss_txb_ack_sack(loss_txb_ack_sack),
      .loss_txb_ack_class(loss_txb_ack_class),
      .txb_loss_ack_ready(txb_loss_ack_ready),
      .txb_obs_evt_valid(txb_obs_evt_valid),
      .txb_obs_evt_id(txb_obs_evt_id),
      .txb_obs_evt_qpn(txb_obs_evt_qpn),
      .txb_obs_evt_bytes(txb_obs_evt_bytes)
  );

  vdl_rxp u_rxp (
      .clk(clk),
      .rst_n(core_rst_n),
      .rx_axis_tready(rx_axis_tready),
      .rx_axis_tvalid(rx_axis_tvalid),
      .rx_axis_tuser(rx_axis_tuser),
      .rx_axis_tlast(rx_axis_tlast),
      .rx_axis_tkeep(rx_axis_tkeep),
      .rx_axis_tdata(rx_axis_tdata),
      .ctx_init_done(ctx_init_done),
      .host_cfg_mac(host_cfg_mac),
      .host_cfg_ip(host_cfg_ip),
      .host_cfg_udp_port(host_cfg_udp_port),
      .host_cfg_rx_enable(host_cfg_rx_enable),
      .rxp_rxo_pkt_valid(rxp_rxo_pkt_valid),
      .rxp_rxo_pkt_qpn(rxp_rxo_pkt_qpn),
      .rxp_rxo_pkt_opcode(rxp_rxo_pkt_opcode),
      .rxp_rxo_pkt_flags(rxp_rxo_pkt_flags),
      .rxp_rxo_pkt_psn(rxp_rxo_pkt_psn),
      .rxp_rxo_pkt_msn(rxp_rxo_pkt_msn),
      .rxp_rxo_pkt_offset(rxp_rxo_pkt_offset),
      .rxp_rxo_pkt_msg_len(rxp_rxo_pkt_msg_len),
      .rxp_rxo_pkt_raddr(rxp_rxo_pkt_raddr),
      .rxp_rxo_pkt_rkey(rxp_rxo_pkt_rkey),
      .rxp_rxo_pkt_imm(rxp_rxo_pkt_imm),
      .rxp_rxo_pkt_ts(rxp_rxo_pkt_ts),
      .rxp_rxo_pkt_sink_addr(rxp_rxo_pkt_sink_addr),
      .rxp_rxo_pkt_sink_key(rxp_rxo_pkt_sink_key),
      .rxp_rxo_pkt_pay_len(rxp_rxo_pkt_pay_len),
      .rxp_rxo_pkt_handle(rxp_rxo_pkt_handle),
      .rxo_rxp_pkt_ready(rxo_rxp_pkt_ready),
      .rxp_loss_pkt_valid(rxp_loss_pkt_valid),
      .rxp_loss_pkt_qpn(rxp_loss_pkt_qpn),
      .rxp_loss_pkt_opcode(rxp_loss_pkt_opcode),
      .rxp_loss_pkt_syndrome(rxp_loss_pkt_syndrome),
      .rxp_loss_pkt_psn(rxp_loss_pkt_psn),
      .rxp_loss_pkt_msn(rxp_loss_pkt_msn),
      .rxp_loss_pkt_echo_ts(rxp_loss_pkt_echo_ts),
      .rxp_loss_pkt_sack(rxp_loss_pkt_sack),
      .loss_rxp_pkt_ready(loss_rxp_pkt_ready),
      .rxo_rxp_rd_valid(rxo_rxp_rd_valid),
      .rxo_rxp_rd_handle(rxo_rxp_rd_handle),
      .rxo_rxp_free_valid(rxo_rxp_free_valid),
      .rxo_rxp_free_handle(rxo_rxp_free_handle),
      .rxp_rxo_rd_ready(rxp_rxo_rd_ready),
      .rxp_rxo_data_valid(rxp_rxo_data_valid),
      .rxp_rxo_data(rxp_rxo_data),
      .rxp_rxo_data_last(rxp_rxo_data_last),
      .rxo_rxp_data_ready(rxo_rxp_data_ready),
      .rxp_obs_evt_valid(rxp_obs_evt_valid),
      .rxp_obs_evt_id(rxp_obs_evt_id),
      .rxp_obs_evt_qpn(rxp_obs_evt_qpn),
      .rxp_obs_evt_bytes(rxp_obs_evt_bytes)
  );

  vdl_mpt u_mpt (
      .clk(clk),
      .rst_n(core_rst_n),
      .host_mpt_wr_valid(host_mpt_wr_valid),
      .host_mpt_wr_arg(host_mpt_wr_arg),
      .mpt_host_wr_done(mpt_host_wr_done),
      .mpt_host_wr_status(mpt_host_wr_status),
      .mpt_host_hit_count(mpt_host_hit_count),
      .mpt_host_miss_count(mpt_host_miss_count),
      .mpt_dma_pgl_valid(mpt_dma_pgl_valid),
      .mpt_dma_pgl_addr(mpt_dma_pgl_addr),
      .mpt_dma_pgl_len(mpt_dma_pgl_len),
      .mpt_dma_pgl_qpn(mpt_dma_pgl_qpn),
      .mpt_dma_pgl_stale(mpt_dma_pgl_stale),
      .mpt_dma_pgl_tag(mpt_dma_pgl_tag),
      .dma_mpt_pgl_ready(dma_mpt_pgl_ready),
      .dma_mpt_pgl_rd_valid(dma_mpt_pgl_rd_valid),
      .dma_mpt_pgl_rd_data(dma_mpt_pgl_rd_data),
      .dma_mpt_pgl_rd_first(dma_mpt_pgl_rd_first),
      .dma_mpt_pgl_rd_last(dma_mpt_pgl_rd_last),
      .dma_mpt_pgl_rd_err(dma_mpt_pgl_rd_err),
      .dma_mpt_pgl_rd_tag(dma_mpt_pgl_rd_tag),
      .mpt_dma_pgl_rd_ready(mpt_dma_pgl_rd_ready),
      .sq_mpt_req_valid(sq_mpt_req_valid),
      .sq_mpt_req_key(sq_mpt_req_key),
      .sq_mpt_req_pd(sq_mpt_req_pd),
      .sq_mpt_req_va(sq_mpt_req_va),
      .sq_mpt_req_len(sq_mpt_req_len),
      .sq_mpt_req_access(sq_mpt_req_access),
      .sq_mpt_req_tag(sq_mpt_req_tag),
      .sq_mpt_req_qpn(sq_mpt_req_qpn),
      .mpt_sq_req_ready(mpt_sq_req_ready),
      .mpt_sq_rsp_valid(mpt_sq_rsp_valid),
      .mpt_sq_rsp_tag(mpt_sq_rsp_tag),
      .mpt_sq_rsp_ok(mpt_sq_rsp_ok),
      .mpt_sq_rsp_status(mpt_sq_rsp_status),
      .mpt_sq_rsp_pa0(mpt_sq_rsp_pa0),
      .mpt_sq_rsp_len0(mpt_sq_rsp_len0),
      .mpt_sq_rsp_pa1(mpt_sq_rsp_pa1),
      .mpt_sq_epoch(mpt_sq_epoch),
      .sq_mpt_old_busy(sq_mpt_old_busy),
      .rxo_mpt_req_valid(rxo_mpt_req_valid),
      .rxo_mpt_req_key(rxo_mpt_req_key),
      .rxo_mpt_req_pd(rxo_mpt_req_pd),
      .rxo_mpt_req_va(rxo_mpt_req_va),
      .rxo_mpt_req_len(rxo_mpt_req_len),
      .rxo_mpt_req_access(rxo_mpt_req_access),
      .rxo_mpt_req_tag(rxo_mpt_req_tag),
      .rxo_mpt_req_qpn(rxo_mpt_req_qpn),
      .rxo_mpt_free_valid(rxo_mpt_free_valid),
      .rxo_mpt_free_tag(rxo_mpt_free_tag),
      .rxo_mpt_fence(rxo_mpt_fence),
      .mpt_rxo_req_ready(mpt_rxo_req_ready),
      .mpt_rxo_rsp_valid(mpt_rxo_rsp_valid),
      .mpt_rxo_rsp_tag(mpt_rxo_rsp_tag),
      .mpt_rxo_rsp_ok(mpt_rxo_rsp_ok),
      .mpt_rxo_rsp_status(mpt_rxo_rsp_status),
      .mpt_rxo_rsp_pa0(mpt_rxo_rsp_pa0),
      .mpt_rxo_rsp_len0(mpt_rxo_rsp_len0),
      .mpt_rxo_rsp_pa1(mpt_rxo_rsp_pa1),
      .dma_wr_done_seq(dma_wr_done_seq),
      .ctx_mpt_drain_qpn(ctx_mpt_drain_qpn),
      .mpt_ctx_drain_busy(mpt_ctx_drain_busy),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg)
  );

  vdl_rxo u_rxo (
      .clk(clk),
      .rst_n(core_rst_n),
      .rxo_ctx_drained_valid(rxo_ctx_drained_valid),
      .rxo_ctx_drained_qpn(rxo_ctx_drained_qpn),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .host_rxo_db_valid(host_rxo_db_valid),
      .host_rxo_db_qpn(host_rxo_db_qpn),
      .host_rxo_db_pi(host_rxo_db_pi),
      .rxo_host_db_ready(rxo_host_db_ready),
      .rxo_host_cqe_valid(rxo_host_cqe_valid),
      .rxo_host_cqe_cq(rxo_host_cqe_cq),
      .rxo_host_cqe_qpn(rxo_host_cqe_qpn),
      .rxo_host_cqe_opcode(rxo_host_cqe_opcode),
      .rxo_host_cqe_status(rxo_host_cqe_status),
      .rxo_host_cqe_wqe_index(rxo_host_cqe_wqe_index),
      .rxo_host_cqe_byte_len(rxo_host_cqe_byte_len),
      .rxo_host_cqe_imm(rxo_host_cqe_imm),
      .rxo_host_cqe_fence(rxo_host_cqe_fence),
      .host_rxo_cqe_ready(host_rxo_cqe_ready),
      .rxo_ctx_req_valid(rxo_ctx_req_valid),
      .rxo_ctx_req_qpn(rxo_ctx_req_qpn),
      .rxo_ctx_req_op(rxo_ctx_req_op),
      .rxo_ctx_req_arg(rxo_ctx_req_arg),
      .rxo_ctx_req_tag(rxo_ctx_req_tag),
      .ctx_rxo_req_ready(ctx_rxo_req_ready),
      .ctx_rxo_rsp_valid(ctx_rxo_rsp_valid),
      .ctx_rxo_rsp_qpn(ctx_rxo_rsp_qpn),
      .ctx_rxo_rsp_op(ctx_rxo_rsp_op),
      .ctx_rxo_rsp_ok(ctx_rxo_rsp_ok),
      .ctx_rxo_rsp_res(ctx_rxo_rsp_res),
      .ctx_rxo_rsp_tag(ctx_rxo_rsp_tag),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .ctx_loss_rsp_valid(ctx_loss_rsp_valid),
      .ctx_loss_rsp_op(ctx_loss_rsp_op),
      .rxo_dma_rwqe_valid(rxo_dma_rwqe_valid),
      .rxo_dma_rwqe_addr(rxo_dma_rwqe_addr),
      .rxo_dma_rwqe_len(rxo_dma_rwqe_len),
      .rxo_dma_rwqe_qpn(rxo_dma_rwqe_qpn),
      .rxo_dma_rwqe_tag(rxo_dma_rwqe_tag),
      .dma_rxo_rwqe_ready(dma_rxo_rwqe_ready),
      .dma_rxo_rwqe_rd_valid(dma_rxo_rwqe_rd_valid),
      .dma_rxo_rwqe_rd_data(dma_rxo_rwqe_rd_data),
      .dma_rxo_rwqe_rd_first(dma_rxo_rwqe_rd_first),
      .dma_rxo_rwqe_rd_last(dma_rxo_rwqe_rd_last),
      .dma_rxo_rwqe_rd_err(dma_rxo_rwqe_rd_err),
      .dma_rxo_rwqe_rd_tag(dma_rxo_rwqe_rd_tag),
      .rxo_dma_rwqe_rd_ready(rxo_dma_rwqe_rd_ready),
      .rxo_dma_pw_valid(rxo_dma_pw_valid),
      .rxo_dma_pw_addr(rxo_dma_pw_addr),
      .rxo_dma_pw_len(rxo_dma_pw_len),
      .rxo_dma_pw_qpn(rxo_dma_pw_qpn),
      .dma_rxo_pw_ready(dma_rxo_pw_ready),
      .dma_rxo_pw_seq(dma_rxo_pw_seq),
      .rxo_dma_pw_data_valid(rxo_dma_pw_data_valid),
      .rxo_dma_pw_data(rxo_dma_pw_data),
      .rxo_dma_pw_data_last(rxo_dma_pw_data_last),
      .dma_rxo_pw_data_ready(dma_rxo_pw_data_ready),
      .dma_wr_done_seq(dma_wr_done_seq),
      .dma_ctx_err_valid(dma_ctx_err_valid),
      .dma_ctx_err_qpn(dma_ctx_err_qpn),
      .ctx_dma_err_ready(ctx_dma_err_ready),
      .rxo_mpt_req_valid(rxo_mpt_req_valid),
      .rxo_mpt_req_key(rxo_mpt_req_key),
      .rxo_mpt_req_pd(rxo_mpt_req_pd),
      .rxo_mpt_req_va(rxo_mpt_req_va),
      .rxo_mpt_req_len(rxo_mpt_req_len),
      .rxo_mpt_req_access(rxo_mpt_req_access),
      .rxo_mpt_req_tag(rxo_mpt_req_tag),
      .rxo_mpt_req_qpn(rxo_mpt_req_qpn),
      .rxo_mpt_free_valid(rxo_mpt_free_valid),
      .rxo_mpt_free_tag(rxo_mpt_free_tag),
      .rxo_mpt_fence(rxo_mpt_fence),
      .mpt_rxo_req_ready(mpt_rxo_req_ready),
      .mpt_rxo_rsp_valid(mpt_rxo_rsp_valid),
      .mpt_rxo_rsp_tag(mpt_rxo_rsp_tag),
      .mpt_rxo_rsp_ok(mpt_rxo_rsp_ok),
      .mpt_rxo_rsp_status(mpt_rxo_rsp_status),
      .mpt_rxo_rsp_pa0(mpt_rxo_rsp_pa0),
      .mpt_rxo_rsp_len0(mpt_rxo_rsp_len0),
      .mpt_rxo_rsp_pa1(mpt_rxo_rsp_pa1),
      .rxp_rxo_pkt_valid(rxp_rxo_pkt_valid),
      .rxp_rxo_pkt_qpn(rxp_rxo_pkt_qpn),
      .rxp_rxo_pkt_opcode(rxp_rxo_pkt_opcode),
      .rxp_rxo_pkt_flags(rxp_rxo_pkt_flags),
      .rxp_rxo_pkt_psn(rxp_rxo_pkt_psn),
      .rxp_rxo_pkt_msn(rxp_rxo_pkt_msn),
      .rxp_rxo_pkt_offset(rxp_rxo_pkt_offset),
      .rxp_rxo_pkt_msg_len(rxp_rxo_pkt_msg_len),
      .rxp_rxo_pkt_raddr(rxp_rxo_pkt_raddr),
      .rxp_rxo_pkt_rkey(rxp_rxo_pkt_rkey),
      .rxp_rxo_pkt_imm(rxp_rxo_pkt_imm),
      .rxp_rxo_pkt_ts(rxp_rxo_pkt_ts),
      .rxp_rxo_pkt_sink_addr(rxp_rxo_pkt_sink_addr),
      .rxp_rxo_pkt_sink_key(rxp_rxo_pkt_sink_key),
      .rxp_rxo_pkt_pay_len(rxp_rxo_pkt_pay_len),
      .rxp_rxo_pkt_handle(rxp_rxo_pkt_handle),
      .rxo_rxp_pkt_ready(rxo_rxp_pkt_ready),
      .rxo_rxp_rd_valid(rxo_rxp_rd_valid),
      .rxo_rxp_rd_handle(rxo_rxp_rd_handle),
      .rxo_rxp_free_valid(rxo_rxp_free_valid),
      .rxo_rxp_free_handle(rxo_rxp_free_handle),
      .rxp_rxo_rd_ready(rxp_rxo_rd_ready),
      .rxp_rxo_data_valid(rxp_rxo_data_valid),
      .rxp_rxo_data(rxp_rxo_data),
      .rxp_rxo_data_last(rxp_rxo_data_last),
      .rxo_rxp_data_ready(rxo_rxp_data_ready),
      .rxo_loss_ackq_valid(rxo_loss_ackq_valid),
      .rxo_loss_ackq_qpn(rxo_loss_ackq_qpn),
      .rxo_loss_park_valid(rxo_loss_park_valid),
      .rxo_loss_park_qpn(rxo_loss_park_qpn),
      .rxo_loss_job_freed(rxo_loss_job_freed),
      .rxo_loss_job_released(rxo_loss_job_released),
      .rxo_loss_rdresp_valid(rxo_loss_rdresp_valid),
      .rxo_loss_rdresp_qpn(rxo_loss_rdresp_qpn),
      .rxo_loss_rdresp_psn(rxo_loss_rdresp_psn),
      .rxo_loss_rdresp_echo_ts(rxo_loss_rdresp_echo_ts),
      .loss_rxo_rdresp_ready(loss_rxo_rdresp_ready),
      .rxo_tmr_arm_valid(rxo_tmr_arm_valid),
      .rxo_tmr_arm_qpn(rxo_tmr_arm_qpn),
      .rxo_tmr_arm_ticks(rxo_tmr_arm_ticks),
      .sq_rxo_rdjob_avail(sq_rxo_rdjob_avail),
      .rxo_sq_rdjob_reserve(rxo_sq_rdjob_reserve),
      .rxo_sq_rdjob_release(rxo_sq_rdjob_release),
      .rxo_sq_rdjob_exec_valid(rxo_sq_rdjob_exec_valid),
      .rxo_sq_rdjob_exec_qpn(rxo_sq_rdjob_exec_qpn),
      .sq_rxo_rdjob_free_valid(sq_rxo_rdjob_free_valid),
      .sq_rxo_rdjob_free_qpn(sq_rxo_rdjob_free_qpn),
      .rxo_sq_rdjob_valid(rxo_sq_rdjob_valid),
      .rxo_sq_rdjob_qpn(rxo_sq_rdjob_qpn),
      .rxo_sq_rdjob_psn(rxo_sq_rdjob_psn),
      .rxo_sq_rdjob_count(rxo_sq_rdjob_count),
      .rxo_sq_rdjob_addr(rxo_sq_rdjob_addr),
      .rxo_sq_rdjob_key(rxo_sq_rdjob_key),
      .rxo_sq_rdjob_offset(rxo_sq_rdjob_offset),
      .rxo_sq_rdjob_msg_len(rxo_sq_rdjob_msg_len),
      .rxo_sq_rdjob_sink_addr(rxo_sq_rdjob_sink_addr),
      .rxo_sq_rdjob_sink_key(rxo_sq_rdjob_sink_key),
      .rxo_sq_rdjob_ts(rxo_sq_rdjob_ts),
      .rxo_sq_rdfence_valid(rxo_sq_rdfence_valid),
      .rxo_sq_rdfence_qpn(rxo_sq_rdfence_qpn),
      .rxo_sq_rdfence_psn(rxo_sq_rdfence_psn),
      .rxo_sq_rdfence_seq(rxo_sq_rdfence_seq),
      .rxo_sq_rderr_valid(rxo_sq_rderr_valid),
      .rxo_sq_rderr_qpn(rxo_sq_rderr_qpn),
      .rxo_obs_evt_valid(rxo_obs_evt_valid),
      .rxo_obs_evt_id(rxo_obs_evt_id),
      .rxo_obs_evt_qpn(rxo_obs_evt_qpn),
      .rxo_obs_evt_bytes(rxo_obs_evt_bytes)
  );

  vdl_loss u_loss (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_cfg_rto_min(host_cfg_rto_min),
      .host_cfg_rto_max(host_cfg_rto_max),
      .host_cfg_rto_init(host_cfg_rto_init),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .loss_ctx_req_valid(loss_ctx_req_valid),
      .loss_ctx_req_qpn(loss_ctx_req_qpn),
      .loss_ctx_req_op(loss_ctx_req_op),
      .loss_ctx_req_arg(loss_ctx_req_arg),
      .loss_ctx_req_tag(loss_ctx_req_tag),
      .ctx_loss_req_ready(ctx_loss_req_ready),
      .ctx_loss_rsp_valid(ctx_loss_rsp_valid),
      .ctx_loss_rsp_qpn(ctx_loss_rsp_qpn),
      .ctx_loss_rsp_op(ctx_loss_rsp_op),
      .ctx_loss_rsp_ok(ctx_loss_rsp_ok),
      .ctx_loss_rsp_res(ctx_loss_rsp_res),
      .ctx_loss_rsp_tag(ctx_loss_rsp_tag),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .loss_sched_ack_req(loss_sched_ack_req),
      .sched_loss_ack_grant(sched_loss_ack_grant),
      .loss_txb_ack_valid(loss_txb_ack_valid),
      .loss_txb_ack_qpn(loss_txb_ack_qpn),
      .loss_txb_ack_opcode(loss_txb_ack_opcode),
      .loss_txb_ack_syndrome(loss_txb_ack_syndrome),
      .loss_txb_ack_psn(loss_txb_ack_psn),
      .loss_txb_ack_msn(loss_txb_ack_msn),
      .loss_txb_ack_echo_ts(loss_txb_ack_echo_ts),
      .loss_txb_ack_sack(loss_txb_ack_sack),
      .loss_txb_ack_class(loss_txb_ack_class),
      .txb_loss_ack_ready(txb_loss_ack_ready),
      .rxp_loss_pkt_valid(rxp_loss_pkt_valid),
      .rxp_loss_pkt_qpn(rxp_loss_pkt_qpn),
      .rxp_loss_pkt_opcode(rxp_loss_pkt_opcode),
      .rxp_loss_pkt_syndrome(rxp_loss_pkt_syndrome),
      .rxp_loss_pkt_psn(rxp_loss_pkt_psn),
      .rxp_loss_pkt_msn(rxp_loss_pkt_msn),
      .rxp_loss_pkt_echo_ts(rxp_loss_pkt_echo_ts),
      .rxp_loss_pkt_sack(rxp_loss_pkt_sack),
      .loss_rxp_pkt_ready(loss_rxp_pkt_ready),
      .rxo_loss_ackq_valid(rxo_loss_ackq_valid),
      .rxo_loss_ackq_qpn(rxo_loss_ackq_qpn),
      .rxo_loss_park_valid(rxo_loss_park_valid),
      .rxo_loss_park_qpn(rxo_loss_park_qpn),
      .rxo_loss_job_freed(rxo_loss_job_freed),
      .rxo_loss_job_released(rxo_loss_job_released),
      .tmr_loss_ackq_valid(tmr_loss_ackq_valid),
      .tmr_loss_ackq_qpn(tmr_loss_ackq_qpn),
      .ctx_loss_ackq_valid(ctx_loss_ackq_valid),
      .ctx_loss_ackq_qpn(ctx_loss_ackq_qpn),
      .rxo_loss_rdresp_valid(rxo_loss_rdresp_valid),
      .rxo_loss_rdresp_qpn(rxo_loss_rdresp_qpn),
      .rxo_loss_rdresp_psn(rxo_loss_rdresp_psn),
      .rxo_loss_rdresp_echo_ts(rxo_loss_rdresp_echo_ts),
      .loss_rxo_rdresp_ready(loss_rxo_rdresp_ready),
      .loss_tmr_valid(loss_tmr_valid),
      .loss_tmr_qpn(loss_tmr_qpn),
      .loss_tmr_cmd(loss_tmr_cmd),
      .loss_tmr_ticks(loss_tmr_ticks),
      .loss_obs_mark_valid(loss_obs_mark_valid),
      .loss_obs_mark_qpn(loss_obs_mark_qpn),
      .loss_obs_mark_cause(loss_obs_mark_cause)
  );

  vdl_tmr u_tmr (
      .clk(clk),
      .rst_n(core_rst_n),
      .ctx_init_done(ctx_init_done),
      .tmr_now_ts(tmr_now_ts),
      .tmr_tick(tmr_tick),
      .host_cfg_tick(host_cfg_tick),
      .host_cfg_rto_min(host_cfg_rto_min),
      .host_cfg_rto_max(host_cfg_rto_max),
      .host_cfg_rto_init(host_cfg_rto_init),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .tmr_ctx_req_valid(tmr_ctx_req_valid),
      .tmr_ctx_req_qpn(tmr_ctx_req_qpn),
      .tmr_ctx_req_op(tmr_ctx_req_op),
      .tmr_ctx_req_arg(tmr_ctx_req_arg),
      .tmr_ctx_req_tag(tmr_ctx_req_tag),
      .ctx_tmr_req_ready(ctx_tmr_req_ready),
      .ctx_tmr_rsp_valid(ctx_tmr_rsp_valid),
      .ctx_tmr_rsp_qpn(ctx_tmr_rsp_qpn),
      .ctx_tmr_rsp_op(ctx_tmr_rsp_op),
      .ctx_tmr_rsp_ok(ctx_tmr_rsp_ok),
      .ctx_tmr_rsp_res(ctx_tmr_rsp_res),
      .ctx_tmr_rsp_tag(ctx_tmr_rsp_tag),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .tmr_loss_ackq_valid(tmr_loss_ackq_valid),
      .tmr_loss_ackq_qpn(tmr_loss_ackq_qpn),
      .sq_tmr_arm_valid(sq_tmr_arm_valid),
      .sq_tmr_arm_qpn(sq_tmr_arm_qpn),
      .loss_tmr_valid(loss_tmr_valid),
      .loss_tmr_qpn(loss_tmr_qpn),
      .loss_tmr_cmd(loss_tmr_cmd),
      .loss_tmr_ticks(loss_tmr_ticks),
      .rxo_tmr_arm_valid(rxo_tmr_arm_valid),
      .rxo_tmr_arm_qpn(rxo_tmr_arm_qpn),
      .rxo_tmr_arm_ticks(rxo_tmr_arm_ticks),
      .tmr_obs_evt_valid(tmr_obs_evt_valid),
      .tmr_obs_evt_id(tmr_obs_evt_id),
      .tmr_obs_evt_qpn(tmr_obs_evt_qpn),
      .tmr_obs_evt_bytes(tmr_obs_evt_bytes)
  );

  vdl_obs #(
      .IDCODE(IDCODE)
  ) u_obs (
      .clk(clk),
      .rst_n(core_rst_n),
      .tdo_en(tdo_en),
      .tdo(tdo),
      .tdi(tdi),
      .tms(tms),
      .trst_n(trst_n),
      .tck(tck),
      .ctx_init_done(ctx_init_done),
      .host_cfg_cnt_qp_sel(host_cfg_cnt_qp_sel),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn(host_qp_wr_qpn),
      .host_qp_wr_mask(host_qp_wr_mask),
      .host_qp_wr_arg(host_qp_wr_arg),
      .obs_ctx_snap_valid(obs_ctx_snap_valid),
      .obs_ctx_snap_qpn(obs_ctx_snap_qpn),
      .ctx_obs_snap_ready(ctx_obs_snap_ready),
      .ctx_obs_snap_done(ctx_obs_snap_done),
      .ctx_obs_snap_data(ctx_obs_snap_data),
      .ctx_upd_valid(ctx_upd_valid),
      .ctx_upd_qpn(ctx_upd_qpn),
      .ctx_upd_state(ctx_upd_state),
      .ctx_upd_class(ctx_upd_class),
      .ctx_upd_window_open(ctx_upd_window_open),
      .ctx_upd_retx_pending(ctx_upd_retx_pending),
      .ctx_upd_una(ctx_upd_una),
      .ctx_upd_next_psn(ctx_upd_next_psn),
      .ctx_upd_epsn(ctx_upd_epsn),
      .ctx_upd_to_error(ctx_upd_to_error),
      .ctx_upd_err_cause(ctx_upd_err_cause),
      .txb_obs_evt_valid(txb_obs_evt_valid),
      .txb_obs_evt_id(txb_obs_evt_id),
      .txb_obs_evt_qpn(txb_obs_evt_qpn),
      .txb_obs_evt_bytes(txb_obs_evt_bytes),
      .rxp_obs_evt_valid(rxp_obs_evt_valid),
      .rxp_obs_evt_id(rxp_obs_evt_id),
      .rxp_obs_evt_qpn(rxp_obs_evt_qpn),
      .rxp_obs_evt_bytes(rxp_obs_evt_bytes),
      .rxo_obs_evt_valid(rxo_obs_evt_valid),
      .rxo_obs_evt_id(rxo_obs_evt_id),
      .rxo_obs_evt_qpn(rxo_obs_evt_qpn),
      .rxo_obs_evt_bytes(rxo_obs_evt_bytes),
      .sq_obs_evt_valid(sq_obs_evt_valid),
      .sq_obs_evt_id(sq_obs_evt_id),
      .sq_obs_evt_qpn(sq_obs_evt_qpn),
      .sq_obs_evt_bytes(sq_obs_evt_bytes),
      .tmr_obs_evt_valid(tmr_obs_evt_valid),
      .tmr_obs_evt_id(tmr_obs_evt_id),
      .tmr_obs_evt_qpn(tmr_obs_evt_qpn),
      .tmr_obs_evt_bytes(tmr_obs_evt_bytes),
      .ctx_obs_evt_valid(ctx_obs_evt_valid),
      .ctx_obs_evt_id(ctx_obs_evt_id),
      .ctx_obs_evt_qpn(ctx_obs_evt_qpn),
      .ctx_obs_evt_bytes(ctx_obs_evt_bytes),
      .loss_obs_mark_valid(loss_obs_mark_valid),
      .loss_obs_mark_qpn(loss_obs_mark_qpn),
      .loss_obs_mark_cause(loss_obs_mark_cause),
      .host_obs_rd_valid(host_obs_rd_valid),
      .host_obs_rd_index(host_obs_rd_index),
      .obs_host_rd_done(obs_host_rd_done),
      .obs_host_rd_data(obs_host_rd_data)
  );

endmodule
