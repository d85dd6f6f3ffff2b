// Per-QP receive tables: configuration copied from modify QP, RQ producer index and error flags
module vdl_rxo_qp (
    clk,
    rst_n,
    sweep_done,
    sweep_qpn,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    db_valid,
    db_qpn,
    db_pi,
    db_ready,
    upd_valid,
    upd_qpn,
    upd_to_error,
    upd_una,
    upd_next_psn,
    lookup_valid,
    lookup_qpn,
    lookup_qpn_i1,
    pd_i1,
    mtu_i1,
    cq_i1,
    rq_base_i1,
    rq_log_i1,
    pi_i1,
    err_i1,
    flush_rd_valid,
    flush_rd_qpn,
    flush_pi,
    flush_cq,
    flush_found,
    flush_qpn,
    flush_take,
    op_qpn,
    op_err,
    fetch_qpn,
    fetch_err,
    read_qpn,
    read_err,
    place_qpn,
    place_halt,
    window_rd_en,
    window_rd_qpn,
    window_una,
    window_span,
    report_qpn,
    report_due,
    report_take,
    qp_reset
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BASIC_W = VDL_MTU_W + VDL_CQ_W;
  localparam RQ_W = VDL_ADDR_W + VDL_RING_LOG_W;

  input wire clk;
  input wire rst_n;
  output reg sweep_done;
  output reg [VDL_QPN_W-1:0] sweep_qpn;

  // Modify QP copy
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state, basic, PD and RQ words belong to the receive side.
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // RQ doorbells
  input wire db_valid;
  input wire [VDL_QPN_W-1:0] db_qpn;
  input wire [VDL_WQE_IDX_W-1:0] db_pi;
  output wire db_ready;

  // Error transitions
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire upd_to_error;
  input wire [VDL_PSN_W-1:0] upd_una;
  input wire [VDL_PSN_W-1:0] upd_next_psn;

  // Packet lookup
  input wire lookup_valid;
  input wire [VDL_QPN_W-1:0] lookup_qpn;
  input wire [VDL_QPN_W-1:0] lookup_qpn_i1;
  output wire [VDL_PD_W-1:0] pd_i1;
  output wire [VDL_MTU_W-1:0] mtu_i1;
  output wire [VDL_CQ_W-1:0] cq_i1;
  output wire [VDL_ADDR_W-1:0] rq_base_i1;
  output wire [VDL_RING_LOG_W-1:0] rq_log_i1;
  output wire [VDL_WQE_IDX_W-1:0] pi_i1;
  output wire err_i1;

  // Flush
  input wire flush_rd_valid;
  input wire [VDL_QPN_W-1:0] flush_rd_qpn;
  output wire [VDL_WQE_IDX_W-1:0] flush_pi;
  output wire [VDL_CQ_W-1:0] flush_cq;
  output wire flush_found;
  output wire [VDL_QPN_W-1:0] flush_qpn;
  input wire flush_take;

  // Error checks for op-less packets and receive WQE fetches
  input wire [VDL_QPN_W-1:0] op_qpn;
  output wire op_err;
  input wire [VDL_QPN_W-1:0] fetch_qpn;
  output wire fetch_err;
  input wire [VDL_QPN_W-1:0] read_qpn;
  output wire read_err;

  // Error check for placement writes, which also sees an error reported in this cycle
  input wire [VDL_QPN_W-1:0] place_qpn;
  output wire place_halt;

  // Requester window, UNA and the PSNs sent beyond it, for READ responses
  input wire window_rd_en;
  input wire [VDL_QPN_W-1:0] window_rd_qpn;
  output wire [VDL_PSN_W-1:0] window_una;
  output wire [VDL_PSN_W-1:0] window_span;

  // Drain reports
  input wire [VDL_QPN_W-1:0] report_qpn;
  output wire report_due;
  input wire report_take;

  // Modify QP to RESET
  output wire qp_reset;

  reg [VDL_NUM_QP-1:0] err_flag;
  reg [VDL_NUM_QP-1:0] flush_pending;
  reg [VDL_NUM_QP-1:0] drain_due;
  // The other fields of these words belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_AXIL_DATA_W-1:0] basic_word;
  wire [VDL_AXIL_DATA_W-1:0] state_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_basic;
  wire wr_pd;
  wire wr_rq;
  wire to_reset;
  wire pi_clear;
  wire pi_wr_en;
  wire [VDL_QPN_W-1:0] pi_wr_addr;
  wire [VDL_WQE_IDX_W-1:0] pi_wr_data;
  wire [VDL_QPN_W-1:0] wr_qpn;
  wire [BASIC_W-1:0] basic_i1;
  wire [BASIC_W-1:0] basic_wr_data;
  // A flush needs the CQ only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BASIC_W-1:0] flush_basic;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RQ_W-1:0] rq_i1;
  wire db_fire;
  wire window_wr_en;
  wire [2*VDL_PSN_W-1:0] window_wr_data;
  wire [2*VDL_PSN_W-1:0] window_rd_data;

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done <= 1'b0;
      sweep_qpn  <= {VDL_QPN_W{1'b0}};
    end else if (!sweep_done) begin
      sweep_qpn <= sweep_qpn + 1'b1;
      if (&sweep_qpn) sweep_done <= 1'b1;
    end
  end

  // Modify QP fields
  assign basic_word = host_qp_wr_arg[VDL_MQ_ARG_BASIC*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  assign state_word = host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  assign wr_basic = !sweep_done || (host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_BASIC]);
  assign wr_pd = !sweep_done || (host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_BASIC]);
  assign wr_rq = !sweep_done || (host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_RQ]);
  assign to_reset = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      state_word[VDL_QPS_W-1:0] == VDL_QPS_RESET;
  assign qp_reset = to_reset;
  assign wr_qpn = sweep_done ? host_qp_wr_qpn : sweep_qpn;
  assign basic_wr_data = sweep_done ? {basic_word[VDL_MQ_RECV_CQ_LSB+:VDL_CQ_W],
                                       basic_word[VDL_MQ_MTU_LSB+:VDL_MTU_W]} : {BASIC_W{1'b0}};

  vdl_ram_1r1w #(
      .WIDTH (BASIC_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_basic (
      .clk    (clk),
      .wr_en  (wr_basic),
      .wr_addr(wr_qpn),
      .wr_data(basic_wr_data),
      .rd_en  (lookup_valid),
      .rd_addr(lookup_qpn),
      .rd_data(basic_i1)
  );

  // Receive CQ for flush completions
  vdl_ram_1r1w #(
      .WIDTH (BASIC_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_flush_basic (
      .clk    (clk),
      .wr_en  (wr_basic),
      .wr_addr(wr_qpn),
      .wr_data(basic_wr_data),
      .rd_en  (flush_rd_valid),
      .rd_addr(flush_rd_qpn),
      .rd_data(flush_basic)
  );

  assign flush_cq = flush_basic[VDL_MTU_W+:VDL_CQ_W];

  // The PD word is written with the basic word, as modify QP changes both only in RESET or INIT.
  vdl_ram_1r1w #(
      .WIDTH (VDL_PD_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_pd (
      .clk(clk),
      .wr_en(wr_pd),
      .wr_addr(wr_qpn),
      .wr_data(sweep_done ? host_qp_wr_arg[VDL_MQ_ARG_PD*VDL_AXIL_DATA_W+:VDL_PD_W] :
                            {VDL_PD_W{1'b0}}),
      .rd_en(lookup_valid),
      .rd_addr(lookup_qpn),
      .rd_data(pd_i1)
  );

  vdl_ram_1r1w #(
      .WIDTH (RQ_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_rq (
      .clk(clk),
      .wr_en(wr_rq),
      .wr_addr(wr_qpn),
      .wr_data(sweep_done ? {host_qp_wr_arg[VDL_MQ_ARG_RQ_LOG*VDL_AXIL_DATA_W+:VDL_RING_LOG_W],
                             host_qp_wr_arg[VDL_MQ_ARG_RQ_BASE_HI*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W],
                             host_qp_wr_arg[VDL_MQ_ARG_RQ_BASE_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W]} :
                            {RQ_W{1'b0}}),
      .rd_en(lookup_valid),
      .rd_addr(lookup_qpn),
      .rd_data(rq_i1)
  );

  assign mtu_i1 = basic_i1[VDL_MTU_W-1:0];
  assign cq_i1 = basic_i1[VDL_MTU_W+:VDL_CQ_W];
  assign rq_base_i1 = rq_i1[VDL_ADDR_W-1:0];
  assign rq_log_i1 = rq_i1[VDL_ADDR_W+:VDL_RING_LOG_W];

  // Producer index, one copy for packets and one for flushes
  // A new RQ or a move to RESET clears the producer index, and that write wins over a doorbell
  // in the same cycle.
  assign pi_clear = wr_rq || to_reset;
  assign db_ready = sweep_done && !pi_clear;
  assign db_fire = db_valid && db_ready;
  assign pi_wr_en = pi_clear || db_fire;
  assign pi_wr_addr = pi_clear ? wr_qpn : db_qpn;
  assign pi_wr_data = pi_clear ? {VDL_WQE_IDX_W{1'b0}} : db_pi;

  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_pi (
      .clk    (clk),
      .wr_en  (pi_wr_en),
      .wr_addr(pi_wr_addr),
      .wr_data(pi_wr_data),
      .rd_en  (lookup_valid),
      .rd_addr(lookup_qpn),
      .rd_data(pi_i1)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_flush_pi (
      .clk    (clk),
      .wr_en  (pi_wr_en),
      .wr_addr(pi_wr_addr),
      .wr_data(pi_wr_data),
      .rd_en  (flush_rd_valid),
      .rd_addr(flush_rd_qpn),
      .rd_data(flush_pi)
  );

  // Error flags and flush requests
  // A doorbell on a QP in error asks for another flush, so late receive WQEs also complete.
  // Only the first flush after the error is reported as drained.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_flag <= {VDL_NUM_QP{1'b0}};
      flush_pending <= {VDL_NUM_QP{1'b0}};
      drain_due <= {VDL_NUM_QP{1'b0}};
    end else begin
      if (flush_take) flush_pending[flush_qpn] <= 1'b0;
      if (report_take) drain_due[report_qpn] <= 1'b0;
      if (db_fire && err_flag[db_qpn]) flush_pending[db_qpn] <= 1'b1;
      if (to_reset) begin
        err_flag[host_qp_wr_qpn] <= 1'b0;
        flush_pending[host_qp_wr_qpn] <= 1'b0;
        drain_due[host_qp_wr_qpn] <= 1'b0;
      end
      if (upd_valid && upd_to_error) begin
        err_flag[upd_qpn] <= 1'b1;
        flush_pending[upd_qpn] <= 1'b1;
        drain_due[upd_qpn] <= 1'b1;
      end
    end
  end

  assign err_i1 = err_flag[lookup_qpn_i1];
  assign op_err = err_flag[op_qpn];
  assign fetch_err = err_flag[fetch_qpn];
  assign read_err = err_flag[read_qpn];
  assign report_due = drain_due[report_qpn];
  assign place_halt = err_flag[place_qpn] || (upd_valid && upd_to_error && upd_qpn == place_qpn);

  // Requester window copy
  // Every context update carries UNA and the next PSN, so the copy follows each change of them.
  assign window_wr_en = !sweep_done || upd_valid;
  assign window_wr_data = sweep_done ? {upd_next_psn - upd_una, upd_una} : {(2 * VDL_PSN_W) {1'b0}};

  vdl_ram_1r1w #(
      .WIDTH (2 * VDL_PSN_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_window (
      .clk    (clk),
      .wr_en  (window_wr_en),
      .wr_addr(sweep_done ? upd_qpn : sweep_qpn),
      .wr_data(window_wr_data),
      .rd_en  (window_rd_en),
      .rd_addr(window_rd_qpn),
      .rd_data(window_rd_data)
  );

  assign window_una  = window_rd_data[VDL_PSN_W-1:0];
  assign window_span = window_rd_data[VDL_PSN_W+:VDL_PSN_W];

  vdl_pri_enc #(
      .N(VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_flush_pick (
      .vec  (flush_pending),
      .found(flush_found),
      .index(flush_qpn)
  );

endmodule
