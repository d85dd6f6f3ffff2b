// Command engine. A write of CMD runs one command from the staging words: context commands
// go to the maintenance port of vdl_ctx, region and CQ writes wait for their owners to finish,
// and a pacer write is a single pulse. The command holds BUSY until its answer is back and
// then fills CMD_STATUS and the result words. A move to RESET also waits until the CQ path holds
// no CQE of the QP that is still to be written and every doorbell queued ahead of the command
// has been taken, and holds the QP's doorbells written in the meantime.
module vdl_host_cmd #(
    parameter DB_COUNT_W = 7
) (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_addr,
    rd_data,
    busy,
    ctx_req_valid,
    ctx_req_qpn,
    ctx_req_op,
    ctx_req_arg,
    ctx_req_ready,
    ctx_rsp_valid,
    ctx_rsp_res,
    qp_wr_valid,
    qp_wr_qpn,
    qp_wr_mask,
    qp_wr_arg,
    mpt_wr_valid,
    mpt_wr_arg,
    mpt_wr_done,
    mpt_wr_status,
    pacer_valid,
    pacer_qpn,
    pacer_rate,
    pacer_burst,
    cq_cfg_valid,
    cq_cfg_cq,
    cq_cfg_base,
    cq_cfg_log,
    cq_cfg_mod_count,
    cq_cfg_mod_time,
    cq_cfg_irq_enable,
    cq_cfg_done,
    cq_hold_valid,
    cq_hold_qpn,
    cq_hold_clear,
    sq_db_count,
    sq_db_take,
    rq_db_count,
    rq_db_take,
    db_hold_valid,
    db_hold_qpn
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Register access
  input wire wr_en;
  input wire [VDL_AXIL_ADDR_W-1:0] wr_addr;
  input wire [VDL_AXIL_DATA_W-1:0] wr_data;
  input wire [VDL_AXIL_ADDR_W-1:0] rd_addr;
  output reg [VDL_AXIL_DATA_W-1:0] rd_data;
  output reg busy;

  // Maintenance client
  output reg ctx_req_valid;
  output reg [VDL_QPN_W-1:0] ctx_req_qpn;
  output reg [VDL_OP_W-1:0] ctx_req_op;
  output reg [VDL_CTX_ARG_W-1:0] ctx_req_arg;
  input wire ctx_req_ready;
  input wire ctx_rsp_valid;
  input wire [VDL_CTX_RES_W-1:0] ctx_rsp_res;

  // QP table writes
  output reg qp_wr_valid;
  output wire [VDL_QPN_W-1:0] qp_wr_qpn;
  output wire [VDL_MQ_MASK_W-1:0] qp_wr_mask;
  output wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] qp_wr_arg;

  // Region and pacer commands
  output reg mpt_wr_valid;
  output wire [VDL_WR_NUM_ARG*VDL_AXIL_DATA_W-1:0] mpt_wr_arg;
  input wire mpt_wr_done;
  input wire [VDL_CST_W-1:0] mpt_wr_status;
  output reg pacer_valid;
  output wire [VDL_QPN_W-1:0] pacer_qpn;
  output wire [VDL_RATE_W-1:0] pacer_rate;
  output wire [VDL_RATE_W-1:0] pacer_burst;

  // CQ setup
  output reg cq_cfg_valid;
  output wire [VDL_CQ_W-1:0] cq_cfg_cq;
  output wire [VDL_ADDR_W-1:0] cq_cfg_base;
  output wire [VDL_RING_LOG_W-1:0] cq_cfg_log;
  output wire [VDL_TICK_W-1:0] cq_cfg_mod_count;
  output wire [VDL_TICK_W-1:0] cq_cfg_mod_time;
  output wire cq_cfg_irq_enable;
  input wire cq_cfg_done;

  // CQEs of a QP being reset
  output wire cq_hold_valid;
  output wire [VDL_QPN_W-1:0] cq_hold_qpn;
  input wire cq_hold_clear;

  // Doorbells around a reset
  input wire [DB_COUNT_W-1:0] sq_db_count;
  input wire sq_db_take;
  input wire [DB_COUNT_W-1:0] rq_db_count;
  input wire rq_db_take;
  output wire db_hold_valid;
  output wire [VDL_QPN_W-1:0] db_hold_qpn;

  localparam NUM_RES = 5;
  localparam ARG_INDEX_W = $clog2(VDL_CMD_NUM_ARG);
  localparam RES_INDEX_W = $clog2(VDL_CMD_NUM_RES);
  localparam RES_SEL_W = $clog2(NUM_RES);
  localparam [VDL_AXIL_ADDR_W-1:0] ARG_END = VDL_REG_CMD_ARG0 + VDL_CMD_NUM_ARG * 4;
  localparam [VDL_AXIL_ADDR_W-1:0] RES_END = VDL_REG_CMD_RES0 + VDL_CMD_NUM_RES * 4;
  localparam [VDL_AXIL_DATA_W-1:0] RING_LOG_MIN = 32'd1;
  localparam [VDL_AXIL_DATA_W-1:0] RING_LOG_MAX = 32'd12;
  localparam [VDL_AXIL_DATA_W-1:0] CQ_LOG_MAX = 32'd15;
  localparam RES0_CAUSE_LSB = 4;
  localparam RES0_DRAINED = 8;
  localparam RES4_CLASS_LSB = 4;

  // Command states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CTX = 3'd1;
  localparam [STATE_W-1:0] ST_REGION = 3'd2;
  localparam [STATE_W-1:0] ST_CQ = 3'd3;
  localparam [STATE_W-1:0] ST_CQE = 3'd4;

  reg [VDL_AXIL_DATA_W-1:0] args[0:VDL_CMD_NUM_ARG-1];
  reg [VDL_AXIL_DATA_W-1:0] results[0:NUM_RES-1];
  reg [VDL_CST_W-1:0] status;
  reg [STATE_W-1:0] state;
  reg modify;
  reg resetting;
  reg cq_release;
  reg [DB_COUNT_W-1:0] sq_db_ahead;
  reg [DB_COUNT_W-1:0] rq_db_ahead;
  reg [VDL_CTX_ARG_W-1:0] modify_arg;

  wire wr_arg = wr_en && wr_addr >= VDL_REG_CMD_ARG0 && wr_addr < ARG_END;
  wire start = wr_en && wr_addr == VDL_REG_CMD && !busy;
  wire [VDL_CMD_W-1:0] code = wr_data[VDL_CMD_W-1:0];
  // Bits between the fields of the packed argument words are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_AXIL_DATA_W-1:0] basic = args[VDL_MQ_ARG_BASIC];
  wire [VDL_AXIL_DATA_W-1:0] loss = args[VDL_MQ_ARG_LOSS];
  wire [VDL_AXIL_DATA_W-1:0] ack = args[VDL_MQ_ARG_ACK];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_MQ_MASK_W-1:0] mask = args[VDL_MQ_ARG_MASK][VDL_MQ_MASK_W-1:0];
  wire sq_log_bad = args[VDL_MQ_ARG_SQ_LOG] < RING_LOG_MIN || args[VDL_MQ_ARG_SQ_LOG] > RING_LOG_MAX;
  wire rq_log_bad = args[VDL_MQ_ARG_RQ_LOG] < RING_LOG_MIN || args[VDL_MQ_ARG_RQ_LOG] > RING_LOG_MAX;
  wire ring_bad = (mask[VDL_MQ_SQ] && sq_log_bad) || (mask[VDL_MQ_RQ] && rq_log_bad);
  wire cq_log_bad = args[VDL_WC_ARG_LOG] > CQ_LOG_MAX;
  wire to_reset = mask[VDL_MQ_STATE] && args[VDL_MQ_ARG_STATE][VDL_QPS_W-1:0] == VDL_QPS_RESET;
  wire [VDL_CST_W-1:0] rsp_status = ctx_rsp_res[VDL_R_MQ_STATUS_LSB+:VDL_CST_W];

  integer index;

  // Modify operands
  // Every field is packed whatever the mask, because the context applies only masked groups.
  always @(*) begin
    modify_arg = {VDL_CTX_ARG_W{1'b0}};
    modify_arg[VDL_A_MQ_MASK_LSB+:VDL_MQ_MASK_W] = mask;
    modify_arg[VDL_A_MQ_STATE_LSB+:VDL_QPS_W] = args[VDL_MQ_ARG_STATE][VDL_QPS_W-1:0];
    modify_arg[VDL_A_MQ_MTU_LSB+:VDL_MTU_W] = basic[VDL_MQ_MTU_LSB+:VDL_MTU_W];
    modify_arg[VDL_A_MQ_CLASS_LSB+:VDL_CLASS_W] = basic[VDL_MQ_CLASS_LSB+:VDL_CLASS_W];
    modify_arg[VDL_A_MQ_SEND_CQ_LSB+:VDL_CQ_W] = basic[VDL_MQ_SEND_CQ_LSB+:VDL_CQ_W];
    modify_arg[VDL_A_MQ_RECV_CQ_LSB+:VDL_CQ_W] = basic[VDL_MQ_RECV_CQ_LSB+:VDL_CQ_W];
    modify_arg[VDL_A_MQ_POOL_CAP_LSB+:VDL_CX_POOL_CAP_W] =
        basic[VDL_MQ_POOL_CAP_LSB+:VDL_CX_POOL_CAP_W];
    modify_arg[VDL_A_MQ_PD_LSB+:VDL_PD_W] = args[VDL_MQ_ARG_PD][VDL_PD_W-1:0];
    modify_arg[VDL_A_MQ_LOSS_MODE_LSB+:VDL_LOSS_W] = loss[VDL_MQ_LOSS_MODE_LSB+:VDL_LOSS_W];
    modify_arg[VDL_A_MQ_DUPACK_LSB+:VDL_CX_DUPACK_THR_W] = loss[VDL_MQ_DUPACK_LSB+:VDL_CX_DUPACK_THR_W];
    modify_arg[VDL_A_MQ_RETRY_LSB+:VDL_CX_RETRY_LIMIT_W] = loss[VDL_MQ_RETRY_LSB+:VDL_CX_RETRY_LIMIT_W];
    modify_arg[VDL_A_MQ_RNR_LIMIT_LSB+:VDL_CX_RNR_LIMIT_W] =
        loss[VDL_MQ_RNR_LIMIT_LSB+:VDL_CX_RNR_LIMIT_W];
    modify_arg[VDL_A_MQ_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W] =
        loss[VDL_MQ_RNR_DELAY_LSB+:VDL_CX_RNR_DELAY_W];
    modify_arg[VDL_A_MQ_ACK_COUNT_LSB+:VDL_CX_ACK_COUNT_W] = ack[VDL_MQ_ACK_COUNT_LSB+:VDL_CX_ACK_COUNT_W];
    modify_arg[VDL_A_MQ_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W] = ack[VDL_MQ_ACK_TIME_LSB+:VDL_CX_ACK_TIME_W];
    modify_arg[VDL_A_MQ_SEND_PSN_LSB+:VDL_PSN_W] = args[VDL_MQ_ARG_SEND_PSN][VDL_PSN_W-1:0];
    modify_arg[VDL_A_MQ_RECV_PSN_LSB+:VDL_PSN_W] = args[VDL_MQ_ARG_RECV_PSN][VDL_PSN_W-1:0];
    modify_arg[VDL_A_MQ_RING_BAD] = ring_bad;
  end

  // Staging words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < VDL_CMD_NUM_ARG; index = index + 1) begin
        args[index] <= {VDL_AXIL_DATA_W{1'b0}};
      end
    end else if (wr_arg) begin
      args[wr_addr[2+:ARG_INDEX_W]] <= wr_data;
    end
  end

  // Doorbells queued ahead of the command
  // The FIFOs are in order, so the entries ahead are gone once as many have been taken as
  // were queued when the command was written.
  wire db_drained = sq_db_ahead == {DB_COUNT_W{1'b0}} && rq_db_ahead == {DB_COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_db_ahead <= {DB_COUNT_W{1'b0}};
      rq_db_ahead <= {DB_COUNT_W{1'b0}};
    end else if (start) begin
      sq_db_ahead <= sq_db_count - {{(DB_COUNT_W - 1) {1'b0}}, sq_db_take};
      rq_db_ahead <= rq_db_count - {{(DB_COUNT_W - 1) {1'b0}}, rq_db_take};
    end else begin
      if (sq_db_take && sq_db_ahead != {DB_COUNT_W{1'b0}}) sq_db_ahead <= sq_db_ahead - 1'b1;
      if (rq_db_take && rq_db_ahead != {DB_COUNT_W{1'b0}}) rq_db_ahead <= rq_db_ahead - 1'b1;
    end
  end

  // A doorbell of the QP written while the reset is busy waits with its write response, so it
  // counts from index zero on the new ring.
  assign db_hold_valid = busy && resetting;
  assign db_hold_qpn   = ctx_req_qpn;

  // Command sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      busy <= 1'b0;
      status <= VDL_CST_OK;
      modify <= 1'b0;
      resetting <= 1'b0;
      cq_release <= 1'b0;
      ctx_req_valid <= 1'b0;
      ctx_req_qpn <= {VDL_QPN_W{1'b0}};
      ctx_req_op <= {VDL_OP_W{1'b0}};
      ctx_req_arg <= {VDL_CTX_ARG_W{1'b0}};
      qp_wr_valid <= 1'b0;
      mpt_wr_valid <= 1'b0;
      pacer_valid <= 1'b0;
      cq_cfg_valid <= 1'b0;
      for (index = 0; index < NUM_RES; index = index + 1) begin
        results[index] <= {VDL_AXIL_DATA_W{1'b0}};
      end
    end else begin
      qp_wr_valid  <= 1'b0;
      mpt_wr_valid <= 1'b0;
      pacer_valid  <= 1'b0;
      cq_release   <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (start) begin
            ctx_req_qpn <= args[VDL_MQ_ARG_QPN][VDL_QPN_W-1:0];
            resetting   <= code == VDL_CMD_MODIFY_QP && to_reset;
            for (index = 0; index < NUM_RES; index = index + 1) begin
              results[index] <= {VDL_AXIL_DATA_W{1'b0}};
            end
            case (code)
              // The ring sizes live outside the context, so their check goes along as an
              // operand and the context reports it after the state and field checks.
              VDL_CMD_MODIFY_QP: begin
                state <= ST_CTX;
                busy <= 1'b1;
                modify <= 1'b1;
                ctx_req_valid <= 1'b1;
                ctx_req_op <= VDL_OP_MT_MODIFY;
                ctx_req_arg <= modify_arg;
              end
              VDL_CMD_QUERY_QP: begin
                state <= ST_CTX;
                busy <= 1'b1;
                modify <= 1'b0;
                ctx_req_valid <= 1'b1;
                ctx_req_op <= VDL_OP_MT_QUERY;
                ctx_req_arg <= {VDL_CTX_ARG_W{1'b0}};
              end
              VDL_CMD_WRITE_REGION: begin
                state <= ST_REGION;
                busy <= 1'b1;
                mpt_wr_valid <= 1'b1;
              end
              VDL_CMD_WRITE_CQ: begin
                if (cq_log_bad) begin
                  status <= VDL_CST_BAD_ARG;
                end else begin
                  state <= ST_CQ;
                  busy <= 1'b1;
                  cq_cfg_valid <= 1'b1;
                end
              end
              VDL_CMD_SET_PACER: begin
                status <= VDL_CST_OK;
                pacer_valid <= 1'b1;
              end
              default: status <= VDL_CST_BAD_COMMAND;
            endcase
          end
        end

        ST_CTX: begin
          if (ctx_req_ready) ctx_req_valid <= 1'b0;
          // A reset the context has taken waits for the CQEs of the QP that are still in
          // the CQ path, so none of them is written after the command completes.
          if (ctx_rsp_valid) begin
            state <= resetting && rsp_status == VDL_CST_OK ? ST_CQE : ST_IDLE;
            busy <= resetting && rsp_status == VDL_CST_OK;
            status <= rsp_status;
            qp_wr_valid <= modify && rsp_status == VDL_CST_OK && !resetting;
            results[0] <= {
              {(VDL_AXIL_DATA_W - RES0_DRAINED - 1) {1'b0}},
              ctx_rsp_res[VDL_R_MQ_DRAINED],
              ctx_rsp_res[VDL_R_MQ_CAUSE_LSB+:VDL_ST_W],
              {(RES0_CAUSE_LSB - VDL_QPS_W) {1'b0}},
              ctx_rsp_res[VDL_R_MQ_STATE_LSB+:VDL_QPS_W]
            };
            results[1] <= {
              {(VDL_AXIL_DATA_W - VDL_PSN_W) {1'b0}}, ctx_rsp_res[VDL_R_MQ_NEXT_PSN_LSB+:VDL_PSN_W]
            };
            results[2] <= {
              {(VDL_AXIL_DATA_W - VDL_PSN_W) {1'b0}}, ctx_rsp_res[VDL_R_MQ_UNA_LSB+:VDL_PSN_W]
            };
            results[3] <= {
              {(VDL_AXIL_DATA_W - VDL_PSN_W) {1'b0}}, ctx_rsp_res[VDL_R_MQ_EPSN_LSB+:VDL_PSN_W]
            };
            results[4] <= {
              {(VDL_AXIL_DATA_W - RES4_CLASS_LSB - VDL_CLASS_W) {1'b0}},
              ctx_rsp_res[VDL_R_MQ_CLASS_LSB+:VDL_CLASS_W],
              {(RES4_CLASS_LSB - VDL_CX_RETRY_CNT_W) {1'b0}},
              ctx_rsp_res[VDL_R_MQ_RETRY_CNT_LSB+:VDL_CX_RETRY_CNT_W]
            };
          end
        end

        ST_REGION: begin
          if (mpt_wr_done) begin
            state  <= ST_IDLE;
            busy   <= 1'b0;
            status <= mpt_wr_status;
          end
        end

        ST_CQ: begin
          if (cq_cfg_done) begin
            state <= ST_IDLE;
            busy <= 1'b0;
            status <= VDL_CST_OK;
            cq_cfg_valid <= 1'b0;
          end
        end
        // The table write restarts both rings, so every doorbell queued ahead of the command
        // must have been applied before it, and none of them can land on the new ring.
        ST_CQE: begin
          if (cq_hold_clear && db_drained) begin
            state <= ST_IDLE;
            busy <= 1'b0;
            qp_wr_valid <= 1'b1;
            cq_release <= 1'b1;
          end
        end
        default: begin
          state <= ST_IDLE;
          busy  <= 1'b0;
        end
      endcase
    end
  end

  // Read mux
  always @(*) begin
    rd_data = {VDL_AXIL_DATA_W{1'b0}};
    if (rd_addr >= VDL_REG_CMD_ARG0 && rd_addr < ARG_END) begin
      rd_data = args[rd_addr[2+:ARG_INDEX_W]];
    end else if (rd_addr >= VDL_REG_CMD_RES0 && rd_addr < RES_END) begin
      if (rd_addr[2+:RES_INDEX_W] < NUM_RES) rd_data = results[rd_addr[2+:RES_SEL_W]];
    end else if (rd_addr == VDL_REG_CMD_STATUS) begin
      rd_data[VDL_CMD_BUSY_BIT] = busy;
      rd_data[VDL_CST_W-1:0] = status;
    end
  end

  // Command operands
  // The hold lasts into the cycle of the QP table write, in which the receive side learns of the
  // reset, so a CQE it loaded just before that is still caught at the port.
  assign cq_hold_valid = state == ST_CQE || cq_release;
  assign cq_hold_qpn = ctx_req_qpn;
  assign qp_wr_qpn = ctx_req_qpn;
  assign qp_wr_mask = mask;
  assign pacer_qpn = args[VDL_SP_ARG_QPN][VDL_QPN_W-1:0];
  assign pacer_rate = args[VDL_SP_ARG_RATE];
  assign pacer_burst = args[VDL_SP_ARG_BURST];
  assign cq_cfg_cq = args[VDL_WC_ARG_CQ][VDL_CQ_W-1:0];
  assign cq_cfg_base = {args[VDL_WC_ARG_BASE_HI], args[VDL_WC_ARG_BASE_LO]};
  assign cq_cfg_log = args[VDL_WC_ARG_LOG][VDL_RING_LOG_W-1:0];
  assign cq_cfg_mod_count = args[VDL_WC_ARG_MOD_COUNT][VDL_TICK_W-1:0];
  assign cq_cfg_mod_time = args[VDL_WC_ARG_MOD_TIME][VDL_TICK_W-1:0];
  assign cq_cfg_irq_enable = args[VDL_WC_ARG_IRQ_ENABLE][0];

  genvar word;
  generate
    for (word = 0; word < VDL_CMD_NUM_ARG; word = word + 1) begin : g_qp_arg
      assign qp_wr_arg[word*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W] = args[word];
    end
    for (word = 0; word < VDL_WR_NUM_ARG; word = word + 1) begin : g_mpt_arg
      assign mpt_wr_arg[word*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W] = args[word];
    end
  endgenerate

endmodule
