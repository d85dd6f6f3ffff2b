// Context pipeline: 1,024 QP entries, their bitmap pool blocks and the QP state machine.
// One op is granted per cycle and runs grant, read issue, read data, modify 1, modify 2 and
// write-back. We forward every result that the RAM read missed, and an op waits one cycle in
// read issue behind an op on the same QP, so one QP gets at most one op every two cycles.
module vdl_ctx (
    clk,
    rst_n,
    sq_ctx_drained_valid,
    sq_ctx_drained_qpn,
    rxo_ctx_drained_valid,
    rxo_ctx_drained_qpn,
    ctx_mpt_drain_qpn,
    mpt_ctx_drain_busy,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_cfg_pool_resv,
    host_cfg_pool_limit,
    host_ctx_req_valid,
    host_ctx_req_qpn,
    host_ctx_req_op,
    host_ctx_req_arg,
    ctx_host_req_ready,
    ctx_host_rsp_valid,
    ctx_host_rsp_res,
    dma_ctx_err_valid,
    dma_ctx_err_qpn,
    dma_ctx_err_cause,
    ctx_dma_err_ready,
    sq_ctx_err_valid,
    sq_ctx_err_qpn,
    sq_ctx_err_cause,
    sq_ctx_err_syn,
    sq_ctx_err_psn,
    sq_ctx_err_resend,
    ctx_sq_err_ready,
    host_ctx_err_valid,
    host_ctx_err_qpn,
    host_ctx_err_cause,
    ctx_host_err_ready,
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
    loss_ctx_req_valid,
    loss_ctx_req_qpn,
    loss_ctx_req_op,
    loss_ctx_req_arg,
    loss_ctx_req_tag,
    ctx_loss_req_ready,
    ctx_loss_rsp_valid,
    ctx_loss_rsp_qpn,
    ctx_loss_rsp_op,
    ctx_loss_rsp_ok,
    ctx_loss_rsp_res,
    ctx_loss_rsp_tag,
    ctx_loss_ackq_valid,
    ctx_loss_ackq_qpn,
    tmr_ctx_req_valid,
    tmr_ctx_req_qpn,
    tmr_ctx_req_op,
    tmr_ctx_req_arg,
    tmr_ctx_req_tag,
    ctx_tmr_req_ready,
    ctx_tmr_rsp_valid,
    ctx_tmr_rsp_qpn,
    ctx_tmr_rsp_op,
    ctx_tmr_rsp_ok,
    ctx_tmr_rsp_res,
    ctx_tmr_rsp_tag,
    obs_ctx_snap_valid,
    obs_ctx_snap_qpn,
    ctx_obs_snap_ready,
    ctx_obs_snap_done,
    ctx_obs_snap_data,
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
    ctx_obs_evt_valid,
    ctx_obs_evt_id,
    ctx_obs_evt_qpn,
    ctx_obs_evt_bytes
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

  // Drain reports
  input wire sq_ctx_drained_valid;
  input wire [VDL_QPN_W-1:0] sq_ctx_drained_qpn;
  input wire rxo_ctx_drained_valid;
  input wire [VDL_QPN_W-1:0] rxo_ctx_drained_qpn;

  // Page-list reads of a drained QP, asked of vdl_mpt
  output wire [VDL_QPN_W-1:0] ctx_mpt_drain_qpn;
  input wire mpt_ctx_drain_busy;

  // Init sweep
  output wire ctx_init_done;

  // Time base
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  /* verilator lint_off UNUSEDSIGNAL */  // timer values are in the entry, the tick is not needed here
  input wire tmr_tick;
  /* verilator lint_on UNUSEDSIGNAL */

  // Class configuration
  input wire [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] host_cfg_pool_resv;
  input wire [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] host_cfg_pool_limit;

  // Maintenance client
  input wire host_ctx_req_valid;
  input wire [VDL_QPN_W-1:0] host_ctx_req_qpn;
  input wire [VDL_OP_W-1:0] host_ctx_req_op;
  input wire [VDL_CTX_ARG_W-1:0] host_ctx_req_arg;
  output wire ctx_host_req_ready;
  output wire ctx_host_rsp_valid;
  output wire [VDL_CTX_RES_W-1:0] ctx_host_rsp_res;

  // Error requests
  input wire dma_ctx_err_valid;
  input wire [VDL_QPN_W-1:0] dma_ctx_err_qpn;
  input wire [VDL_ST_W-1:0] dma_ctx_err_cause;
  output wire ctx_dma_err_ready;
  input wire sq_ctx_err_valid;
  input wire [VDL_QPN_W-1:0] sq_ctx_err_qpn;
  input wire [VDL_ST_W-1:0] sq_ctx_err_cause;
  input wire [VDL_SYN_W-1:0] sq_ctx_err_syn;
  input wire [VDL_PSN_W-1:0] sq_ctx_err_psn;
  input wire sq_ctx_err_resend;
  output wire ctx_sq_err_ready;
  input wire host_ctx_err_valid;
  input wire [VDL_QPN_W-1:0] host_ctx_err_qpn;
  input wire [VDL_ST_W-1:0] host_ctx_err_cause;
  output wire ctx_host_err_ready;

  // Transmit client
  input wire sq_ctx_req_valid;
  input wire [VDL_QPN_W-1:0] sq_ctx_req_qpn;
  input wire [VDL_OP_W-1:0] sq_ctx_req_op;
  input wire [VDL_CTX_ARG_W-1:0] sq_ctx_req_arg;
  input wire [VDL_TAG_W-1:0] sq_ctx_req_tag;
  output wire ctx_sq_req_ready;
  output wire ctx_sq_rsp_valid;
  output wire [VDL_QPN_W-1:0] ctx_sq_rsp_qpn;
  output wire [VDL_OP_W-1:0] ctx_sq_rsp_op;
  output wire ctx_sq_rsp_ok;
  output wire [VDL_CTX_RES_W-1:0] ctx_sq_rsp_res;
  output wire [VDL_TAG_W-1:0] ctx_sq_rsp_tag;

  // Receive client
  input wire rxo_ctx_req_valid;
  input wire [VDL_QPN_W-1:0] rxo_ctx_req_qpn;
  input wire [VDL_OP_W-1:0] rxo_ctx_req_op;
  input wire [VDL_CTX_ARG_W-1:0] rxo_ctx_req_arg;
  input wire [VDL_TAG_W-1:0] rxo_ctx_req_tag;
  output wire ctx_rxo_req_ready;
  output wire ctx_rxo_rsp_valid;
  output wire [VDL_QPN_W-1:0] ctx_rxo_rsp_qpn;
  output wire [VDL_OP_W-1:0] ctx_rxo_rsp_op;
  output wire ctx_rxo_rsp_ok;
  output wire [VDL_CTX_RES_W-1:0] ctx_rxo_rsp_res;
  output wire [VDL_TAG_W-1:0] ctx_rxo_rsp_tag;

  // ACK client
  input wire loss_ctx_req_valid;
  input wire [VDL_QPN_W-1:0] loss_ctx_req_qpn;
  input wire [VDL_OP_W-1:0] loss_ctx_req_op;
  input wire [VDL_CTX_ARG_W-1:0] loss_ctx_req_arg;
  input wire [VDL_TAG_W-1:0] loss_ctx_req_tag;
  output wire ctx_loss_req_ready;
  output wire ctx_loss_rsp_valid;
  output wire [VDL_QPN_W-1:0] ctx_loss_rsp_qpn;
  output wire [VDL_OP_W-1:0] ctx_loss_rsp_op;
  output wire ctx_loss_rsp_ok;
  output wire [VDL_CTX_RES_W-1:0] ctx_loss_rsp_res;
  output wire [VDL_TAG_W-1:0] ctx_loss_rsp_tag;
  output wire ctx_loss_ackq_valid;
  output wire [VDL_QPN_W-1:0] ctx_loss_ackq_qpn;

  // Timer client
  input wire tmr_ctx_req_valid;
  input wire [VDL_QPN_W-1:0] tmr_ctx_req_qpn;
  input wire [VDL_OP_W-1:0] tmr_ctx_req_op;
  input wire [VDL_CTX_ARG_W-1:0] tmr_ctx_req_arg;
  input wire [VDL_TAG_W-1:0] tmr_ctx_req_tag;
  output wire ctx_tmr_req_ready;
  output wire ctx_tmr_rsp_valid;
  output wire [VDL_QPN_W-1:0] ctx_tmr_rsp_qpn;
  output wire [VDL_OP_W-1:0] ctx_tmr_rsp_op;
  output wire ctx_tmr_rsp_ok;
  output wire [VDL_CTX_RES_W-1:0] ctx_tmr_rsp_res;
  output wire [VDL_TAG_W-1:0] ctx_tmr_rsp_tag;

  // Snapshot
  input wire obs_ctx_snap_valid;
  input wire [VDL_QPN_W-1:0] obs_ctx_snap_qpn;
  output wire ctx_obs_snap_ready;
  output wire ctx_obs_snap_done;
  output wire [VDL_SNAP_W-1:0] ctx_obs_snap_data;

  // Context updates
  output wire ctx_upd_valid;
  output wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  output wire [VDL_QPS_W-1:0] ctx_upd_state;
  output wire [VDL_CLASS_W-1:0] ctx_upd_class;
  output wire ctx_upd_window_open;
  output wire ctx_upd_retx_pending;
  output wire [VDL_PSN_W-1:0] ctx_upd_una;
  output wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  output wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  output wire ctx_upd_to_error;
  output wire [VDL_ST_W-1:0] ctx_upd_err_cause;

  // Counter events
  output wire ctx_obs_evt_valid;
  output wire [VDL_EVT_W-1:0] ctx_obs_evt_id;
  output wire [VDL_QPN_W-1:0] ctx_obs_evt_qpn;
  output wire [VDL_CHARGE_W-1:0] ctx_obs_evt_bytes;

  localparam CLIENT_W = 3;
  localparam [CLIENT_W-1:0] CLIENT_RX = VDL_CLIENT_RX;
  localparam [CLIENT_W-1:0] CLIENT_ACK = VDL_CLIENT_ACK;
  localparam [CLIENT_W-1:0] CLIENT_TMR = VDL_CLIENT_TMR;
  localparam [CLIENT_W-1:0] CLIENT_TX = VDL_CLIENT_TX;
  localparam [CLIENT_W-1:0] CLIENT_HOST = VDL_CLIENT_MAINT;
  localparam [CLIENT_W-1:0] CLIENT_SNAP = 3'd5;
  localparam INDEX_W = VDL_POOL_BLOCK_W - 1;
  localparam [VDL_PSN_W-1:0] WINDOW_SIZE = VDL_WINDOW;
  localparam END_COUNTS_W = VDL_END_GROUPS * VDL_END_GROUP_W;
  localparam END_SUM_W = VDL_END_GROUP_W + 5;

  // Grant
  wire                      arb_enable;
  wire                      grant_valid;
  wire [      CLIENT_W-1:0] grant_client;
  wire                      rx_ready;
  wire                      ack_ready;
  wire                      tmr_ready;
  wire                      tx_ready;
  wire                      host_ready;
  wire                      snap_ready;
  wire                      dma_err_ready;
  wire                      sq_err_ready;
  wire                      host_err_ready;
  wire                      drain_ready;
  wire                      err_ready;
  wire [     VDL_QPN_W-1:0] err_qpn;
  wire [      VDL_ST_W-1:0] err_cause;
  reg  [     VDL_QPN_W-1:0] grant_qpn;
  reg  [      VDL_OP_W-1:0] grant_op;
  reg  [ VDL_CTX_ARG_W-1:0] grant_arg;
  reg  [     VDL_TAG_W-1:0] grant_tag;

  // Init sweep
  wire                      init_wr_en;
  wire [     VDL_QPN_W-1:0] init_wr_addr;
  wire                      init_done;

  // Read issue
  reg                       valid_s1;
  reg  [      CLIENT_W-1:0] client_s1;
  reg  [      VDL_OP_W-1:0] op_s1;
  reg  [     VDL_QPN_W-1:0] qpn_s1;
  reg  [ VDL_CTX_ARG_W-1:0] arg_s1;
  reg  [     VDL_TAG_W-1:0] tag_s1;
  reg  [      VDL_TS_W-1:0] ts_s1;
  wire                      hold_s1;

  // Read data
  reg                       valid_s2;
  reg  [      CLIENT_W-1:0] client_s2;
  reg  [      VDL_OP_W-1:0] op_s2;
  reg  [     VDL_QPN_W-1:0] qpn_s2;
  reg  [ VDL_CTX_ARG_W-1:0] arg_s2;
  reg  [     VDL_TAG_W-1:0] tag_s2;
  reg  [      VDL_TS_W-1:0] ts_s2;
  wire [      VDL_CX_W-1:0] ram_entry_s2;

  // Modify 1
  reg                       valid_s3;
  reg  [      CLIENT_W-1:0] client_s3;
  reg  [      VDL_OP_W-1:0] op_s3;
  reg  [     VDL_QPN_W-1:0] qpn_s3;
  reg  [ VDL_CTX_ARG_W-1:0] arg_s3;
  reg  [     VDL_TAG_W-1:0] tag_s3;
  reg  [      VDL_TS_W-1:0] ts_s3;
  reg  [      VDL_CX_W-1:0] read_entry_s3;
  reg                       forward_s3;
  wire [      VDL_CX_W-1:0] entry_s3;

  // Modify 2
  reg                       valid_s4;
  reg  [      CLIENT_W-1:0] client_s4;
  reg  [      VDL_OP_W-1:0] op_s4;
  reg  [     VDL_QPN_W-1:0] qpn_s4;
  reg  [ VDL_CTX_ARG_W-1:0] arg_s4;
  reg  [     VDL_TAG_W-1:0] tag_s4;
  reg  [      VDL_TS_W-1:0] ts_s4;
  reg  [      VDL_CX_W-1:0] entry_s4;
  reg  [      VDL_CX_W-1:0] new_entry_s4;
  reg  [ VDL_CTX_RES_W-1:0] res_s4;
  reg                       ok_s4;
  wire [ VDL_POOL_BITS-1:0] block_even_s4;
  wire [ VDL_POOL_BITS-1:0] block_odd_s4;
  wire [ VDL_POOL_BITS-1:0] end_even_s4;
  wire [ VDL_POOL_BITS-1:0] end_odd_s4;
  wire [  END_COUNTS_W-1:0] end_counts_s4;
  wire                      changed_s4;
  wire                      to_error_s4;
  wire [               1:0] free_en_s4;

  // Write-back
  reg                       valid_s5;
  reg  [      CLIENT_W-1:0] client_s5;
  reg  [      VDL_OP_W-1:0] op_s5;
  reg  [     VDL_QPN_W-1:0] qpn_s5;
  reg  [     VDL_TAG_W-1:0] tag_s5;
  reg  [      VDL_CX_W-1:0] entry_s5;
  reg  [  END_COUNTS_W-1:0] end_counts_s5;
  reg  [      VDL_CX_W-1:0] writeback_entry_s5;
  reg  [ VDL_CTX_RES_W-1:0] res_s5;
  reg                       ok_s5;
  reg                       changed_s5;
  reg                       to_error_s5;
  reg  [               1:0] free_en_s5;
  reg  [       INDEX_W-1:0] free_index_even_s5;
  reg  [       INDEX_W-1:0] free_index_odd_s5;

  // Last write, for the read that overlapped it
  reg                       valid_s6;
  reg  [     VDL_QPN_W-1:0] qpn_s6;
  reg  [      VDL_CX_W-1:0] entry_s6;

  // Snapshot
  reg                       snap_done;
  reg  [    VDL_SNAP_W-1:0] snap_data;

  // Op results
  wire [      VDL_CX_W-1:0] tx_entry_s4;
  wire [ VDL_CTX_RES_W-1:0] tx_res_s4;
  wire                      tx_ok_s4;
  wire [      VDL_CX_W-1:0] rx_entry_s4;
  wire [ VDL_CTX_RES_W-1:0] rx_res_s4;
  wire                      rx_ok_s4;
  wire [      VDL_CX_W-1:0] ack_entry_s4;
  wire [ VDL_CTX_RES_W-1:0] ack_res_s4;
  wire                      ack_ok_s4;
  wire [      VDL_CX_W-1:0] mt_entry_s4;
  wire [ VDL_CTX_RES_W-1:0] mt_res_s4;
  wire                      mt_ok_s4;

  // Pool
  wire [               1:0] alloc_allowed_s4;
  wire [       INDEX_W-1:0] alloc_index_even_s4;
  wire [       INDEX_W-1:0] alloc_index_odd_s4;
  wire                      alloc_en_s4;
  wire                      alloc_bank_s4;
  wire                      pool_wr_en_s4;
  wire                      pool_wr_bank_s4;
  wire [       INDEX_W-1:0] pool_wr_index_s4;
  wire [ VDL_POOL_BITS-1:0] pool_wr_data_s4;
  wire [ VDL_POOL_BITS-1:0] pool_wr_end_s4;
  wire                      pool_evt_valid;
  wire [VDL_POOL_BLOCK_W:0] pool_evt_count;

  // Drain reports
  reg                       sq_report_valid;
  reg  [     VDL_QPN_W-1:0] sq_report_qpn;
  reg                       rxo_report_valid;
  reg  [     VDL_QPN_W-1:0] rxo_report_qpn;
  reg  [    VDL_NUM_QP-1:0] sq_drained_vec;
  reg  [    VDL_NUM_QP-1:0] rxo_drained_vec;
  reg  [    VDL_NUM_QP-1:0] deferred_vec;
  wire                      drain_found;
  wire [     VDL_QPN_W-1:0] drain_found_qpn;
  reg                       check_valid;
  reg                       check_sampled;
  reg                       check_busy;
  reg                       drain_valid;
  reg  [     VDL_QPN_W-1:0] drain_qpn;
  wire                      from_error_s4;
  reg                       from_error_s5;

  // Update broadcast
  wire [     VDL_QPS_W-1:0] state_s5;
  wire [     VDL_PSN_W-1:0] una_s5;
  wire [     VDL_PSN_W-1:0] next_psn_s5;
  wire [     VDL_PSN_W-1:0] in_flight_s5;

  // Init sweep
  vdl_ctx_init u_init (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (init_wr_en),
      .wr_addr(init_wr_addr),
      .done   (init_done)
  );

  assign ctx_init_done = init_done;

  // Arbitration
  // A held op in read issue blocks the grant, so every ready stays low behind it.
  assign arb_enable = init_done && !hold_s1;

  vdl_ctx_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (arb_enable),
      .rx_valid      (rxo_ctx_req_valid),
      .ack_valid     (loss_ctx_req_valid),
      .tmr_valid     (tmr_ctx_req_valid),
      .tx_valid      (sq_ctx_req_valid),
      .host_valid    (host_ctx_req_valid),
      .snap_valid    (obs_ctx_snap_valid),
      .dma_err_valid (dma_ctx_err_valid),
      .sq_err_valid  (sq_ctx_err_valid),
      .host_err_valid(host_ctx_err_valid),
      .drain_valid   (drain_valid),
      .rx_ready      (rx_ready),
      .ack_ready     (ack_ready),
      .tmr_ready     (tmr_ready),
      .tx_ready      (tx_ready),
      .host_ready    (host_ready),
      .snap_ready    (snap_ready),
      .dma_err_ready (dma_err_ready),
      .sq_err_ready  (sq_err_ready),
      .host_err_ready(host_err_ready),
      .drain_ready   (drain_ready),
      .grant_valid   (grant_valid),
      .grant_client  (grant_client)
  );

  assign ctx_rxo_req_ready = rx_ready;
  assign ctx_loss_req_ready = ack_ready;
  assign ctx_tmr_req_ready = tmr_ready;
  assign ctx_sq_req_ready = tx_ready;
  assign ctx_host_req_ready = host_ready;
  assign ctx_obs_snap_ready = snap_ready;
  assign ctx_dma_err_ready = dma_err_ready;
  assign ctx_sq_err_ready = sq_err_ready;
  assign ctx_host_err_ready = host_err_ready;

  // Granted request
  assign err_ready = dma_err_ready || sq_err_ready || host_err_ready;
  assign err_qpn = dma_err_ready ? dma_ctx_err_qpn : sq_err_ready ? sq_ctx_err_qpn : host_ctx_err_qpn;
  assign err_cause = dma_err_ready ? dma_ctx_err_cause :
      sq_err_ready ? sq_ctx_err_cause : host_ctx_err_cause;

  always @(*) begin
    grant_qpn = {VDL_QPN_W{1'b0}};
    grant_op  = VDL_OP_MT_QUERY;
    grant_arg = {VDL_CTX_ARG_W{1'b0}};
    grant_tag = {VDL_TAG_W{1'b0}};
    if (rx_ready) begin
      grant_qpn = rxo_ctx_req_qpn;
      grant_op  = rxo_ctx_req_op;
      grant_arg = rxo_ctx_req_arg;
      grant_tag = rxo_ctx_req_tag;
    end else if (ack_ready) begin
      grant_qpn = loss_ctx_req_qpn;
      grant_op  = loss_ctx_req_op;
      grant_arg = loss_ctx_req_arg;
      grant_tag = loss_ctx_req_tag;
    end else if (tmr_ready) begin
      grant_qpn = tmr_ctx_req_qpn;
      grant_op  = tmr_ctx_req_op;
      grant_arg = tmr_ctx_req_arg;
      grant_tag = tmr_ctx_req_tag;
    end else if (tx_ready) begin
      grant_qpn = sq_ctx_req_qpn;
      grant_op  = sq_ctx_req_op;
      grant_arg = sq_ctx_req_arg;
      grant_tag = sq_ctx_req_tag;
    end else if (host_ready) begin
      grant_qpn = host_ctx_req_qpn;
      grant_op  = host_ctx_req_op;
      grant_arg = host_ctx_req_arg;
    end else if (snap_ready) begin
      grant_qpn = obs_ctx_snap_qpn;
    end else if (err_ready) begin
      grant_qpn = err_qpn;
      grant_op = VDL_OP_MT_ERROR;
      grant_arg[VDL_A_ERR_CAUSE_LSB+:VDL_ST_W] = err_cause;
      if (sq_err_ready) begin
        grant_arg[VDL_A_ERR_SYN_LSB+:VDL_SYN_W] = sq_ctx_err_syn;
        grant_arg[VDL_A_ERR_PSN_LSB+:VDL_PSN_W] = sq_ctx_err_psn;
        grant_arg[VDL_A_ERR_RESEND] = sq_ctx_err_resend;
      end
    end else if (drain_ready) begin
      grant_qpn = drain_qpn;
      grant_op  = VDL_OP_MT_DRAINED;
    end
  end

  // Read issue
  // An op waits here while the op ahead of it is on the same QP, so two ops on one QP are
  // never in modify 1 and modify 2 together and every result can be forwarded from a register.
  assign hold_s1 = valid_s1 && valid_s2 && qpn_s1 == qpn_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (grant_valid) begin
      valid_s1 <= 1'b1;
    end else if (!hold_s1) begin
      valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      client_s1 <= grant_client;
      op_s1 <= grant_op;
      qpn_s1 <= grant_qpn;
      arg_s1 <= grant_arg;
      tag_s1 <= grant_tag;
      ts_s1 <= tmr_now_ts;
    end
  end

  vdl_ram_1r1w #(
      .WIDTH (VDL_CX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_entry_ram (
      .clk    (clk),
      .wr_en  (init_wr_en || valid_s5),
      .wr_addr(init_wr_en ? init_wr_addr : qpn_s5),
      .wr_data(init_wr_en ? {VDL_CX_W{1'b0}} : writeback_entry_s5),
      .rd_en  (valid_s1 && !hold_s1),
      .rd_addr(qpn_s1),
      .rd_data(ram_entry_s2)
  );

  // Read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !hold_s1;
    end
  end

  always @(posedge clk) begin
    client_s2 <= client_s1;
    op_s2 <= op_s1;
    qpn_s2 <= qpn_s1;
    arg_s2 <= arg_s1;
    tag_s2 <= tag_s1;
    ts_s2 <= ts_s1;
  end

  // Forwarding into modify 1
  // The read missed the write-back of this cycle and of the last one. An op in modify 2 has
  // no result yet, so its value is taken one cycle later from write-back.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3   <= 1'b0;
      forward_s3 <= 1'b0;
    end else begin
      valid_s3   <= valid_s2;
      forward_s3 <= valid_s2 && valid_s4 && qpn_s4 == qpn_s2;
    end
  end

  always @(posedge clk) begin
    client_s3 <= client_s2;
    op_s3 <= op_s2;
    qpn_s3 <= qpn_s2;
    arg_s3 <= arg_s2;
    tag_s3 <= tag_s2;
    ts_s3 <= ts_s2;
    if (valid_s5 && qpn_s5 == qpn_s2) begin
      read_entry_s3 <= writeback_entry_s5;
    end else if (valid_s6 && qpn_s6 == qpn_s2) begin
      read_entry_s3 <= entry_s6;
    end else begin
      read_entry_s3 <= ram_entry_s2;
    end
  end

  assign entry_s3 = forward_s3 ? writeback_entry_s5 : read_entry_s3;

  // Modify 1 into modify 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    client_s4 <= client_s3;
    op_s4 <= op_s3;
    qpn_s4 <= qpn_s3;
    arg_s4 <= arg_s3;
    tag_s4 <= tag_s3;
    ts_s4 <= ts_s3;
    entry_s4 <= entry_s3;
  end

  // Op updates
  vdl_ctx_upd_tx u_upd_tx (
      .clk         (clk),
      .entry_s3    (entry_s3),
      .arg_s3      (arg_s3),
      .entry_s4    (entry_s4),
      .arg_s4      (arg_s4),
      .op_s4       (op_s4),
      .now_s4      (ts_s4),
      .entry_out_s4(tx_entry_s4),
      .res_s4      (tx_res_s4),
      .ok_s4       (tx_ok_s4)
  );

  vdl_ctx_upd_rx u_upd_rx (
      .clk                (clk),
      .entry_s3           (entry_s3),
      .arg_s3             (arg_s3),
      .entry_s4           (entry_s4),
      .arg_s4             (arg_s4),
      .op_s4              (op_s4),
      .active_s4          (valid_s4),
      .block_even_s4      (block_even_s4),
      .block_odd_s4       (block_odd_s4),
      .end_even_s4        (end_even_s4),
      .end_odd_s4         (end_odd_s4),
      .alloc_allowed_s4   (alloc_allowed_s4),
      .alloc_index_even_s4(alloc_index_even_s4),
      .alloc_index_odd_s4 (alloc_index_odd_s4),
      .alloc_en_s4        (alloc_en_s4),
      .alloc_bank_s4      (alloc_bank_s4),
      .wr_en_s4           (pool_wr_en_s4),
      .wr_bank_s4         (pool_wr_bank_s4),
      .wr_index_s4        (pool_wr_index_s4),
      .wr_data_s4         (pool_wr_data_s4),
      .wr_end_s4          (pool_wr_end_s4),
      .end_counts_s4      (end_counts_s4),
      .entry_out_s4       (rx_entry_s4),
      .res_s4             (rx_res_s4),
      .ok_s4              (rx_ok_s4)
  );

  vdl_ctx_upd_ack u_upd_ack (
      .clk         (clk),
      .entry_s3    (entry_s3),
      .arg_s3      (arg_s3),
      .op_s3       (op_s3),
      .entry_s4    (entry_s4),
      .arg_s4      (arg_s4),
      .op_s4       (op_s4),
      .entry_out_s4(ack_entry_s4),
      .res_s4      (ack_res_s4),
      .ok_s4       (ack_ok_s4)
  );

  vdl_ctx_upd_mt u_upd_mt (
      .entry_s4    (entry_s4),
      .arg_s4      (arg_s4),
      .op_s4       (op_s4),
      .entry_out_s4(mt_entry_s4),
      .res_s4      (mt_res_s4),
      .ok_s4       (mt_ok_s4)
  );

  always @(*) begin
    case (op_s4)
      VDL_OP_TX_NEW, VDL_OP_TX_RETX, VDL_OP_TX_VALIDATE, VDL_OP_TX_RDRESP, VDL_OP_TMR_RTO,
          VDL_OP_TMR_RNR, VDL_OP_TMR_ACK: begin
        new_entry_s4 = tx_entry_s4;
        res_s4 = tx_res_s4;
        ok_s4 = tx_ok_s4;
      end
      VDL_OP_RX_REQ, VDL_OP_ACK_BUILD: begin
        new_entry_s4 = rx_entry_s4;
        res_s4 = rx_res_s4;
        ok_s4 = rx_ok_s4;
      end
      VDL_OP_ACK_ACK, VDL_OP_ACK_NAK, VDL_OP_ACK_RDRESP: begin
        new_entry_s4 = ack_entry_s4;
        res_s4 = ack_res_s4;
        ok_s4 = ack_ok_s4;
      end
      default: begin
        new_entry_s4 = mt_entry_s4;
        res_s4 = mt_res_s4;
        ok_s4 = mt_ok_s4;
      end
    endcase
  end

  // Side effects seen by comparing the entry before and after the op
  assign changed_s4 =
      new_entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] != entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] ||
      new_entry_s4[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W] != entry_s4[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W] ||
      new_entry_s4[VDL_CX_UNA_LSB+:VDL_PSN_W] != entry_s4[VDL_CX_UNA_LSB+:VDL_PSN_W] ||
      new_entry_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W] != entry_s4[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W] ||
      new_entry_s4[VDL_CX_EPSN_LSB+:VDL_PSN_W] != entry_s4[VDL_CX_EPSN_LSB+:VDL_PSN_W] ||
      new_entry_s4[VDL_CX_RETX_LSB+:VDL_WINDOW] != entry_s4[VDL_CX_RETX_LSB+:VDL_WINDOW];

  assign to_error_s4 =
      new_entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] == VDL_QPS_ERROR &&
      entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] != VDL_QPS_ERROR;

  assign from_error_s4 =
      new_entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] != VDL_QPS_ERROR &&
      entry_s4[VDL_CX_STATE_LSB+:VDL_CX_STATE_W] == VDL_QPS_ERROR;

  assign free_en_s4 = entry_s4[VDL_CX_BLOCK_VALID_LSB+:2] & ~new_entry_s4[VDL_CX_BLOCK_VALID_LSB+:2];

  // Bitmap pool
  vdl_ctx_pool u_pool (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_resv           (host_cfg_pool_resv),
      .cfg_limit          (host_cfg_pool_limit),
      .rd_en_s3           (valid_s3),
      .rd_index_even_s3   (entry_s3[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W]),
      .rd_index_odd_s3    (entry_s3[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W]),
      .index_even_s4      (entry_s4[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W]),
      .index_odd_s4       (entry_s4[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W]),
      .block_even_s4      (block_even_s4),
      .block_odd_s4       (block_odd_s4),
      .end_even_s4        (end_even_s4),
      .end_odd_s4         (end_odd_s4),
      .alloc_class_s4     (entry_s4[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W]),
      .alloc_allowed_s4   (alloc_allowed_s4),
      .alloc_index_even_s4(alloc_index_even_s4),
      .alloc_index_odd_s4 (alloc_index_odd_s4),
      .alloc_en_s4        (alloc_en_s4),
      .alloc_bank_s4      (alloc_bank_s4),
      .wr_en_s4           (pool_wr_en_s4),
      .wr_bank_s4         (pool_wr_bank_s4),
      .wr_index_s4        (pool_wr_index_s4),
      .wr_data_s4         (pool_wr_data_s4),
      .wr_end_s4          (pool_wr_end_s4),
      .free_en_s5         (free_en_s5),
      .free_index_even_s5 (free_index_even_s5),
      .free_index_odd_s5  (free_index_odd_s5),
      .free_class_s5      (entry_s5[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W]),
      .evt_valid          (pool_evt_valid),
      .evt_count          (pool_evt_count)
  );

  // Write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      client_s5 <= {CLIENT_W{1'b0}};
      op_s5 <= {VDL_OP_W{1'b0}};
      qpn_s5 <= {VDL_QPN_W{1'b0}};
      tag_s5 <= {VDL_TAG_W{1'b0}};
      res_s5 <= {VDL_CTX_RES_W{1'b0}};
      ok_s5 <= 1'b0;
      changed_s5 <= 1'b0;
      to_error_s5 <= 1'b0;
      from_error_s5 <= 1'b0;
      free_en_s5 <= 2'b00;
      entry_s5 <= {VDL_CX_W{1'b0}};
      end_counts_s5 <= {END_COUNTS_W{1'b0}};
    end else begin
      valid_s5 <= valid_s4;
      end_counts_s5 <= end_counts_s4;
      changed_s5 <= valid_s4 && changed_s4;
      to_error_s5 <= valid_s4 && to_error_s4;
      from_error_s5 <= valid_s4 && from_error_s4;
      free_en_s5 <= valid_s4 ? free_en_s4 : 2'b00;

      // Outputs keep their last value between ops, so they never show unwritten flops.
      if (valid_s4) begin
        client_s5 <= client_s4;
        op_s5 <= op_s4;
        qpn_s5 <= qpn_s4;
        tag_s5 <= tag_s4;
        res_s5 <= res_s4;
        ok_s5 <= ok_s4;
        entry_s5 <= new_entry_s4;
      end
    end
  end

  // Message count
  // The ends that a receive op's EPSN move passed are added here rather than in modify 2,
  // where the count would lengthen the gap search. Every reader of the entry takes it from
  // this point, the RAM write and both forwarding paths included, and the count is used only
  // from modify 2 on, so a following op on the QP never sees the entry without it.
  reg [END_SUM_W-1:0] end_sum_s5;

  integer end_loop;
  always @(*) begin : end_total
    reg [VDL_END_GROUP_W:0] half[0:VDL_END_GROUPS/2-1];
    reg [VDL_END_GROUP_W+1:0] quarter[0:VDL_END_GROUPS/4-1];
    reg [VDL_END_GROUP_W+2:0] eighth[0:VDL_END_GROUPS/8-1];
    reg [VDL_END_GROUP_W+3:0] sixteenth[0:VDL_END_GROUPS/16-1];
    for (end_loop = 0; end_loop < VDL_END_GROUPS / 2; end_loop = end_loop + 1)
    half[end_loop] = {1'b0, end_counts_s5[2*end_loop*VDL_END_GROUP_W+:VDL_END_GROUP_W]} +
        {1'b0, end_counts_s5[(2*end_loop+1)*VDL_END_GROUP_W+:VDL_END_GROUP_W]};
    for (end_loop = 0; end_loop < VDL_END_GROUPS / 4; end_loop = end_loop + 1)
    quarter[end_loop] = {1'b0, half[2*end_loop]} + {1'b0, half[2*end_loop+1]};
    for (end_loop = 0; end_loop < VDL_END_GROUPS / 8; end_loop = end_loop + 1)
    eighth[end_loop] = {1'b0, quarter[2*end_loop]} + {1'b0, quarter[2*end_loop+1]};
    for (end_loop = 0; end_loop < VDL_END_GROUPS / 16; end_loop = end_loop + 1)
    sixteenth[end_loop] = {1'b0, eighth[2*end_loop]} + {1'b0, eighth[2*end_loop+1]};
    end_sum_s5 = {1'b0, sixteenth[0]} + {1'b0, sixteenth[1]};

    writeback_entry_s5 = entry_s5;
    writeback_entry_s5[VDL_CX_RX_MSN_LSB+:VDL_MSN_W] = entry_s5[VDL_CX_RX_MSN_LSB+:VDL_MSN_W] +
        {{(VDL_MSN_W - END_SUM_W) {1'b0}}, end_sum_s5};
  end

  always @(posedge clk) begin
    free_index_even_s5 <= entry_s4[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W];
    free_index_odd_s5  <= entry_s4[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    qpn_s6   <= qpn_s5;
    entry_s6 <= writeback_entry_s5;
  end

  // Responses
  assign ctx_rxo_rsp_valid = valid_s5 && client_s5 == CLIENT_RX;
  assign ctx_rxo_rsp_qpn = qpn_s5;
  assign ctx_rxo_rsp_op = op_s5;
  assign ctx_rxo_rsp_ok = ok_s5;
  assign ctx_rxo_rsp_res = res_s5;
  assign ctx_rxo_rsp_tag = tag_s5;

  assign ctx_loss_rsp_valid = valid_s5 && client_s5 == CLIENT_ACK;
  assign ctx_loss_rsp_qpn = qpn_s5;
  assign ctx_loss_rsp_op = op_s5;
  assign ctx_loss_rsp_ok = ok_s5;
  assign ctx_loss_rsp_res = res_s5;
  assign ctx_loss_rsp_tag = tag_s5;

  // An error op that recorded a NAK queues the QP for its ACK slot. Like the receive op's
  // request from vdl_rxo, it comes from write-back, so the two never meet in one cycle.
  assign ctx_loss_ackq_valid = valid_s5 && op_s5 == VDL_OP_MT_ERROR && res_s5[VDL_R_MQ_ACK_QUEUE];
  assign ctx_loss_ackq_qpn = qpn_s5;

  assign ctx_tmr_rsp_valid = valid_s5 && client_s5 == CLIENT_TMR;
  assign ctx_tmr_rsp_qpn = qpn_s5;
  assign ctx_tmr_rsp_op = op_s5;
  assign ctx_tmr_rsp_ok = ok_s5;
  assign ctx_tmr_rsp_res = res_s5;
  assign ctx_tmr_rsp_tag = tag_s5;

  assign ctx_sq_rsp_valid = valid_s5 && client_s5 == CLIENT_TX;
  assign ctx_sq_rsp_qpn = qpn_s5;
  assign ctx_sq_rsp_op = op_s5;
  assign ctx_sq_rsp_ok = ok_s5;
  assign ctx_sq_rsp_res = res_s5;
  assign ctx_sq_rsp_tag = tag_s5;

  assign ctx_host_rsp_valid = valid_s5 && client_s5 == CLIENT_HOST;
  assign ctx_host_rsp_res = res_s5;

  // Snapshot
  // The data is captured from modify 2, where the pool blocks are at hand, and the done pulse
  // comes with the write-back of the same op.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_done <= 1'b0;
      snap_data <= {VDL_SNAP_W{1'b0}};
    end else begin
      snap_done <= valid_s4 && client_s4 == CLIENT_SNAP;
      if (valid_s4 && client_s4 == CLIENT_SNAP) begin
        snap_data <= {
          entry_s4[VDL_CX_BLOCK_VALID_LSB+1] ? block_odd_s4 : {VDL_POOL_BITS{1'b0}},
          entry_s4[VDL_CX_BLOCK_VALID_LSB] ? block_even_s4 : {VDL_POOL_BITS{1'b0}},
          entry_s4
        };
      end
    end
  end

  assign ctx_obs_snap_done = snap_done;
  assign ctx_obs_snap_data = snap_data;

  // Update broadcast
  assign state_s5 = entry_s5[VDL_CX_STATE_LSB+:VDL_CX_STATE_W];
  assign una_s5 = entry_s5[VDL_CX_UNA_LSB+:VDL_PSN_W];
  assign next_psn_s5 = entry_s5[VDL_CX_NEXT_PSN_LSB+:VDL_PSN_W];
  assign in_flight_s5 = next_psn_s5 - una_s5;

  assign ctx_upd_valid = changed_s5;
  assign ctx_upd_qpn = qpn_s5;
  assign ctx_upd_state = state_s5;
  assign ctx_upd_class = entry_s5[VDL_CX_CLASS_LSB+:VDL_CX_CLASS_W];
  assign ctx_upd_window_open = state_s5 == VDL_QPS_RTS && in_flight_s5 < WINDOW_SIZE;
  assign ctx_upd_retx_pending = |entry_s5[VDL_CX_RETX_LSB+:VDL_WINDOW];
  assign ctx_upd_una = una_s5;
  assign ctx_upd_next_psn = next_psn_s5;
  assign ctx_upd_epsn = entry_s5[VDL_CX_EPSN_LSB+:VDL_PSN_W];
  assign ctx_upd_to_error = to_error_s5;
  assign ctx_upd_err_cause = entry_s5[VDL_CX_ERR_CAUSE_LSB+:VDL_CX_ERR_CAUSE_W];

  // Counter events
  assign ctx_obs_evt_valid = pool_evt_valid;
  assign ctx_obs_evt_id = VDL_EVT_POOL_HIGH;
  assign ctx_obs_evt_qpn = qpn_s5;
  assign ctx_obs_evt_bytes = {{(VDL_CHARGE_W - VDL_POOL_BLOCK_W - 1) {1'b0}}, pool_evt_count};

  // Drain reports
  // Each side reports a QP once when it has flushed it. The pair is consumed by the MT_DRAINED
  // op and also cleared when the QP leaves ERROR, so a report can never carry over to the QP's
  // next error.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_report_valid  <= 1'b0;
      sq_report_qpn    <= {VDL_QPN_W{1'b0}};
      rxo_report_valid <= 1'b0;
      rxo_report_qpn   <= {VDL_QPN_W{1'b0}};
    end else begin
      sq_report_valid  <= sq_ctx_drained_valid;
      sq_report_qpn    <= sq_ctx_drained_qpn;
      rxo_report_valid <= rxo_ctx_drained_valid;
      rxo_report_qpn   <= rxo_ctx_drained_qpn;
    end
  end

  // A QP with both reports is first checked with vdl_mpt, which answers in the same cycle
  // whether a page-list line read of the QP is still out. A busy QP keeps its reports and is
  // deferred, so the search passes over it to the other QPs. Once no other QP is waiting the
  // deferred bits are dropped together and every busy QP is checked again.
  vdl_pri_enc #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_drain_enc (
      .vec  (sq_drained_vec & rxo_drained_vec & ~deferred_vec),
      .found(drain_found),
      .index(drain_found_qpn)
  );

  assign ctx_mpt_drain_qpn = drain_qpn;

  wire drain_idle = !check_valid && !drain_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_drained_vec <= {VDL_NUM_QP{1'b0}};
      rxo_drained_vec <= {VDL_NUM_QP{1'b0}};
      deferred_vec <= {VDL_NUM_QP{1'b0}};
      check_valid <= 1'b0;
      check_sampled <= 1'b0;
      check_busy <= 1'b0;
      drain_valid <= 1'b0;
      drain_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      if (drain_ready) begin
        sq_drained_vec[drain_qpn]  <= 1'b0;
        rxo_drained_vec[drain_qpn] <= 1'b0;
      end
      if (sq_report_valid) sq_drained_vec[sq_report_qpn] <= 1'b1;
      if (rxo_report_valid) rxo_drained_vec[rxo_report_qpn] <= 1'b1;

      // Check with vdl_mpt
      // A QP is looked at only while none is being checked or waiting for its op, so a
      // granted pair is cleared before the encoder is read again.
      check_sampled <= check_valid && !check_sampled;
      check_busy <= mpt_ctx_drain_busy;
      if (drain_idle && drain_found) begin
        check_valid <= 1'b1;
        drain_qpn   <= drain_found_qpn;
      end else if (drain_idle) begin
        deferred_vec <= {VDL_NUM_QP{1'b0}};
      end
      if (check_sampled) begin
        check_valid <= 1'b0;
        if (check_busy) deferred_vec[drain_qpn] <= 1'b1;
        else drain_valid <= 1'b1;
      end
      if (drain_ready) drain_valid <= 1'b0;

      if (from_error_s5) begin
        sq_drained_vec[qpn_s5] <= 1'b0;
        rxo_drained_vec[qpn_s5] <= 1'b0;
        deferred_vec[qpn_s5] <= 1'b0;
      end
    end
  end

endmodule
