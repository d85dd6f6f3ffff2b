// ACK scheduling and building, received ACK processing and the RTT estimate.
// QPs that owe an ACK wait in a FIFO until vdl_sched grants an ACK slot; each grant runs an ACK
// build op, and an ACK or NAK result becomes one frame request to vdl_txb. Received ACKs, NAKs
// and placed READ responses run ACK ops, whose results drive the RTT estimate and the QP's timer.
module vdl_loss (
    clk,
    rst_n,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_cfg_rto_min,
    host_cfg_rto_max,
    host_cfg_rto_init,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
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
    loss_sched_ack_req,
    sched_loss_ack_grant,
    loss_txb_ack_valid,
    loss_txb_ack_qpn,
    loss_txb_ack_opcode,
    loss_txb_ack_syndrome,
    loss_txb_ack_psn,
    loss_txb_ack_msn,
    loss_txb_ack_echo_ts,
    loss_txb_ack_sack,
    loss_txb_ack_class,
    txb_loss_ack_ready,
    rxp_loss_pkt_valid,
    rxp_loss_pkt_qpn,
    rxp_loss_pkt_opcode,
    rxp_loss_pkt_syndrome,
    rxp_loss_pkt_psn,
    rxp_loss_pkt_msn,
    rxp_loss_pkt_echo_ts,
    rxp_loss_pkt_sack,
    loss_rxp_pkt_ready,
    rxo_loss_ackq_valid,
    rxo_loss_ackq_qpn,
    tmr_loss_ackq_valid,
    tmr_loss_ackq_qpn,
    ctx_loss_ackq_valid,
    ctx_loss_ackq_qpn,
    rxo_loss_park_valid,
    rxo_loss_park_qpn,
    rxo_loss_job_freed,
    rxo_loss_job_released,
    rxo_loss_rdresp_valid,
    rxo_loss_rdresp_qpn,
    rxo_loss_rdresp_psn,
    rxo_loss_rdresp_echo_ts,
    loss_rxo_rdresp_ready,
    loss_tmr_valid,
    loss_tmr_qpn,
    loss_tmr_cmd,
    loss_tmr_ticks,
    loss_obs_mark_valid,
    loss_obs_mark_qpn,
    loss_obs_mark_cause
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
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  input wire tmr_tick;

  // Global configuration
  input wire [VDL_TICK_W-1:0] host_cfg_rto_min;
  input wire [VDL_TICK_W-1:0] host_cfg_rto_max;
  input wire [VDL_TICK_W-1:0] host_cfg_rto_init;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the new state is read
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK client
  output wire loss_ctx_req_valid;
  output wire [VDL_QPN_W-1:0] loss_ctx_req_qpn;
  output wire [VDL_OP_W-1:0] loss_ctx_req_op;
  output wire [VDL_CTX_ARG_W-1:0] loss_ctx_req_arg;
  output wire [VDL_TAG_W-1:0] loss_ctx_req_tag;
  input wire ctx_loss_req_ready;
  input wire ctx_loss_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_loss_rsp_qpn;
  input wire [VDL_OP_W-1:0] ctx_loss_rsp_op;
  /* verilator lint_off UNUSEDSIGNAL */  // the result flags already say what the op did
  input wire ctx_loss_rsp_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_CTX_RES_W-1:0] ctx_loss_rsp_res;
  /* verilator lint_off UNUSEDSIGNAL */  // results return in request order
  input wire [VDL_TAG_W-1:0] ctx_loss_rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Context updates
  /* verilator lint_off UNUSEDSIGNAL */  // the ACK ops report everything needed here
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
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK slots
  output wire loss_sched_ack_req;
  input wire sched_loss_ack_grant;

  // ACK and NAK frames
  output wire loss_txb_ack_valid;
  output wire [VDL_QPN_W-1:0] loss_txb_ack_qpn;
  output wire [VDL_OPC_W-1:0] loss_txb_ack_opcode;
  output wire [VDL_SYN_W-1:0] loss_txb_ack_syndrome;
  output wire [VDL_PSN_W-1:0] loss_txb_ack_psn;
  output wire [VDL_MSN_W-1:0] loss_txb_ack_msn;
  output wire [VDL_TS_W-1:0] loss_txb_ack_echo_ts;
  output wire [VDL_WINDOW-1:0] loss_txb_ack_sack;
  output wire [VDL_CLASS_W-1:0] loss_txb_ack_class;
  input wire txb_loss_ack_ready;

  // Received ACKs
  input wire rxp_loss_pkt_valid;
  input wire [VDL_QPN_W-1:0] rxp_loss_pkt_qpn;
  input wire [VDL_OPC_W-1:0] rxp_loss_pkt_opcode;
  input wire [VDL_SYN_W-1:0] rxp_loss_pkt_syndrome;
  input wire [VDL_PSN_W-1:0] rxp_loss_pkt_psn;
  /* verilator lint_off UNUSEDSIGNAL */  // the requester keeps no use for the peer's MSN
  input wire [VDL_MSN_W-1:0] rxp_loss_pkt_msn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_TS_W-1:0] rxp_loss_pkt_echo_ts;
  input wire [VDL_WINDOW-1:0] rxp_loss_pkt_sack;
  output wire loss_rxp_pkt_ready;

  // ACK requests
  input wire rxo_loss_ackq_valid;
  input wire [VDL_QPN_W-1:0] rxo_loss_ackq_qpn;
  input wire tmr_loss_ackq_valid;
  input wire [VDL_QPN_W-1:0] tmr_loss_ackq_qpn;
  input wire ctx_loss_ackq_valid;
  input wire [VDL_QPN_W-1:0] ctx_loss_ackq_qpn;

  // Job-full NAKs held for a READ job
  input wire rxo_loss_park_valid;
  input wire [VDL_QPN_W-1:0] rxo_loss_park_qpn;
  input wire rxo_loss_job_freed;
  /* verilator lint_off UNUSEDSIGNAL */  // a returned reservation frees no job
  input wire rxo_loss_job_released;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ responses
  input wire rxo_loss_rdresp_valid;
  input wire [VDL_QPN_W-1:0] rxo_loss_rdresp_qpn;
  input wire [VDL_PSN_W-1:0] rxo_loss_rdresp_psn;
  input wire [VDL_TS_W-1:0] rxo_loss_rdresp_echo_ts;
  output wire loss_rxo_rdresp_ready;

  // Timer commands
  output wire loss_tmr_valid;
  output wire [VDL_QPN_W-1:0] loss_tmr_qpn;
  output wire [VDL_TMR_CMD_W-1:0] loss_tmr_cmd;
  output wire [VDL_TICK_W-1:0] loss_tmr_ticks;

  // Retransmission marks
  output reg loss_obs_mark_valid;
  output reg [VDL_QPN_W-1:0] loss_obs_mark_qpn;
  output reg [VDL_RETX_CAUSE_W-1:0] loss_obs_mark_cause;

  localparam FRAME_DEPTH = 8;
  localparam FRAME_ADDR_W = 3;
  localparam FLIGHT_DEPTH = 8;
  localparam FLIGHT_ADDR_W = 3;
  localparam FRAME_W = VDL_QPN_W + VDL_OPC_W + VDL_SYN_W + 2 * VDL_PSN_W + VDL_TS_W + VDL_WINDOW +
      VDL_CLASS_W;
  localparam [FRAME_ADDR_W:0] FRAME_FULL = FRAME_DEPTH;
  localparam RECIP_W = 27;
  localparam WAKE_W = 6;
  localparam [WAKE_W-1:0] WAKE_MAX = 32;

  // Occupancy and ready flags that cannot drop in use, kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] bank_in_ready;
  wire [2*VDL_QPN_W-1:0] bank_count;
  wire park_in_ready;
  wire [VDL_QPN_W:0] park_count;
  wire [FRAME_ADDR_W:0] build_count;
  wire build_in_ready;
  wire [FLIGHT_ADDR_W:0] flight_count;
  wire frame_in_ready;
  wire flight_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK requests
  // Each QP is queued at most once, because the context only asks for a push when its
  // ACK-pending flag was clear, so 1,024 entries never fill. The FIFO is two banks taken in
  // turn, so pushes from vdl_rxo and vdl_tmr in the same cycle each find a write port. The
  // context's own pushes (NAKs of failed READ responses) share vdl_rxo's port, because both
  // come straight from the write-back of an op and only one op retires per cycle.
  reg push_bank;
  reg pop_bank;
  wire front_push = rxo_loss_ackq_valid || ctx_loss_ackq_valid;
  wire [VDL_QPN_W-1:0] front_qpn = ctx_loss_ackq_valid ? ctx_loss_ackq_qpn : rxo_loss_ackq_qpn;
  wire both_push = front_push && tmr_loss_ackq_valid;
  wire wake_fire;
  wire [VDL_QPN_W-1:0] wake_qpn;
  wire any_push = front_push || tmr_loss_ackq_valid || wake_fire;
  wire [VDL_QPN_W-1:0] first_qpn = front_push ? front_qpn :
      tmr_loss_ackq_valid ? tmr_loss_ackq_qpn : wake_qpn;
  wire [1:0] bank_push;
  wire [2*VDL_QPN_W-1:0] bank_qpn;
  wire [1:0] bank_out_valid;
  wire [2*VDL_QPN_W-1:0] bank_out_qpn;
  wire ackq_out_valid = bank_out_valid[pop_bank];
  wire [VDL_QPN_W-1:0] ackq_out_qpn = pop_bank ? bank_out_qpn[2*VDL_QPN_W-1:VDL_QPN_W] :
      bank_out_qpn[VDL_QPN_W-1:0];
  wire ackq_pop;

  assign bank_push[0] = push_bank ? both_push : any_push;
  assign bank_push[1] = push_bank ? any_push : both_push;
  assign bank_qpn[VDL_QPN_W-1:0] = push_bank ? tmr_loss_ackq_qpn : first_qpn;
  assign bank_qpn[2*VDL_QPN_W-1:VDL_QPN_W] = push_bank ? first_qpn : tmr_loss_ackq_qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_bank <= 1'b0;
      pop_bank  <= 1'b0;
    end else begin
      if (any_push && !both_push) begin
        push_bank <= !push_bank;
      end
      if (ackq_pop) begin
        pop_bank <= !pop_bank;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_ackq
      vdl_fifo_ram #(
          .WIDTH (VDL_QPN_W),
          .DEPTH (VDL_NUM_QP / 2),
          .ADDR_W(VDL_QPN_W - 1)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (bank_push[bank]),
          .in_ready (bank_in_ready[bank]),
          .in_data  (bank_qpn[bank*VDL_QPN_W+:VDL_QPN_W]),
          .out_valid(bank_out_valid[bank]),
          .out_ready(ackq_pop && pop_bank == bank),
          .out_data (bank_out_qpn[bank*VDL_QPN_W+:VDL_QPN_W]),
          .count    (bank_count[bank*VDL_QPN_W+:VDL_QPN_W])
      );
    end
  endgenerate

  // Parked job-full NAKs
  // A QP whose READ request found no job waits here with its ACK-pending flag set, so it is
  // held once and no later request of it queues an ACK. Every job freed by vdl_sq lets one
  // parked QP into the ACK FIFO, in a cycle with no other push. Wake credits are kept up to one
  // per job, so jobs freed while nobody waits still answer the next refusals at once.
  // Reservations that vdl_rxo hands back earn no credit, because no job was freed. An ahead
  // READ request reserves a free job and returns it, so counting returns let one freed job wake
  // several QPs.
  wire park_valid_out;
  reg [WAKE_W-1:0] wake_credit;
  wire [WAKE_W-1:0] wake_sum = wake_credit + {{(WAKE_W - 1) {1'b0}}, rxo_loss_job_freed} -
      {{(WAKE_W - 1) {1'b0}}, wake_fire};

  vdl_fifo_ram #(
      .WIDTH (VDL_QPN_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_park (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rxo_loss_park_valid),
      .in_ready (park_in_ready),
      .in_data  (rxo_loss_park_qpn),
      .out_valid(park_valid_out),
      .out_ready(wake_fire),
      .out_data (wake_qpn),
      .count    (park_count)
  );

  assign wake_fire = park_valid_out && wake_credit != {WAKE_W{1'b0}} && !front_push &&
      !tmr_loss_ackq_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wake_credit <= {WAKE_W{1'b0}};
    else wake_credit <= wake_sum > WAKE_MAX ? WAKE_MAX : wake_sum;
  end

  // ACK slots
  // A grant is only requested while the frame queue has room for every build in flight, so a
  // busy vdl_txb never costs an ACK.
  wire [FRAME_ADDR_W:0] frame_count;
  reg [FRAME_ADDR_W:0] builds_open;
  wire build_done;
  wire [FRAME_ADDR_W:0] frame_claimed = frame_count + builds_open;

  assign loss_sched_ack_req = ctx_init_done && ackq_out_valid && frame_claimed != FRAME_FULL;
  assign ackq_pop = sched_loss_ack_grant && ackq_out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builds_open <= {(FRAME_ADDR_W + 1) {1'b0}};
    end else if (ackq_pop && !build_done) begin
      builds_open <= builds_open + 1'b1;
    end else if (build_done && !ackq_pop) begin
      builds_open <= builds_open - 1'b1;
    end
  end

  wire build_valid;
  wire [VDL_QPN_W-1:0] build_qpn;
  wire build_pop;

  vdl_fifo #(
      .WIDTH (VDL_QPN_W),
      .DEPTH (FRAME_DEPTH),
      .ADDR_W(FRAME_ADDR_W)
  ) u_build (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ackq_pop),
      .in_ready (build_in_ready),
      .in_data  (ackq_out_qpn),
      .out_valid(build_valid),
      .out_ready(build_pop),
      .out_data (build_qpn),
      .count    (build_count)
  );

  // ACK client requests
  // Received frames go first, then READ responses, then builds. Each request's echo timestamp
  // waits in order for its result, which is also what bounds the ops in flight.
  reg req_valid;
  reg [VDL_QPN_W-1:0] req_qpn;
  reg [VDL_OP_W-1:0] req_op;
  reg [VDL_CTX_ARG_W-1:0] req_arg;
  wire flight_in_ready;
  wire [VDL_TS_W-1:0] flight_echo_ts;
  wire load = ctx_init_done && (!req_valid || ctx_loss_req_ready) && flight_in_ready;
  wire take_pkt = load && rxp_loss_pkt_valid;
  wire take_rdresp = load && !rxp_loss_pkt_valid && rxo_loss_rdresp_valid;
  wire take_build = load && !rxp_loss_pkt_valid && !rxo_loss_rdresp_valid && build_valid;
  wire pkt_nak = rxp_loss_pkt_opcode == VDL_OPC_NAK;
  reg [VDL_CTX_ARG_W-1:0] pkt_arg;
  reg [VDL_CTX_ARG_W-1:0] rdresp_arg;

  assign loss_rxp_pkt_ready = take_pkt;
  assign loss_rxo_rdresp_ready = take_rdresp;
  assign build_pop = take_build;

  always @(*) begin
    pkt_arg = {VDL_CTX_ARG_W{1'b0}};
    pkt_arg[VDL_A_ACK_PSN_LSB+:VDL_PSN_W] = rxp_loss_pkt_psn;
    pkt_arg[VDL_A_ACK_ECHO_TS_LSB+:VDL_TS_W] = rxp_loss_pkt_echo_ts;
    pkt_arg[VDL_A_ACK_SYN_LSB+:VDL_SYN_W] = rxp_loss_pkt_syndrome;
    pkt_arg[VDL_A_ACK_SACK_LSB+:VDL_WINDOW] = pkt_nak ? {VDL_WINDOW{1'b0}} : rxp_loss_pkt_sack;
    rdresp_arg = {VDL_CTX_ARG_W{1'b0}};
    rdresp_arg[VDL_A_ACK_PSN_LSB+:VDL_PSN_W] = rxo_loss_rdresp_psn;
    rdresp_arg[VDL_A_ACK_ECHO_TS_LSB+:VDL_TS_W] = rxo_loss_rdresp_echo_ts;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_qpn <= {VDL_QPN_W{1'b0}};
      req_op <= {VDL_OP_W{1'b0}};
      req_arg <= {VDL_CTX_ARG_W{1'b0}};
    end else if (load) begin
      req_valid <= take_pkt || take_rdresp || take_build;
      if (take_pkt) begin
        req_qpn <= rxp_loss_pkt_qpn;
        req_op  <= pkt_nak ? VDL_OP_ACK_NAK : VDL_OP_ACK_ACK;
        req_arg <= pkt_arg;
      end else if (take_rdresp) begin
        req_qpn <= rxo_loss_rdresp_qpn;
        req_op  <= VDL_OP_ACK_RDRESP;
        req_arg <= rdresp_arg;
      end else if (take_build) begin
        req_qpn <= build_qpn;
        req_op  <= VDL_OP_ACK_BUILD;
        req_arg <= {VDL_CTX_ARG_W{1'b0}};
      end
    end
  end

  assign loss_ctx_req_valid = req_valid;
  assign loss_ctx_req_qpn = req_qpn;
  assign loss_ctx_req_op = req_op;
  assign loss_ctx_req_arg = req_arg;
  assign loss_ctx_req_tag = {VDL_TAG_W{1'b0}};

  wire [VDL_TS_W-1:0] take_echo_ts = take_pkt ? rxp_loss_pkt_echo_ts :
      take_rdresp ? rxo_loss_rdresp_echo_ts : {VDL_TS_W{1'b0}};

  vdl_fifo #(
      .WIDTH (VDL_TS_W),
      .DEPTH (FLIGHT_DEPTH),
      .ADDR_W(FLIGHT_ADDR_W)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_pkt || take_rdresp || take_build),
      .in_ready (flight_in_ready),
      .in_data  (take_echo_ts),
      .out_valid(flight_out_valid),
      .out_ready(ctx_loss_rsp_valid),
      .out_data (flight_echo_ts),
      .count    (flight_count)
  );

  // Results
  wire rsp_build = ctx_loss_rsp_valid && ctx_loss_rsp_op == VDL_OP_ACK_BUILD;
  wire rsp_ack = ctx_loss_rsp_valid && ctx_loss_rsp_op != VDL_OP_ACK_BUILD;
  wire [VDL_ACKK_W-1:0] build_kind = ctx_loss_rsp_res[VDL_R_AB_KIND_LSB+:VDL_ACKK_W];
  wire build_nak = build_kind == VDL_ACKK_NAK;
  wire frame_push = rsp_build && build_kind != VDL_ACKK_NONE;

  assign build_done = rsp_build;

  // Marks and their cause, for the retransmission counters
  // An RNR NAK marks nothing itself, but the resend its delay ends with is counted under RNR.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_obs_mark_valid <= 1'b0;
      loss_obs_mark_qpn   <= {VDL_QPN_W{1'b0}};
      loss_obs_mark_cause <= {VDL_RETX_CAUSE_W{1'b0}};
    end else begin
      loss_obs_mark_valid <= rsp_ack &&
          (ctx_loss_rsp_res[VDL_R_ACK_RETX_SET] || ctx_loss_rsp_res[VDL_R_ACK_RNR]);
      if (rsp_ack) begin
        loss_obs_mark_qpn   <= ctx_loss_rsp_qpn;
        loss_obs_mark_cause <= ctx_loss_rsp_res[VDL_R_ACK_RETX_CAUSE_LSB+:VDL_RETX_CAUSE_W];
      end
    end
  end

  // Frames to vdl_txb
  wire [FRAME_W-1:0] frame_in = {
    ctx_loss_rsp_qpn,
    build_nak ? VDL_OPC_NAK : VDL_OPC_ACK,
    build_nak ? ctx_loss_rsp_res[VDL_R_AB_SYN_LSB+:VDL_SYN_W] : VDL_SYN_NONE,
    ctx_loss_rsp_res[VDL_R_AB_PSN_LSB+:VDL_PSN_W],
    ctx_loss_rsp_res[VDL_R_AB_MSN_LSB+:VDL_MSN_W],
    ctx_loss_rsp_res[VDL_R_AB_ECHO_TS_LSB+:VDL_TS_W],
    build_nak ? {VDL_WINDOW{1'b0}} : ctx_loss_rsp_res[VDL_R_AB_SACK_LSB+:VDL_WINDOW],
    ctx_loss_rsp_res[VDL_R_AB_CLASS_LSB+:VDL_CLASS_W]
  };
  wire [FRAME_W-1:0] frame_out;

  vdl_fifo #(
      .WIDTH (FRAME_W),
      .DEPTH (FRAME_DEPTH),
      .ADDR_W(FRAME_ADDR_W)
  ) u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_push),
      .in_ready (frame_in_ready),
      .in_data  (frame_in),
      .out_valid(loss_txb_ack_valid),
      .out_ready(txb_loss_ack_ready),
      .out_data (frame_out),
      .count    (frame_count)
  );

  assign {loss_txb_ack_qpn, loss_txb_ack_opcode, loss_txb_ack_syndrome, loss_txb_ack_psn,
          loss_txb_ack_msn, loss_txb_ack_echo_ts, loss_txb_ack_sack, loss_txb_ack_class} =
      frame_out;

  // Tick length
  wire tick_known;
  wire [VDL_TICK_W-1:0] tick_period;
  wire [RECIP_W-1:0] tick_recip;

  vdl_loss_tick u_tick (
      .clk   (clk),
      .rst_n (rst_n),
      .now_ts(tmr_now_ts),
      .tick  (tmr_tick),
      .known (tick_known),
      .period(tick_period),
      .recip (tick_recip)
  );

  // RTT estimate and timer commands
  // A QP sent back to RESET starts again from the initial timeout.
  wire clear_valid = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W] == VDL_QPS_RESET;

  vdl_loss_rtt u_rtt (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ts      (tmr_now_ts),
      .tick_known  (tick_known),
      .tick_period (tick_period),
      .tick_recip  (tick_recip),
      .cfg_rto_min (host_cfg_rto_min),
      .cfg_rto_max (host_cfg_rto_max),
      .cfg_rto_init(host_cfg_rto_init),
      .clear_valid (clear_valid),
      .clear_qpn   (host_qp_wr_qpn),
      .rsp_valid   (rsp_ack),
      .rsp_qpn     (ctx_loss_rsp_qpn),
      .rsp_res     (ctx_loss_rsp_res),
      .rsp_echo_ts (flight_echo_ts),
      .tmr_valid   (loss_tmr_valid),
      .tmr_qpn     (loss_tmr_qpn),
      .tmr_cmd     (loss_tmr_cmd),
      .tmr_ticks   (loss_tmr_ticks)
  );

endmodule
