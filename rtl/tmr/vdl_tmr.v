// Time base, timer commands and timer expiry for every QP.
// The unit counts core cycles and ticks, gathers arms and commands from vdl_sq, vdl_loss and
// vdl_rxo into the timer wheel, and turns each expiry into a timer op on the context. RTO
// results that leave data outstanding re-arm the timer with the doubled timeout.
module vdl_tmr (
    clk,
    rst_n,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_cfg_tick,
    host_cfg_rto_min,
    host_cfg_rto_max,
    host_cfg_rto_init,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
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
    tmr_loss_ackq_valid,
    tmr_loss_ackq_qpn,
    sq_tmr_arm_valid,
    sq_tmr_arm_qpn,
    loss_tmr_valid,
    loss_tmr_qpn,
    loss_tmr_cmd,
    loss_tmr_ticks,
    rxo_tmr_arm_valid,
    rxo_tmr_arm_qpn,
    rxo_tmr_arm_ticks,
    tmr_obs_evt_valid,
    tmr_obs_evt_id,
    tmr_obs_evt_qpn,
    tmr_obs_evt_bytes
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Init sweep
  input wire ctx_init_done;

  // Time base
  output wire [VDL_TS_W-1:0] tmr_now_ts;
  output wire tmr_tick;

  // Global configuration
  input wire [VDL_TICK_W-1:0] host_cfg_tick;
  /* verilator lint_off UNUSEDSIGNAL */  // vdl_loss clamps every timeout it sends
  input wire [VDL_TICK_W-1:0] host_cfg_rto_min;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_TICK_W-1:0] host_cfg_rto_max;
  input wire [VDL_TICK_W-1:0] host_cfg_rto_init;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the new state is read
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Timer client
  output wire tmr_ctx_req_valid;
  output wire [VDL_QPN_W-1:0] tmr_ctx_req_qpn;
  output wire [VDL_OP_W-1:0] tmr_ctx_req_op;
  output wire [VDL_CTX_ARG_W-1:0] tmr_ctx_req_arg;
  output wire [VDL_TAG_W-1:0] tmr_ctx_req_tag;
  input wire ctx_tmr_req_ready;
  input wire ctx_tmr_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_tmr_rsp_qpn;
  input wire [VDL_OP_W-1:0] ctx_tmr_rsp_op;
  /* verilator lint_off UNUSEDSIGNAL */  // the result flags already say what the op did
  input wire ctx_tmr_rsp_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_CTX_RES_W-1:0] ctx_tmr_rsp_res;
  /* verilator lint_off UNUSEDSIGNAL */  // results return in request order
  input wire [VDL_TAG_W-1:0] ctx_tmr_rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Context updates
  input wire ctx_upd_valid;
  input wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  input wire [VDL_QPS_W-1:0] ctx_upd_state;
  /* verilator lint_off UNUSEDSIGNAL */  // only the state and the PSNs matter to the timers
  input wire [VDL_CLASS_W-1:0] ctx_upd_class;
  input wire ctx_upd_window_open;
  input wire ctx_upd_retx_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_PSN_W-1:0] ctx_upd_una;
  input wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  /* verilator lint_off UNUSEDSIGNAL */  // responder state
  input wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_upd_to_error;
  /* verilator lint_off UNUSEDSIGNAL */  // any cause stops the timers
  input wire [VDL_ST_W-1:0] ctx_upd_err_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK requests
  output wire tmr_loss_ackq_valid;
  output wire [VDL_QPN_W-1:0] tmr_loss_ackq_qpn;

  // Timer commands
  input wire sq_tmr_arm_valid;
  input wire [VDL_QPN_W-1:0] sq_tmr_arm_qpn;
  input wire loss_tmr_valid;
  input wire [VDL_QPN_W-1:0] loss_tmr_qpn;
  input wire [VDL_TMR_CMD_W-1:0] loss_tmr_cmd;
  input wire [VDL_TICK_W-1:0] loss_tmr_ticks;
  input wire rxo_tmr_arm_valid;
  input wire [VDL_QPN_W-1:0] rxo_tmr_arm_qpn;
  input wire [VDL_TICK_W-1:0] rxo_tmr_arm_ticks;

  // Counter events
  output wire tmr_obs_evt_valid;
  output wire [VDL_EVT_W-1:0] tmr_obs_evt_id;
  output wire [VDL_QPN_W-1:0] tmr_obs_evt_qpn;
  output wire [VDL_CHARGE_W-1:0] tmr_obs_evt_bytes;

  localparam NOW_W = 18;
  localparam CMD_DEPTH = 16;
  localparam CMD_ADDR_W = 4;
  localparam REARM_DEPTH = 8;
  localparam REARM_ADDR_W = 3;
  localparam OPK_W = 2;
  localparam [OPK_W-1:0] OPK_RTO = 2'd0;
  localparam [OPK_W-1:0] OPK_RNR = 2'd1;
  localparam [REARM_ADDR_W:0] REARM_FULL = REARM_DEPTH;

  // Time base
  reg [VDL_TS_W-1:0] now_ts;
  reg [VDL_TICK_W-1:0] tick_count;
  reg tick;
  reg [NOW_W-1:0] now_tick;
  wire tick_due = tick_count >= host_cfg_tick - 1'b1 || host_cfg_tick == {VDL_TICK_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_ts <= {VDL_TS_W{1'b0}};
      tick_count <= {VDL_TICK_W{1'b0}};
      tick <= 1'b0;
      now_tick <= {NOW_W{1'b0}};
    end else begin
      now_ts <= now_ts + 1'b1;
      tick <= tick_due;
      tick_count <= tick_due ? {VDL_TICK_W{1'b0}} : tick_count + 1'b1;
      if (tick) begin
        now_tick <= now_tick + 1'b1;
      end
    end
  end

  assign tmr_now_ts = now_ts;
  assign tmr_tick   = tick;

  // Queue ready flags that cannot drop in use, kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire loss_in_ready;
  wire rxo_in_ready;
  wire rearm_in_ready;
  wire [CMD_ADDR_W:0] loss_count;
  wire [CMD_ADDR_W:0] rxo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commands
  // Commands arrive as pulses. Two short queues hold them for the wheel, which serves them ahead
  // of long slot walks often enough that neither can fill at the received frame rate.
  wire loss_valid;
  wire loss_ready;
  wire [VDL_QPN_W-1:0] loss_qpn;
  wire [VDL_TMR_CMD_W-1:0] loss_cmd;
  wire [VDL_TICK_W-1:0] loss_ticks;
  wire [NOW_W-1:0] loss_stamp;
  wire rxo_valid;
  wire rxo_ready;
  wire [VDL_QPN_W-1:0] rxo_qpn;
  wire [VDL_TICK_W-1:0] rxo_ticks;
  wire [NOW_W-1:0] rxo_stamp;

  vdl_fifo #(
      .WIDTH (NOW_W + VDL_QPN_W + VDL_TMR_CMD_W + VDL_TICK_W),
      .DEPTH (CMD_DEPTH),
      .ADDR_W(CMD_ADDR_W)
  ) u_loss_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_init_done && loss_tmr_valid),
      .in_ready (loss_in_ready),
      .in_data  ({now_tick, loss_tmr_qpn, loss_tmr_cmd, loss_tmr_ticks}),
      .out_valid(loss_valid),
      .out_ready(loss_ready),
      .out_data ({loss_stamp, loss_qpn, loss_cmd, loss_ticks}),
      .count    (loss_count)
  );

  vdl_fifo #(
      .WIDTH (NOW_W + VDL_QPN_W + VDL_TICK_W),
      .DEPTH (CMD_DEPTH),
      .ADDR_W(CMD_ADDR_W)
  ) u_rxo_arm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_init_done && rxo_tmr_arm_valid),
      .in_ready (rxo_in_ready),
      .in_data  ({now_tick, rxo_tmr_arm_qpn, rxo_tmr_arm_ticks}),
      .out_valid(rxo_valid),
      .out_ready(rxo_ready),
      .out_data ({rxo_stamp, rxo_qpn, rxo_ticks}),
      .count    (rxo_count)
  );

  // Requester state and stops
  wire upd_outstanding = ctx_upd_state == VDL_QPS_RTS && ctx_upd_una != ctx_upd_next_psn;
  wire clear_valid = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W] == VDL_QPS_RESET;

  // Wheel
  wire rearm_valid;
  wire rearm_ready;
  wire [VDL_QPN_W-1:0] rearm_qpn;
  wire rearm_rnr;
  wire [VDL_CX_BACKOFF_W-1:0] rearm_backoff;
  wire [NOW_W-1:0] rearm_stamp;
  wire expiry_valid;
  wire expiry_ready;
  wire [VDL_QPN_W-1:0] expiry_qpn;
  wire [OPK_W-1:0] expiry_op;

  vdl_tmr_wheel u_wheel (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (ctx_init_done),
      .now_tick       (now_tick),
      .cfg_rto_max    (host_cfg_rto_max),
      .cfg_rto_init   (host_cfg_rto_init),
      .upd_valid      (ctx_upd_valid),
      .upd_qpn        (ctx_upd_qpn),
      .upd_outstanding(upd_outstanding),
      .stop_valid     (ctx_upd_valid && ctx_upd_to_error),
      .stop_qpn       (ctx_upd_qpn),
      .clear_valid    (clear_valid),
      .clear_qpn      (host_qp_wr_qpn),
      .sq_arm_valid   (sq_tmr_arm_valid),
      .sq_arm_qpn     (sq_tmr_arm_qpn),
      .loss_valid     (loss_valid),
      .loss_ready     (loss_ready),
      .loss_stamp     (loss_stamp),
      .loss_qpn       (loss_qpn),
      .loss_cmd       (loss_cmd),
      .loss_ticks     (loss_ticks),
      .rxo_valid      (rxo_valid),
      .rxo_ready      (rxo_ready),
      .rxo_stamp      (rxo_stamp),
      .rxo_qpn        (rxo_qpn),
      .rxo_ticks      (rxo_ticks),
      .rearm_valid    (rearm_valid),
      .rearm_ready    (rearm_ready),
      .rearm_stamp    (rearm_stamp),
      .rearm_qpn      (rearm_qpn),
      .rearm_rnr      (rearm_rnr),
      .rearm_backoff  (rearm_backoff),
      .expiry_valid   (expiry_valid),
      .expiry_ready   (expiry_ready),
      .expiry_qpn     (expiry_qpn),
      .expiry_op      (expiry_op)
  );

  // Timer ops
  // An op is issued only while the re-arm queue has room for the result of every op in flight.
  reg [REARM_ADDR_W:0] ops_open;
  wire [REARM_ADDR_W:0] rearm_count;
  wire [REARM_ADDR_W:0] rearm_claimed = ops_open + rearm_count;
  wire op_issue = tmr_ctx_req_valid && ctx_tmr_req_ready;

  assign tmr_ctx_req_valid = expiry_valid && rearm_claimed != REARM_FULL;
  assign tmr_ctx_req_qpn = expiry_qpn;
  assign tmr_ctx_req_op = expiry_op == OPK_RTO ? VDL_OP_TMR_RTO :
      expiry_op == OPK_RNR ? VDL_OP_TMR_RNR : VDL_OP_TMR_ACK;
  assign tmr_ctx_req_arg = {VDL_CTX_ARG_W{1'b0}};
  assign tmr_ctx_req_tag = {VDL_TAG_W{1'b0}};
  assign expiry_ready = op_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_open <= {(REARM_ADDR_W + 1) {1'b0}};
    end else if (op_issue && !ctx_tmr_rsp_valid) begin
      ops_open <= ops_open + 1'b1;
    end else if (ctx_tmr_rsp_valid && !op_issue) begin
      ops_open <= ops_open - 1'b1;
    end
  end

  // Results
  wire rsp_fired = ctx_tmr_rsp_res[VDL_R_TMR_FIRED];
  wire rsp_rto = ctx_tmr_rsp_valid && ctx_tmr_rsp_op == VDL_OP_TMR_RTO;
  wire rsp_rnr = ctx_tmr_rsp_valid && ctx_tmr_rsp_op == VDL_OP_TMR_RNR;
  wire rsp_ack = ctx_tmr_rsp_valid && ctx_tmr_rsp_op == VDL_OP_TMR_ACK;
  wire rsp_rearm = (rsp_rto || rsp_rnr) && rsp_fired && !ctx_tmr_rsp_res[VDL_R_TMR_TO_ERROR] &&
      ctx_tmr_rsp_res[VDL_R_TMR_OUTSTANDING];

  vdl_fifo #(
      .WIDTH (NOW_W + VDL_QPN_W + 1 + VDL_CX_BACKOFF_W),
      .DEPTH (REARM_DEPTH),
      .ADDR_W(REARM_ADDR_W)
  ) u_rearm (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_rearm),
      .in_ready(rearm_in_ready),
      .in_data({
        now_tick, ctx_tmr_rsp_qpn, rsp_rnr, ctx_tmr_rsp_res[VDL_R_TMR_BACKOFF_LSB+:VDL_CX_BACKOFF_W]
      }),
      .out_valid(rearm_valid),
      .out_ready(rearm_ready),
      .out_data({rearm_stamp, rearm_qpn, rearm_rnr, rearm_backoff}),
      .count(rearm_count)
  );

  // ACK requests and counter events
  reg ackq_valid;
  reg [VDL_QPN_W-1:0] ackq_qpn;
  reg evt_valid;
  reg [VDL_QPN_W-1:0] evt_qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ackq_valid <= 1'b0;
      ackq_qpn <= {VDL_QPN_W{1'b0}};
      evt_valid <= 1'b0;
      evt_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      ackq_valid <= rsp_ack && ctx_tmr_rsp_res[VDL_R_TMR_ACK_QUEUE];
      evt_valid  <= rsp_rto && rsp_fired;
      if (rsp_ack) begin
        ackq_qpn <= ctx_tmr_rsp_qpn;
      end
      if (rsp_rto) begin
        evt_qpn <= ctx_tmr_rsp_qpn;
      end
    end
  end

  assign tmr_loss_ackq_valid = ackq_valid;
  assign tmr_loss_ackq_qpn = ackq_qpn;
  assign tmr_obs_evt_valid = evt_valid;
  assign tmr_obs_evt_id = VDL_EVT_TIMEOUT;
  assign tmr_obs_evt_qpn = evt_qpn;
  assign tmr_obs_evt_bytes = {VDL_CHARGE_W{1'b0}};

endmodule
