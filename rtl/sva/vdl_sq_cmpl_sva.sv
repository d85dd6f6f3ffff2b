// Checker for the send completions of vdl_sq_cmpl
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_cmpl_sva #(
    parameter QPN_W  = 10,
    parameter NUM_QP = 1024
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sq_host_cqe_valid,
    input logic             host_sq_cqe_ready,
    input logic [QPN_W-1:0] sq_host_cqe_qpn,
    input logic [      2:0] sq_host_cqe_opcode,
    input logic [      3:0] sq_host_cqe_status,
    input logic [     15:0] sq_host_cqe_wqe_index,
    input logic [     15:0] sq_host_cqe_fence,
    input logic             dma_err_valid,
    input logic             dma_err_ready,
    input logic [QPN_W-1:0] dma_err_qpn,
    input logic [     15:0] dma_wr_done_seq,
    input logic             cfg_valid,
    input logic             cfg_sq,
    input logic [QPN_W-1:0] cfg_qpn,
    input logic             reset_valid,
    input logic [QPN_W-1:0] reset_qpn,
    input logic             rdfence_valid,
    input logic [     15:0] rdfence_seq,
    input logic             wake_push,
    input logic             late_push,
    input logic             fence_open,
    input logic             wake_out_valid,
    input logic             wake_pop,
    input logic [     15:0] wake_out_seq,
    input logic [     10:0] wake_fill,
    input logic             late_valid,
    input logic [     15:0] late_seq
);

  localparam logic [2:0] COP_READ = 3'd3;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_FLUSH = 4'd1;

  function automatic logic complete(input logic [15:0] done, input logic [15:0] seq);
    logic [15:0] distance;
    distance = done - seq - 16'd1;
    return !distance[15];
  endfunction

  // A waiting CQE keeps its status, except that it may turn to FLUSH
  a_cqe_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && !host_sq_cqe_ready |=> $stable(
      sq_host_cqe_status
  ) || sq_host_cqe_status == ST_FLUSH);

  // A waiting CQE whose QP's transfer error is taken leaves with FLUSH
  a_error_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && !host_sq_cqe_ready &&
      dma_err_valid && dma_err_ready && dma_err_qpn == sq_host_cqe_qpn |=>
      sq_host_cqe_status != ST_OK);

  // No OK CQE of a QP follows a FLUSH CQE of it until the QP is reset or its SQ set up again
  logic [NUM_QP-1:0] flush_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_seen <= '0;
    else begin
      if (sq_host_cqe_valid && host_sq_cqe_ready && sq_host_cqe_status == ST_FLUSH)
        flush_seen[sq_host_cqe_qpn] <= 1'b1;
      if (reset_valid) flush_seen[reset_qpn] <= 1'b0;
      if (cfg_valid && cfg_sq) flush_seen[cfg_qpn] <= 1'b0;
    end
  end

  a_no_ok_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_host_cqe_valid && flush_seen[sq_host_cqe_qpn] |-> sq_host_cqe_status != ST_OK);

  wire cqe_fence_done = complete(dma_wr_done_seq, sq_host_cqe_fence);
  wire head_done = complete(dma_wr_done_seq, wake_out_seq);
  wire late_seq_done = complete(dma_wr_done_seq, late_seq);

  // Every CQE offered to the host already has its fence write complete
  a_cqe_fence_done :
  assert property (@(posedge clk) disable iff (!rst_n) sq_host_cqe_valid |-> cqe_fence_done);

  // Open fences arrive in write order, so the wake queue stays sorted
  logic open_seen;
  logic [15:0] open_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_seen <= 1'b0;
      open_last <= '0;
    end else if (rdfence_valid && fence_open) begin
      open_seen <= 1'b1;
      open_last <= rdfence_seq;
    end
  end

  a_fence_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdfence_valid && fence_open && open_seen |-> 16'(rdfence_seq - open_last) < 16'h8000);

  // Every open fence is queued or marked late
  a_fence_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdfence_valid && fence_open |-> wake_push != late_push);

  // The head leaves in the cycle its fence completes
  a_wake_head :
  assert property (@(posedge clk) disable iff (!rst_n) wake_out_valid && head_done |-> wake_pop);

  a_wake_pop_done :
  assert property (@(posedge clk) disable iff (!rst_n) wake_pop |-> head_done);

  // Late QPs are released within two cycles of their fence
  a_late_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_valid && !late_push && late_seq_done ##1 !late_push |=> !late_valid);

  // CQEs of one QP leave in post order, each index once
  logic [NUM_QP-1:0] index_seen;
  logic [15:0] index_last[NUM_QP];
  wire cqe_take = sq_host_cqe_valid && host_sq_cqe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_seen <= '0;
    else begin
      if (cqe_take) begin
        index_seen[sq_host_cqe_qpn] <= 1'b1;
        index_last[sq_host_cqe_qpn] <= sq_host_cqe_wqe_index;
      end
      if (cfg_valid && cfg_sq) index_seen[cfg_qpn] <= 1'b0;
    end
  end

  a_post_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cqe_take && index_seen[sq_host_cqe_qpn] |->
      sq_host_cqe_wqe_index == 16'(index_last[sq_host_cqe_qpn] + 16'd1));

  c_read_flushed_by_error :
  cover property (@(posedge clk) sq_host_cqe_valid && host_sq_cqe_ready &&
      sq_host_cqe_opcode == COP_READ && sq_host_cqe_status == ST_FLUSH);

  c_fence_late :
  cover property (@(posedge clk) late_push);

  c_wake_deep :
  cover property (@(posedge clk) wake_fill > 11'd4);

endmodule

bind vdl_sq_cmpl vdl_sq_cmpl_sva #(
    .QPN_W (VDL_QPN_W),
    .NUM_QP(VDL_NUM_QP)
) u_vdl_sq_cmpl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sq_host_cqe_valid(sq_host_cqe_valid),
    .host_sq_cqe_ready(host_sq_cqe_ready),
    .sq_host_cqe_qpn(sq_host_cqe_qpn),
    .sq_host_cqe_opcode(sq_host_cqe_opcode),
    .sq_host_cqe_status(sq_host_cqe_status),
    .sq_host_cqe_wqe_index(sq_host_cqe_wqe_index),
    .sq_host_cqe_fence(sq_host_cqe_fence),
    .dma_err_valid(dma_err_valid),
    .dma_err_ready(dma_err_ready),
    .dma_err_qpn(dma_err_qpn),
    .dma_wr_done_seq(dma_wr_done_seq),
    .cfg_valid(cfg_valid),
    .cfg_sq(cfg_sq),
    .cfg_qpn(cfg_qpn),
    .reset_valid(reset_valid),
    .reset_qpn(reset_qpn),
    .rdfence_valid(rdfence_valid),
    .rdfence_seq(rdfence_seq),
    .wake_push(wake_push),
    .late_push(late_push),
    .fence_open(fence_open),
    .wake_out_valid(wake_out_valid),
    .wake_pop(wake_pop),
    .wake_out_seq(wake_out_seq),
    .wake_fill(wake_fill),
    .late_valid(late_valid),
    .late_seq(late_seq)
);
