// vdl_rxo_cmpl with the two flush tables of vdl_rxo_qp, whose writes are left free
module m08_env (
    clk,
    rst_n,
    sweep_done,
    sweep_qpn,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_rq_log,
    rec_free,
    rec_spare,
    rec_count_qpn,
    rec_qp_full,
    rec_index,
    rec_alloc,
    rec_qpn,
    rec_msn,
    rec_psn,
    rec_byte_len,
    rec_imm,
    rec_opcode,
    rec_cq,
    rec_wqe_index,
    rec_done_valid,
    rec_done_index,
    rec_done_arm,
    head_rd_valid,
    head_rd_qpn,
    head_ci,
    ev_valid,
    ev_qpn,
    ev_epsn,
    ev_fence,
    ev_ready,
    flush_found,
    flush_qpn,
    flush_take,
    drained,
    fence,
    done_seq,
    hold_ops,
    cqe_valid,
    cqe_cq,
    cqe_qpn,
    cqe_opcode,
    cqe_status,
    cqe_wqe_index,
    cqe_byte_len,
    cqe_imm,
    cqe_fence,
    cqe_ready,
    dma_err_valid,
    dma_err_qpn,
    dma_err_ready,
    length_valid,
    length_qpn,
    length_msn,
    qp_reset,
    restart_valid,
    report_qpn,
    report_due,
    report_take,
    drained_valid,
    drained_qpn,
    flush_pi_wr_en,
    flush_pi_wr_qpn,
    flush_pi_wr_data,
    flush_cq_wr_en,
    flush_cq_wr_qpn,
    flush_cq_wr_data
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxo_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sweep_done;
  input wire [VDL_QPN_W-1:0] sweep_qpn;
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_RING_LOG_W-1:0] host_rq_log;
  output wire rec_free;
  output wire rec_spare;
  input wire [VDL_QPN_W-1:0] rec_count_qpn;
  output wire rec_qp_full;
  output wire [RXO_REC_W-1:0] rec_index;
  input wire rec_alloc;
  input wire [VDL_QPN_W-1:0] rec_qpn;
  input wire [VDL_WQE_IDX_W-1:0] rec_msn;
  input wire [VDL_PSN_W-1:0] rec_psn;
  input wire [VDL_LEN_W-1:0] rec_byte_len;
  input wire [VDL_IMM_W-1:0] rec_imm;
  input wire [VDL_COP_W-1:0] rec_opcode;
  input wire [VDL_CQ_W-1:0] rec_cq;
  input wire [VDL_WQE_IDX_W-1:0] rec_wqe_index;
  input wire rec_done_valid;
  input wire [RXO_REC_W-1:0] rec_done_index;
  input wire rec_done_arm;
  input wire head_rd_valid;
  input wire [VDL_QPN_W-1:0] head_rd_qpn;
  output wire [VDL_WQE_IDX_W-1:0] head_ci;
  input wire ev_valid;
  input wire [VDL_QPN_W-1:0] ev_qpn;
  input wire [VDL_PSN_W-1:0] ev_epsn;
  input wire [VDL_WSEQ_W-1:0] ev_fence;
  output wire ev_ready;
  input wire flush_found;
  input wire [VDL_QPN_W-1:0] flush_qpn;
  output wire flush_take;
  input wire drained;
  input wire [VDL_WSEQ_W-1:0] fence;
  input wire [VDL_WSEQ_W-1:0] done_seq;
  output wire hold_ops;
  output wire cqe_valid;
  output wire [VDL_CQ_W-1:0] cqe_cq;
  output wire [VDL_QPN_W-1:0] cqe_qpn;
  output wire [VDL_COP_W-1:0] cqe_opcode;
  output wire [VDL_ST_W-1:0] cqe_status;
  output wire [VDL_WQE_IDX_W-1:0] cqe_wqe_index;
  output wire [VDL_LEN_W-1:0] cqe_byte_len;
  output wire [VDL_IMM_W-1:0] cqe_imm;
  output wire [VDL_WSEQ_W-1:0] cqe_fence;
  input wire cqe_ready;
  input wire dma_err_valid;
  input wire [VDL_QPN_W-1:0] dma_err_qpn;
  input wire dma_err_ready;
  input wire length_valid;
  input wire [VDL_QPN_W-1:0] length_qpn;
  input wire [VDL_WQE_IDX_W-1:0] length_msn;
  input wire qp_reset;
  input wire restart_valid;
  output wire [VDL_QPN_W-1:0] report_qpn;
  input wire report_due;
  output wire report_take;
  output wire drained_valid;
  output wire [VDL_QPN_W-1:0] drained_qpn;

  // Flush tables, written at will
  input wire flush_pi_wr_en;
  input wire [VDL_QPN_W-1:0] flush_pi_wr_qpn;
  input wire [VDL_WQE_IDX_W-1:0] flush_pi_wr_data;
  input wire flush_cq_wr_en;
  input wire [VDL_QPN_W-1:0] flush_cq_wr_qpn;
  input wire [VDL_CQ_W-1:0] flush_cq_wr_data;

  wire flush_rd_valid;
  wire [VDL_QPN_W-1:0] flush_rd_qpn;
  wire [VDL_WQE_IDX_W-1:0] flush_pi;
  wire [VDL_CQ_W-1:0] flush_cq;

  vdl_rxo_cmpl u_cmpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .sweep_qpn       (sweep_qpn),
      .host_qp_wr_valid(host_qp_wr_valid),
      .host_qp_wr_qpn  (host_qp_wr_qpn),
      .host_qp_wr_mask (host_qp_wr_mask),
      .host_rq_log     (host_rq_log),
      .rec_free        (rec_free),
      .rec_spare       (rec_spare),
      .rec_count_qpn   (rec_count_qpn),
      .rec_qp_full     (rec_qp_full),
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
      .head_rd_valid   (head_rd_valid),
      .head_rd_qpn     (head_rd_qpn),
      .head_ci         (head_ci),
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
      .done_seq        (done_seq),
      .hold_ops        (hold_ops),
      .flush_rd_valid  (flush_rd_valid),
      .flush_rd_qpn    (flush_rd_qpn),
      .flush_pi        (flush_pi),
      .flush_cq        (flush_cq),
      .cqe_valid       (cqe_valid),
      .cqe_cq          (cqe_cq),
      .cqe_qpn         (cqe_qpn),
      .cqe_opcode      (cqe_opcode),
      .cqe_status      (cqe_status),
      .cqe_wqe_index   (cqe_wqe_index),
      .cqe_byte_len    (cqe_byte_len),
      .cqe_imm         (cqe_imm),
      .cqe_fence       (cqe_fence),
      .cqe_ready       (cqe_ready),
      .dma_err_valid   (dma_err_valid),
      .dma_err_qpn     (dma_err_qpn),
      .dma_err_ready   (dma_err_ready),
      .length_valid    (length_valid),
      .length_qpn      (length_qpn),
      .length_msn      (length_msn),
      .qp_reset        (qp_reset),
      .restart_valid   (restart_valid),
      .report_qpn      (report_qpn),
      .report_due      (report_due),
      .report_take     (report_take),
      .drained_valid   (drained_valid),
      .drained_qpn     (drained_qpn)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_flush_pi (
      .clk    (clk),
      .wr_en  (flush_pi_wr_en),
      .wr_addr(flush_pi_wr_qpn),
      .wr_data(flush_pi_wr_data),
      .rd_en  (flush_rd_valid),
      .rd_addr(flush_rd_qpn),
      .rd_data(flush_pi)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_CQ_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_flush_cq (
      .clk    (clk),
      .wr_en  (flush_cq_wr_en),
      .wr_addr(flush_cq_wr_qpn),
      .wr_data(flush_cq_wr_data),
      .rd_en  (flush_rd_valid),
      .rd_addr(flush_rd_qpn),
      .rd_data(flush_cq)
  );

endmodule
