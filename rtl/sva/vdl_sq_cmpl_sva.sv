// Checker for the send completions of vdl_sq_cmpl after a transfer error
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_cmpl_sva #(
    parameter QPN_W = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sq_host_cqe_valid,
    input logic             host_sq_cqe_ready,
    input logic [QPN_W-1:0] sq_host_cqe_qpn,
    input logic [      2:0] sq_host_cqe_opcode,
    input logic [      3:0] sq_host_cqe_status,
    input logic             dma_err_valid,
    input logic             dma_err_ready,
    input logic [QPN_W-1:0] dma_err_qpn
);

  localparam logic [2:0] COP_READ = 3'd3;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_FLUSH = 4'd1;

  // A waiting CQE keeps its status, except that a READ may turn to FLUSH
  a_cqe_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && !host_sq_cqe_ready |=> $stable(
      sq_host_cqe_status
  ) || (sq_host_cqe_opcode == COP_READ && sq_host_cqe_status == ST_FLUSH));

  // A waiting READ CQE whose QP's transfer error is taken leaves with FLUSH
  a_read_error_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && !host_sq_cqe_ready && sq_host_cqe_opcode == COP_READ &&
      dma_err_valid && dma_err_ready && dma_err_qpn == sq_host_cqe_qpn |=>
      sq_host_cqe_status != ST_OK);

  c_read_flushed_by_error :
  cover property (@(posedge clk) sq_host_cqe_valid && host_sq_cqe_ready &&
      sq_host_cqe_opcode == COP_READ && sq_host_cqe_status == ST_FLUSH);

endmodule

bind vdl_sq_cmpl vdl_sq_cmpl_sva #(
    .QPN_W(VDL_QPN_W)
) u_vdl_sq_cmpl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sq_host_cqe_valid(sq_host_cqe_valid),
    .host_sq_cqe_ready(host_sq_cqe_ready),
    .sq_host_cqe_qpn(sq_host_cqe_qpn),
    .sq_host_cqe_opcode(sq_host_cqe_opcode),
    .sq_host_cqe_status(sq_host_cqe_status),
    .dma_err_valid(dma_err_valid),
    .dma_err_ready(dma_err_ready),
    .dma_err_qpn(dma_err_qpn)
);
