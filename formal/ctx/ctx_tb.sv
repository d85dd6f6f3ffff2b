// Random ops on eight QPs for ctx_check in the simulator
module ctx_tb #(
    parameter CYCLES = 20000
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"

  localparam QPS = 8;
  localparam INDEX_W = VDL_POOL_BLOCK_W - 1;

  logic clk;
  logic rst_n;
  logic [VDL_TS_W-1:0] now;
  logic [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] pool_resv;
  logic [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] pool_limit;
  logic host_valid;
  logic [VDL_QPN_W-1:0] host_qpn;
  logic [VDL_OP_W-1:0] host_op;
  logic [VDL_CTX_ARG_W-1:0] host_arg;
  logic [2:0] err_valid;
  logic [3*VDL_QPN_W-1:0] err_qpn;
  logic [3*VDL_ST_W-1:0] err_cause;
  logic [3:0] req_valid;
  logic [4*VDL_QPN_W-1:0] req_qpn;
  logic [4*VDL_OP_W-1:0] req_op;
  logic [4*VDL_CTX_ARG_W-1:0] req_arg;
  logic [4*VDL_TAG_W-1:0] req_tag;
  logic snap_valid;
  logic [VDL_QPN_W-1:0] snap_qpn;
  logic [1:0] drained_valid;
  logic [2*VDL_QPN_W-1:0] drained_qpn;
  logic [VDL_QPN_W-1:0] track_qpn;
  logic track_bank;
  logic [INDEX_W-1:0] track_index;

  // Client 0 is receive, 1 ACK, 2 timer and 3 transmit.
  ctx_check u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tmr_now_ts           (now),
      .host_cfg_pool_resv   (pool_resv),
      .host_cfg_pool_limit  (pool_limit),
      .host_ctx_req_valid   (host_valid),
      .host_ctx_req_qpn     (host_qpn),
      .host_ctx_req_op      (host_op),
      .host_ctx_req_arg     (host_arg),
      .dma_ctx_err_valid    (err_valid[0]),
      .dma_ctx_err_qpn      (err_qpn[0+:VDL_QPN_W]),
      .dma_ctx_err_cause    (err_cause[0+:VDL_ST_W]),
      .sq_ctx_err_valid     (err_valid[1]),
      .sq_ctx_err_qpn       (err_qpn[VDL_QPN_W+:VDL_QPN_W]),
      .sq_ctx_err_cause     (err_cause[VDL_ST_W+:VDL_ST_W]),
      .host_ctx_err_valid   (err_valid[2]),
      .host_ctx_err_qpn     (err_qpn[2*VDL_QPN_W+:VDL_QPN_W]),
      .host_ctx_err_cause   (err_cause[2*VDL_ST_W+:VDL_ST_W]),
      .sq_ctx_req_valid     (req_valid[3]),
      .sq_ctx_req_qpn       (req_qpn[3*VDL_QPN_W+:VDL_QPN_W]),
      .sq_ctx_req_op        (req_op[3*VDL_OP_W+:VDL_OP_W]),
      .sq_ctx_req_arg       (req_arg[3*VDL_CTX_ARG_W+:VDL_CTX_ARG_W]),
      .sq_ctx_req_tag       (req_tag[3*VDL_TAG_W+:VDL_TAG_W]),
      .rxo_ctx_req_valid    (req_valid[0]),
      .rxo_ctx_req_qpn      (req_qpn[0+:VDL_QPN_W]),
      .rxo_ctx_req_op       (req_op[0+:VDL_OP_W]),
      .rxo_ctx_req_arg      (req_arg[0+:VDL_CTX_ARG_W]),
      .rxo_ctx_req_tag      (req_tag[0+:VDL_TAG_W]),
      .loss_ctx_req_valid   (req_valid[1]),
      .loss_ctx_req_qpn     (req_qpn[VDL_QPN_W+:VDL_QPN_W]),
      .loss_ctx_req_op      (req_op[VDL_OP_W+:VDL_OP_W]),
      .loss_ctx_req_arg     (req_arg[VDL_CTX_ARG_W+:VDL_CTX_ARG_W]),
      .loss_ctx_req_tag     (req_tag[VDL_TAG_W+:VDL_TAG_W]),
      .tmr_ctx_req_valid    (req_valid[2]),
      .tmr_ctx_req_qpn      (req_qpn[2*VDL_QPN_W+:VDL_QPN_W]),
      .tmr_ctx_req_op       (req_op[2*VDL_OP_W+:VDL_OP_W]),
      .tmr_ctx_req_arg      (req_arg[2*VDL_CTX_ARG_W+:VDL_CTX_ARG_W]),
      .tmr_ctx_req_tag      (req_tag[2*VDL_TAG_W+:VDL_TAG_W]),
      .obs_ctx_snap_valid   (snap_valid),
      .obs_ctx_snap_qpn     (snap_qpn),
      .sq_ctx_drained_valid (drained_valid[0]),
      .sq_ctx_drained_qpn   (drained_qpn[0+:VDL_QPN_W]),
      .rxo_ctx_drained_valid(drained_valid[1]),
      .rxo_ctx_drained_qpn  (drained_qpn[VDL_QPN_W+:VDL_QPN_W]),
      .track_qpn            (track_qpn),
      .track_bank           (track_bank),
      .track_index          (track_index)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) now <= now + 1'b1;

  // Activity, so a quiet run shows in the log
  int allocations;
  int tracked_allocations;
  int tracked_reads;

  always @(posedge clk) begin
    if (rst_n && u_check.alloc) allocations <= allocations + 1;
    if (rst_n && u_check.track_alloc) tracked_allocations <= tracked_allocations + 1;
    if (rst_n && u_check.track_entry_read) tracked_reads <= tracked_reads + 1;
  end

  function automatic logic [VDL_QPN_W-1:0] any_qp();
    any_qp = VDL_QPN_W'($urandom_range(QPS - 1));
  endfunction

  // Modify QP: a state change, and at setup the pool cap of two blocks
  function automatic logic [VDL_CTX_ARG_W-1:0] modify_arg(input logic [VDL_QPS_W-1:0] target);
    modify_arg = '0;
    modify_arg[VDL_A_MQ_MASK_LSB+VDL_MQ_STATE] = 1'b1;
    modify_arg[VDL_A_MQ_STATE_LSB+:VDL_QPS_W] = target;
    if (target == VDL_QPS_INIT) begin
      modify_arg[VDL_A_MQ_MASK_LSB+VDL_MQ_BASIC] = 1'b1;
      modify_arg[VDL_A_MQ_POOL_CAP_LSB+:2] = 2'd2;
      modify_arg[VDL_A_MQ_CLASS_LSB+:VDL_CLASS_W] = VDL_CLASS_W'($urandom_range(1));
    end
  endfunction

  // Receive request: half in sequence per QP, the rest anywhere in the first 300 PSNs, so
  // packets are expected, ahead or duplicate and the window moves across both banks
  logic [VDL_PSN_W-1:0] next_psn[QPS];

  function automatic logic [VDL_CTX_ARG_W-1:0] receive_arg(input logic [VDL_QPN_W-1:0] qpn);
    receive_arg = '0;
    if ($urandom_range(1)) begin
      receive_arg[VDL_A_RX_PSN_LSB+:VDL_PSN_W] = next_psn[qpn];
      next_psn[qpn] = next_psn[qpn] + 1'b1;
    end else begin
      receive_arg[VDL_A_RX_PSN_LSB+:VDL_PSN_W] = next_psn[qpn] + VDL_PSN_W'($urandom_range(200));
    end
    receive_arg[VDL_A_RX_CHECK_OK] = $urandom_range(99) != 0;
    receive_arg[VDL_A_RX_ACK_REQ] = $urandom_range(1);
  endfunction

  function automatic logic [VDL_CTX_ARG_W-1:0] random_arg();
    for (int word = 0; word < VDL_CTX_ARG_W / 32; word++) random_arg[32*word+:32] = $urandom;
  endfunction

  initial begin
    logic [VDL_QPS_W-1:0] target;

    rst_n         = 1'b0;
    now           = '0;
    allocations   = 0;
    tracked_allocations = 0;
    tracked_reads = 0;
    pool_resv     = '0;
    pool_limit    = '1;
    host_valid    = 1'b0;
    err_valid     = '0;
    req_valid     = '0;
    snap_valid    = 1'b0;
    drained_valid = '0;
    track_qpn     = any_qp();
    for (int qp = 0; qp < QPS; qp++) next_psn[qp] = '0;
    track_bank    = 1'b0;
    track_index   = INDEX_W'($urandom_range(1));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // A request stays until it is taken, as the handshake rules require.
      if (!host_valid || u_check.ctx_host_req_ready) begin
        host_valid = $urandom_range(3) == 0;
        host_qpn   = any_qp();
        host_op    = VDL_OP_MT_MODIFY;
        case ($urandom_range(39))
          0: target = VDL_QPS_ERROR;
          1: target = VDL_QPS_RESET;
          2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13: target = VDL_QPS_INIT;
          14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26: target = VDL_QPS_RTR;
          default: target = VDL_QPS_RTS;
        endcase
        host_arg = modify_arg(target);
        if ($urandom_range(7) == 0) host_op = VDL_OP_MT_QUERY;
        if (target == VDL_QPS_RESET) next_psn[host_qpn] = '0;
      end

      if (!req_valid[0] || u_check.ctx_rxo_req_ready) begin
        req_valid[0] = $urandom_range(1);
        req_qpn[0+:VDL_QPN_W] = any_qp();
        req_op[0+:VDL_OP_W] = $urandom_range(7) == 0 ? VDL_OP_ACK_BUILD : VDL_OP_RX_REQ;
        req_arg[0+:VDL_CTX_ARG_W] = receive_arg(req_qpn[0+:VDL_QPN_W]);
        req_tag[0+:VDL_TAG_W] = VDL_TAG_W'($urandom);
      end

      for (int client = 1; client < 4; client++) begin
        if (!req_valid[client] || (client == 1 ? u_check.ctx_loss_req_ready :
                                   client == 2 ? u_check.ctx_tmr_req_ready :
                                   u_check.ctx_sq_req_ready)) begin
          req_valid[client] = $urandom_range(19) == 0;
          req_qpn[client*VDL_QPN_W+:VDL_QPN_W] = any_qp();
          req_op[client*VDL_OP_W+:VDL_OP_W] = VDL_OP_W'($urandom_range(11));
          req_arg[client*VDL_CTX_ARG_W+:VDL_CTX_ARG_W] = random_arg();
          req_tag[client*VDL_TAG_W+:VDL_TAG_W] = VDL_TAG_W'($urandom);
        end
      end

      if (!snap_valid || u_check.ctx_obs_snap_ready) begin
        snap_valid = $urandom_range(49) == 0;
        snap_qpn   = any_qp();
      end

      for (int source = 0; source < 3; source++) begin
        if (!err_valid[source] || (source == 0 ? u_check.ctx_dma_err_ready :
                                   source == 1 ? u_check.ctx_sq_err_ready :
                                   u_check.ctx_host_err_ready)) begin
          err_valid[source] = $urandom_range(1999) == 0;
          err_qpn[source*VDL_QPN_W+:VDL_QPN_W] = any_qp();
          err_cause[source*VDL_ST_W+:VDL_ST_W] = VDL_ST_AXI_ERROR;
        end
      end

      drained_valid = {$urandom_range(9) == 0, $urandom_range(9) == 0};
      drained_qpn   = {any_qp(), any_qp()};

      if ($urandom_range(9999) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    $display("ctx_tb: %0d cycles, %0d ops on QP %0d, %0d block allocations, %0d of block %0d in bank %0d",
             CYCLES, tracked_reads, track_qpn, allocations, tracked_allocations, track_index,
             track_bank);
    $finish;
  end

endmodule
