// Host interface: AXI4-Lite registers, commands, doorbells, completion queues and interrupts.
// Register writes apply in order. A doorbell or command write waits for room or for the init
// sweep before its response is sent, so nothing written is ever dropped.
module vdl_host (
    clk,
    rst_n,
    irq_err,
    irq_cq,
    s_axil_rready,
    s_axil_rvalid,
    s_axil_rresp,
    s_axil_rdata,
    s_axil_arready,
    s_axil_arvalid,
    s_axil_araddr,
    s_axil_bready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_wready,
    s_axil_wvalid,
    s_axil_wstrb,
    s_axil_wdata,
    s_axil_awready,
    s_axil_awvalid,
    s_axil_awaddr,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_cfg_mac,
    host_cfg_ip,
    host_cfg_udp_port,
    host_cfg_tx_enable,
    host_cfg_rx_enable,
    host_cfg_tick,
    host_cfg_rto_min,
    host_cfg_rto_max,
    host_cfg_rto_init,
    host_cfg_class_type,
    host_cfg_class_share,
    host_cfg_class_rate,
    host_cfg_pool_resv,
    host_cfg_pool_limit,
    host_cfg_cnt_qp_sel,
    host_ctx_req_valid,
    host_ctx_req_qpn,
    host_ctx_req_op,
    host_ctx_req_arg,
    ctx_host_req_ready,
    ctx_host_rsp_valid,
    ctx_host_rsp_res,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    host_mpt_wr_valid,
    host_mpt_wr_arg,
    mpt_host_wr_done,
    mpt_host_wr_status,
    mpt_host_hit_count,
    mpt_host_miss_count,
    host_sched_pacer_valid,
    host_sched_pacer_qpn,
    host_sched_pacer_rate,
    host_sched_pacer_burst,
    host_sq_db_valid,
    host_sq_db_qpn,
    host_sq_db_pi,
    sq_host_db_ready,
    host_rxo_db_valid,
    host_rxo_db_qpn,
    host_rxo_db_pi,
    rxo_host_db_ready,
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
    host_ctx_err_valid,
    host_ctx_err_qpn,
    host_ctx_err_cause,
    ctx_host_err_ready,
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
    host_dma_cw_valid,
    host_dma_cw_addr,
    host_dma_cw_len,
    host_dma_cw_qpn,
    dma_host_cw_ready,
    dma_host_cw_seq,
    host_dma_cw_data_valid,
    host_dma_cw_data,
    host_dma_cw_data_last,
    dma_host_cw_data_ready,
    dma_wr_done_seq,
    host_obs_rd_valid,
    host_obs_rd_index,
    obs_host_rd_done,
    obs_host_rd_data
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
  input wire rst_n;

  // Top-level ports
  output wire irq_err;
  output wire [VDL_NUM_CQ-1:0] irq_cq;
  input wire s_axil_rready;
  output wire s_axil_rvalid;
  output wire [2-1:0] s_axil_rresp;
  output wire [VDL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire s_axil_arready;
  input wire s_axil_arvalid;
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_bready;
  output wire s_axil_bvalid;
  output wire [2-1:0] s_axil_bresp;
  output wire s_axil_wready;
  input wire s_axil_wvalid;
  input wire [4-1:0] s_axil_wstrb;
  input wire [VDL_AXIL_DATA_W-1:0] s_axil_wdata;
  output wire s_axil_awready;
  input wire s_axil_awvalid;
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_awaddr;

  // Init sweep
  input wire ctx_init_done;

  // Time base
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  input wire tmr_tick;

  // Global configuration
  output wire [VDL_MAC_W-1:0] host_cfg_mac;
  output wire [VDL_IP_W-1:0] host_cfg_ip;
  output wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  output wire host_cfg_tx_enable;
  output wire host_cfg_rx_enable;
  output wire [VDL_TICK_W-1:0] host_cfg_tick;
  output wire [VDL_TICK_W-1:0] host_cfg_rto_min;
  output wire [VDL_TICK_W-1:0] host_cfg_rto_max;
  output wire [VDL_TICK_W-1:0] host_cfg_rto_init;

  // Class configuration
  output wire [VDL_NUM_CLASS*VDL_CLASS_TYPE_W-1:0] host_cfg_class_type;
  output wire [VDL_NUM_CLASS*VDL_SHARE_W-1:0] host_cfg_class_share;
  output wire [VDL_NUM_CLASS*VDL_RATE_W-1:0] host_cfg_class_rate;
  output wire [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] host_cfg_pool_resv;
  output wire [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] host_cfg_pool_limit;

  // Counter selection
  output wire [VDL_NUM_CNT_QP*VDL_QPN_W-1:0] host_cfg_cnt_qp_sel;

  // Maintenance client
  output wire host_ctx_req_valid;
  output wire [VDL_QPN_W-1:0] host_ctx_req_qpn;
  output wire [VDL_OP_W-1:0] host_ctx_req_op;
  output wire [VDL_CTX_ARG_W-1:0] host_ctx_req_arg;
  input wire ctx_host_req_ready;
  input wire ctx_host_rsp_valid;
  input wire [VDL_CTX_RES_W-1:0] ctx_host_rsp_res;

  // QP table writes
  output wire host_qp_wr_valid;
  output wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  output wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  output wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;

  // Region command
  output wire host_mpt_wr_valid;
  output wire [VDL_WR_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_mpt_wr_arg;
  input wire mpt_host_wr_done;
  input wire [VDL_CST_W-1:0] mpt_host_wr_status;
  input wire [VDL_AXIL_DATA_W-1:0] mpt_host_hit_count;
  input wire [VDL_AXIL_DATA_W-1:0] mpt_host_miss_count;

  // Pacer command
  output wire host_sched_pacer_valid;
  output wire [VDL_QPN_W-1:0] host_sched_pacer_qpn;
  output wire [VDL_RATE_W-1:0] host_sched_pacer_rate;
  output wire [VDL_RATE_W-1:0] host_sched_pacer_burst;

  // SQ doorbells
  output wire host_sq_db_valid;
  output wire [VDL_QPN_W-1:0] host_sq_db_qpn;
  output wire [VDL_WQE_IDX_W-1:0] host_sq_db_pi;
  input wire sq_host_db_ready;

  // RQ doorbells
  output wire host_rxo_db_valid;
  output wire [VDL_QPN_W-1:0] host_rxo_db_qpn;
  output wire [VDL_WQE_IDX_W-1:0] host_rxo_db_pi;
  input wire rxo_host_db_ready;

  // Completions from sq
  input wire sq_host_cqe_valid;
  input wire [VDL_CQ_W-1:0] sq_host_cqe_cq;
  input wire [VDL_QPN_W-1:0] sq_host_cqe_qpn;
  input wire [VDL_COP_W-1:0] sq_host_cqe_opcode;
  input wire [VDL_ST_W-1:0] sq_host_cqe_status;
  input wire [VDL_WQE_IDX_W-1:0] sq_host_cqe_wqe_index;
  input wire [VDL_LEN_W-1:0] sq_host_cqe_byte_len;
  input wire [VDL_IMM_W-1:0] sq_host_cqe_imm;
  input wire [VDL_WSEQ_W-1:0] sq_host_cqe_fence;
  output wire host_sq_cqe_ready;

  // Completions from rxo
  input wire rxo_host_cqe_valid;
  input wire [VDL_CQ_W-1:0] rxo_host_cqe_cq;
  input wire [VDL_QPN_W-1:0] rxo_host_cqe_qpn;
  input wire [VDL_COP_W-1:0] rxo_host_cqe_opcode;
  input wire [VDL_ST_W-1:0] rxo_host_cqe_status;
  input wire [VDL_WQE_IDX_W-1:0] rxo_host_cqe_wqe_index;
  input wire [VDL_LEN_W-1:0] rxo_host_cqe_byte_len;
  input wire [VDL_IMM_W-1:0] rxo_host_cqe_imm;
  input wire [VDL_WSEQ_W-1:0] rxo_host_cqe_fence;
  output wire host_rxo_cqe_ready;

  // Error requests
  output wire host_ctx_err_valid;
  output wire [VDL_QPN_W-1:0] host_ctx_err_qpn;
  output wire [VDL_ST_W-1:0] host_ctx_err_cause;
  input wire ctx_host_err_ready;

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

  // CQE writes
  output wire host_dma_cw_valid;
  output wire [VDL_ADDR_W-1:0] host_dma_cw_addr;
  output wire [VDL_DMA_LEN_W-1:0] host_dma_cw_len;
  output wire [VDL_QPN_W-1:0] host_dma_cw_qpn;
  input wire dma_host_cw_ready;
  input wire [VDL_WSEQ_W-1:0] dma_host_cw_seq;
  output wire host_dma_cw_data_valid;
  output wire [VDL_DATA_W-1:0] host_dma_cw_data;
  output wire host_dma_cw_data_last;
  input wire dma_host_cw_data_ready;

  // Write fence
  input wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // Counter readout
  output wire host_obs_rd_valid;
  output wire [VDL_CNT_INDEX_W-1:0] host_obs_rd_index;
  input wire obs_host_rd_done;
  input wire [VDL_CNT_W-1:0] obs_host_rd_data;


  localparam DB_W = VDL_QPN_W + VDL_WQE_IDX_W;
  localparam DB_DEPTH = 64;
  localparam DB_ADDR_W = $clog2(DB_DEPTH);
  localparam DB_PI_LSB = 16;

  // Register access
  wire wr_valid;
  wire [VDL_AXIL_ADDR_W-1:0] wr_addr;
  wire [VDL_AXIL_DATA_W-1:0] wr_data;
  wire wr_accept;
  wire wr_en;
  wire rd_valid;
  wire [VDL_AXIL_ADDR_W-1:0] rd_addr;
  wire [VDL_AXIL_DATA_W-1:0] rd_data;
  wire rd_done;
  wire [VDL_AXIL_DATA_W-1:0] regs_rd_data;
  wire [VDL_AXIL_DATA_W-1:0] cmd_rd_data;
  wire [VDL_AXIL_DATA_W-1:0] cq_rd_data;

  vdl_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_accept     (wr_accept),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_done       (rd_done)
  );

  // Only full-word writes are defined, so the byte strobes are not looked at.
  /* verilator lint_off UNUSED */
  wire [3:0] unused_wstrb = s_axil_wstrb;
  /* verilator lint_on UNUSED */

  // Doorbells
  wire sq_db_in_ready;
  wire rq_db_in_ready;
  wire wr_sq_db = wr_addr == VDL_REG_SQ_DOORBELL;
  wire wr_rq_db = wr_addr == VDL_REG_RQ_DOORBELL;
  wire wr_cmd = wr_addr == VDL_REG_CMD;
  wire [DB_W-1:0] db_entry = {wr_data[VDL_QPN_W-1:0], wr_data[DB_PI_LSB+:VDL_WQE_IDX_W]};
  wire [DB_ADDR_W:0] sq_db_count;
  wire [DB_ADDR_W:0] rq_db_count;

  wire db_hold_valid;
  wire [VDL_QPN_W-1:0] db_hold_qpn;
  wire db_held = db_hold_valid && wr_data[VDL_QPN_W-1:0] == db_hold_qpn;

  // Doorbells and commands wait for the init sweep, and a doorbell also for room in its FIFO and
  // for the end of a reset of its QP.
  assign wr_accept = wr_sq_db ? ctx_init_done && sq_db_in_ready && !db_held :
      wr_rq_db ? ctx_init_done && rq_db_in_ready && !db_held : wr_cmd ? ctx_init_done : 1'b1;
  assign wr_en = wr_valid && wr_accept;

  vdl_fifo #(
      .WIDTH (DB_W),
      .DEPTH (DB_DEPTH),
      .ADDR_W(DB_ADDR_W)
  ) u_sq_db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_en && wr_sq_db),
      .in_ready (sq_db_in_ready),
      .in_data  (db_entry),
      .out_valid(host_sq_db_valid),
      .out_ready(sq_host_db_ready),
      .out_data ({host_sq_db_qpn, host_sq_db_pi}),
      .count    (sq_db_count)
  );

  vdl_fifo #(
      .WIDTH (DB_W),
      .DEPTH (DB_DEPTH),
      .ADDR_W(DB_ADDR_W)
  ) u_rq_db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_en && wr_rq_db),
      .in_ready (rq_db_in_ready),
      .in_data  (db_entry),
      .out_valid(host_rxo_db_valid),
      .out_ready(rxo_host_db_ready),
      .out_data ({host_rxo_db_qpn, host_rxo_db_pi}),
      .count    (rq_db_count)
  );

  // Registers
  wire cmd_busy;
  wire cq_overflow;

  vdl_host_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .rd_valid       (rd_valid),
      .rd_addr        (rd_addr),
      .rd_data        (regs_rd_data),
      .rd_done        (rd_done),
      .init_done      (ctx_init_done),
      .cmd_busy       (cmd_busy),
      .cq_overflow    (cq_overflow),
      .irq_err        (irq_err),
      .upd_valid      (ctx_upd_valid),
      .upd_qpn        (ctx_upd_qpn),
      .upd_to_error   (ctx_upd_to_error),
      .upd_err_cause  (ctx_upd_err_cause),
      .cfg_mac        (host_cfg_mac),
      .cfg_ip         (host_cfg_ip),
      .cfg_udp_port   (host_cfg_udp_port),
      .cfg_tx_enable  (host_cfg_tx_enable),
      .cfg_rx_enable  (host_cfg_rx_enable),
      .cfg_tick       (host_cfg_tick),
      .cfg_rto_min    (host_cfg_rto_min),
      .cfg_rto_max    (host_cfg_rto_max),
      .cfg_rto_init   (host_cfg_rto_init),
      .cfg_class_type (host_cfg_class_type),
      .cfg_class_share(host_cfg_class_share),
      .cfg_class_rate (host_cfg_class_rate),
      .cfg_pool_resv  (host_cfg_pool_resv),
      .cfg_pool_limit (host_cfg_pool_limit),
      .cfg_cnt_qp_sel (host_cfg_cnt_qp_sel),
      .obs_rd_valid   (host_obs_rd_valid),
      .obs_rd_index   (host_obs_rd_index),
      .obs_rd_done    (obs_host_rd_done),
      .obs_rd_data    (obs_host_rd_data),
      .mpt_hit_count  (mpt_host_hit_count),
      .mpt_miss_count (mpt_host_miss_count)
  );

  // Commands
  wire cq_cfg_valid;
  wire [VDL_CQ_W-1:0] cq_cfg_cq;
  wire [VDL_ADDR_W-1:0] cq_cfg_base;
  wire [VDL_RING_LOG_W-1:0] cq_cfg_log;
  wire [VDL_TICK_W-1:0] cq_cfg_mod_count;
  wire [VDL_TICK_W-1:0] cq_cfg_mod_time;
  wire cq_cfg_irq_enable;
  wire cq_cfg_done;
  wire cq_hold_valid;
  wire [VDL_QPN_W-1:0] cq_hold_qpn;
  wire cq_hold_clear;

  vdl_host_cmd #(
      .DB_COUNT_W(DB_ADDR_W + 1)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (wr_en),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .rd_addr          (rd_addr),
      .rd_data          (cmd_rd_data),
      .busy             (cmd_busy),
      .ctx_req_valid    (host_ctx_req_valid),
      .ctx_req_qpn      (host_ctx_req_qpn),
      .ctx_req_op       (host_ctx_req_op),
      .ctx_req_arg      (host_ctx_req_arg),
      .ctx_req_ready    (ctx_host_req_ready),
      .ctx_rsp_valid    (ctx_host_rsp_valid),
      .ctx_rsp_res      (ctx_host_rsp_res),
      .qp_wr_valid      (host_qp_wr_valid),
      .qp_wr_qpn        (host_qp_wr_qpn),
      .qp_wr_mask       (host_qp_wr_mask),
      .qp_wr_arg        (host_qp_wr_arg),
      .mpt_wr_valid     (host_mpt_wr_valid),
      .mpt_wr_arg       (host_mpt_wr_arg),
      .mpt_wr_done      (mpt_host_wr_done),
      .mpt_wr_status    (mpt_host_wr_status),
      .pacer_valid      (host_sched_pacer_valid),
      .pacer_qpn        (host_sched_pacer_qpn),
      .pacer_rate       (host_sched_pacer_rate),
      .pacer_burst      (host_sched_pacer_burst),
      .cq_cfg_valid     (cq_cfg_valid),
      .cq_cfg_cq        (cq_cfg_cq),
      .cq_cfg_base      (cq_cfg_base),
      .cq_cfg_log       (cq_cfg_log),
      .cq_cfg_mod_count (cq_cfg_mod_count),
      .cq_cfg_mod_time  (cq_cfg_mod_time),
      .cq_cfg_irq_enable(cq_cfg_irq_enable),
      .cq_cfg_done      (cq_cfg_done),
      .cq_hold_valid    (cq_hold_valid),
      .cq_hold_qpn      (cq_hold_qpn),
      .cq_hold_clear    (cq_hold_clear),
      .sq_db_count      (sq_db_count),
      .sq_db_take       (host_sq_db_valid && sq_host_db_ready),
      .rq_db_count      (rq_db_count),
      .rq_db_take       (host_rxo_db_valid && rxo_host_db_ready),
      .db_hold_valid    (db_hold_valid),
      .db_hold_qpn      (db_hold_qpn)
  );

  // Completion queues
  vdl_host_cq u_cq (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .rd_addr       (rd_addr),
      .rd_data       (cq_rd_data),
      .tick          (tmr_tick),
      .cfg_valid     (cq_cfg_valid),
      .cfg_cq        (cq_cfg_cq),
      .cfg_base      (cq_cfg_base),
      .cfg_log       (cq_cfg_log),
      .cfg_mod_count (cq_cfg_mod_count),
      .cfg_mod_time  (cq_cfg_mod_time),
      .cfg_irq_enable(cq_cfg_irq_enable),
      .cfg_done      (cq_cfg_done),
      .qp_wr_valid   (host_qp_wr_valid),
      .qp_wr_qpn     (host_qp_wr_qpn),
      .qp_wr_mask    (host_qp_wr_mask),
      .qp_wr_state   (host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W]),
      .qp_sq_log     (host_qp_wr_arg[VDL_MQ_ARG_SQ_LOG*VDL_AXIL_DATA_W+:VDL_RING_LOG_W]),
      .qp_rq_log     (host_qp_wr_arg[VDL_MQ_ARG_RQ_LOG*VDL_AXIL_DATA_W+:VDL_RING_LOG_W]),
      .sq_valid      (sq_host_cqe_valid),
      .sq_cq         (sq_host_cqe_cq),
      .sq_qpn        (sq_host_cqe_qpn),
      .sq_opcode     (sq_host_cqe_opcode),
      .sq_status     (sq_host_cqe_status),
      .sq_wqe_index  (sq_host_cqe_wqe_index),
      .sq_byte_len   (sq_host_cqe_byte_len),
      .sq_imm        (sq_host_cqe_imm),
      .sq_fence      (sq_host_cqe_fence),
      .sq_ready      (host_sq_cqe_ready),
      .rxo_valid     (rxo_host_cqe_valid),
      .rxo_cq        (rxo_host_cqe_cq),
      .rxo_qpn       (rxo_host_cqe_qpn),
      .rxo_opcode    (rxo_host_cqe_opcode),
      .rxo_status    (rxo_host_cqe_status),
      .rxo_wqe_index (rxo_host_cqe_wqe_index),
      .rxo_byte_len  (rxo_host_cqe_byte_len),
      .rxo_imm       (rxo_host_cqe_imm),
      .rxo_fence     (rxo_host_cqe_fence),
      .rxo_ready     (host_rxo_cqe_ready),
      .err_valid     (host_ctx_err_valid),
      .err_qpn       (host_ctx_err_qpn),
      .err_cause     (host_ctx_err_cause),
      .err_ready     (ctx_host_err_ready),
      .cw_valid      (host_dma_cw_valid),
      .cw_addr       (host_dma_cw_addr),
      .cw_len        (host_dma_cw_len),
      .cw_qpn        (host_dma_cw_qpn),
      .cw_ready      (dma_host_cw_ready),
      .cw_seq        (dma_host_cw_seq),
      .cw_data_valid (host_dma_cw_data_valid),
      .cw_data       (host_dma_cw_data),
      .cw_data_last  (host_dma_cw_data_last),
      .cw_data_ready (dma_host_cw_data_ready),
      .done_seq      (dma_wr_done_seq),
      .overflow      (cq_overflow),
      .irq_cq        (irq_cq),
      .hold_valid    (cq_hold_valid),
      .hold_qpn      (cq_hold_qpn),
      .hold_clear    (cq_hold_clear)
  );

  // Read data, each block returns zero outside its own addresses
  assign rd_data = regs_rd_data | cmd_rd_data | cq_rd_data;

  // The context update fields other than the error report belong to other units.
  /* verilator lint_off UNUSED */
  wire unused_upd = ^{
    ctx_upd_state,
    ctx_upd_class,
    ctx_upd_window_open,
    ctx_upd_retx_pending,
    ctx_upd_una,
    ctx_upd_next_psn,
    ctx_upd_epsn,
    tmr_now_ts
  };
  /* verilator lint_on UNUSED */

endmodule
