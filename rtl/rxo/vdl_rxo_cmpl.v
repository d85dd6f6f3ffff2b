// Receive completions: records of last packets, EPSN events and the in-order CQE scanner.
// A SEND or WRITE-with-immediate reserves a record before its op and arms it once accepted.
// Each EPSN move of a QP with records is queued with its fence, and the scanner then completes
// that QP's records in message order while their last PSN is below the new EPSN. A flush event
// completes every posted receive WQE left on the QP with flush status, and the first flush after
// an error then waits for its fence and reports the QP drained. A receive CQE of a QP whose
// transfer error the context has taken leaves with FLUSH, also from the CQE register. The
// receive WQE of a SEND that ran past its buffer leaves the flush with LOCAL_LENGTH instead. A QP
// reset or a new RQ makes the QP's records, queued events and scan stale, so none of them
// loads a CQE afterwards, and restarts its consumer index at zero.
module vdl_rxo_cmpl (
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
    head_rd_valid,
    head_rd_qpn,
    head_ci,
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
    flush_rd_valid,
    flush_rd_qpn,
    flush_pi,
    flush_cq,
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
    drained_qpn
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EV_W = 1 + VDL_QPN_W + VDL_PSN_W + VDL_WSEQ_W;
  localparam EV_DEPTH = 8;
  localparam EV_ADDR_W = 3;

  // Scanner states
  localparam SC_W = 3;
  localparam SC_IDLE = 3'd0;
  localparam SC_READ = 3'd1;
  localparam SC_SCAN = 3'd2;
  localparam SC_FLUSH = 3'd3;
  localparam SC_FREE = 3'd4;
  localparam SC_WRITE = 3'd5;
  localparam SC_DRAIN = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire sweep_done;
  input wire [VDL_QPN_W-1:0] sweep_qpn;

  // New RQ or reset restarts the consumer index
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_RING_LOG_W-1:0] host_rq_log;

  // Record reservation
  output wire rec_free;
  output reg rec_spare;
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

  // Consumer index for packet intake
  input wire head_rd_valid;
  input wire [VDL_QPN_W-1:0] head_rd_qpn;
  output wire [VDL_WQE_IDX_W-1:0] head_ci;

  // EPSN events
  input wire ev_valid;
  input wire [VDL_QPN_W-1:0] ev_qpn;
  input wire [VDL_PSN_W-1:0] ev_epsn;
  input wire [VDL_WSEQ_W-1:0] ev_fence;
  output wire ev_ready;

  // Flush requests
  input wire flush_found;
  input wire [VDL_QPN_W-1:0] flush_qpn;
  output wire flush_take;
  input wire drained;
  input wire [VDL_WSEQ_W-1:0] fence;
  input wire [VDL_WSEQ_W-1:0] done_seq;
  output wire hold_ops;
  output wire flush_rd_valid;
  output wire [VDL_QPN_W-1:0] flush_rd_qpn;
  input wire [VDL_WQE_IDX_W-1:0] flush_pi;
  input wire [VDL_CQ_W-1:0] flush_cq;

  // Completions
  output reg cqe_valid;
  output reg [VDL_CQ_W-1:0] cqe_cq;
  output reg [VDL_QPN_W-1:0] cqe_qpn;
  output reg [VDL_COP_W-1:0] cqe_opcode;
  output reg [VDL_ST_W-1:0] cqe_status;
  output reg [VDL_WQE_IDX_W-1:0] cqe_wqe_index;
  output reg [VDL_LEN_W-1:0] cqe_byte_len;
  output reg [VDL_IMM_W-1:0] cqe_imm;
  output reg [VDL_WSEQ_W-1:0] cqe_fence;
  input wire cqe_ready;

  // Transfer errors taken by the context
  input wire dma_err_valid;
  input wire [VDL_QPN_W-1:0] dma_err_qpn;
  input wire dma_err_ready;

  // SEND longer than its receive buffer, by receive WQE count
  input wire length_valid;
  input wire [VDL_QPN_W-1:0] length_qpn;
  input wire [VDL_WQE_IDX_W-1:0] length_msn;
  input wire qp_reset;

  // QP reset or new RQ of the written QP
  input wire restart_valid;

  // Drain reports
  output wire [VDL_QPN_W-1:0] report_qpn;
  input wire report_due;
  output wire report_take;
  output reg drained_valid;
  output reg [VDL_QPN_W-1:0] drained_qpn;

  // Records
  reg [RXO_NUM_REC-1:0] rec_busy;
  reg [RXO_NUM_REC-1:0] rec_armed;
  reg [RXO_NUM_REC-1:0] rec_stale;
  wire [RXO_NUM_REC-1:0] rec_restart_hit;
  wire [RXO_NUM_REC-1:0] rec_gone;
  wire alloc_gone;
  wire [RXO_NUM_REC-1:0] rec_release;
  reg [VDL_QPN_W-1:0] rec_qpn_store[0:RXO_NUM_REC-1];
  reg [VDL_WQE_IDX_W-1:0] rec_msn_store[0:RXO_NUM_REC-1];
  reg [VDL_PSN_W-1:0] rec_psn_store[0:RXO_NUM_REC-1];
  reg [VDL_LEN_W-1:0] rec_len_store[0:RXO_NUM_REC-1];
  reg [VDL_IMM_W-1:0] rec_imm_store[0:RXO_NUM_REC-1];
  reg [VDL_COP_W-1:0] rec_op_store[0:RXO_NUM_REC-1];
  reg [VDL_CQ_W-1:0] rec_cq_store[0:RXO_NUM_REC-1];
  reg [VDL_WQE_IDX_W-1:0] rec_index_store[0:RXO_NUM_REC-1];

  // Scanner
  reg [SC_W-1:0] state;
  reg [VDL_QPN_W-1:0] scan_qpn;
  reg [VDL_PSN_W-1:0] scan_epsn;
  reg [VDL_WSEQ_W-1:0] scan_fence;
  reg scan_flush;
  reg [VDL_WQE_IDX_W-1:0] scan_ci;
  reg [VDL_WQE_IDX_W-1:0] scan_pi;
  reg [VDL_CQ_W-1:0] scan_cq;
  reg [VDL_RING_LOG_W-1:0] scan_log;
  reg scan_failed;
  reg scan_length;
  reg [VDL_WQE_IDX_W-1:0] scan_length_msn;
  reg scan_stale;
  wire scan_gone;

  // QPs with a transfer error
  reg [VDL_NUM_QP-1:0] failed;
  wire err_take;
  wire err_scan_hit;
  wire err_cqe_hit;
  wire scan_status_ok;

  // QPs with a length error
  reg [VDL_NUM_QP-1:0] length_failed;
  wire [VDL_WQE_IDX_W-1:0] length_rd_msn;
  wire length_hit;

  wire [RXO_NUM_REC-1:0] ev_has_rec;
  wire [RXO_NUM_REC-1:0] scan_match;
  wire [RXO_NUM_REC-1:0] qpn_armed;
  wire scan_found;
  wire [RXO_REC_W-1:0] scan_index;
  wire [RXO_NUM_REC-1:0] scan_passed;
  wire scan_ready;
  wire cqe_free;
  wire cqe_load_scan;
  wire cqe_load_flush;
  wire ev_keep;
  wire ev_push;
  wire [EV_W-1:0] ev_in;
  wire ev_in_ready;
  wire ev_out_valid;
  wire ev_out_ready;
  wire [EV_W-1:0] ev_out;
  wire [EV_ADDR_W:0] ev_count;
  wire flush_push;
  wire ci_rd_en;
  wire [VDL_WQE_IDX_W-1:0] ci_rd_data;
  wire ci_host_wr;
  wire ci_wr_en;
  wire [VDL_QPN_W-1:0] ci_wr_addr;
  wire [VDL_WQE_IDX_W-1:0] ci_wr_data;
  wire log_wr_en;
  wire [VDL_RING_LOG_W-1:0] log_rd_data;
  wire [VDL_WQE_IDX_W-1:0] scan_mask;
  wire scan_write;
  wire [VDL_WSEQ_W-1:0] fence_gap;
  wire drain_ready;
  reg [RXO_REC_W:0] free_count;
  integer index;

  // Record table
  vdl_pri_enc #(
      .N(RXO_NUM_REC),
      .IDX_W(RXO_REC_W)
  ) u_rec_pick (
      .vec  (~rec_busy),
      .found(rec_free),
      .index(rec_index)
  );

  // Free records beyond the reserve
  // The last few records go only to the oldest open message of a QP, which always completes,
  // so records held by messages that arrived ahead can never starve every QP.
  always @(*) begin
    free_count = {(RXO_REC_W + 1) {1'b0}};
    for (index = 0; index < RXO_NUM_REC; index = index + 1)
    free_count = free_count + {{RXO_REC_W{1'b0}}, !rec_busy[index]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_spare <= 1'b0;
    else rec_spare <= free_count > RXO_REC_RESERVE;
  end

  // Records of one QP
  // Past 8 records a QP, too, takes one only for its oldest open message, so a hole with many
  // short messages behind it leaves most records to the other QPs. A record taken in this cycle is not in the table yet, so it is counted from the request.
  reg [RXO_REC_W:0] qp_count;
  localparam [RXO_REC_W:0] QP_RECORDS = RXO_REC_QP;

  always @(*) begin
    qp_count = {{RXO_REC_W{1'b0}}, rec_alloc && rec_qpn == rec_count_qpn};
    for (index = 0; index < RXO_NUM_REC; index = index + 1)
    qp_count = qp_count +
        {{RXO_REC_W{1'b0}}, rec_busy[index] && rec_qpn_store[index] == rec_count_qpn};
  end

  assign rec_qp_full = qp_count >= QP_RECORDS;

  genvar entry;
  generate
    for (entry = 0; entry < RXO_NUM_REC; entry = entry + 1) begin : g_rec
      assign ev_has_rec[entry] = rec_busy[entry] && !rec_stale[entry] &&
          rec_qpn_store[entry] == ev_qpn;
      assign qpn_armed[entry] = rec_armed[entry] && !rec_stale[entry] &&
          rec_qpn_store[entry] == scan_qpn;
      assign rec_restart_hit[entry] = restart_valid && rec_busy[entry] &&
          rec_qpn_store[entry] == host_qp_wr_qpn;
      assign scan_match[entry] = qpn_armed[entry] && rec_msn_store[entry] == scan_ci;

      // Last PSN below EPSN in 24-bit serial order, worked out for every record at once
      wire [VDL_PSN_W-1:0] gap = scan_epsn - rec_psn_store[entry] - 1'b1;
      assign scan_passed[entry] = !gap[VDL_PSN_W-1];
    end
  endgenerate

  vdl_pri_enc #(
      .N(RXO_NUM_REC),
      .IDX_W(RXO_REC_W)
  ) u_scan_pick (
      .vec  (scan_match),
      .found(scan_found),
      .index(scan_index)
  );

  assign scan_ready = scan_found && |(scan_match & scan_passed);
  assign cqe_free = !cqe_valid || cqe_ready;
  assign cqe_load_scan = state == SC_SCAN && scan_ready && cqe_free && !scan_gone;
  assign cqe_load_flush = state == SC_FLUSH && scan_ci != scan_pi && cqe_free && !scan_gone;

  // Stale records
  // A record of the old connection is freed once no placement item names it any more, that is,
  // at once if it is armed, and otherwise when placement settles it.
  assign rec_gone = rec_stale | rec_restart_hit;
  assign alloc_gone = restart_valid && rec_qpn == host_qp_wr_qpn;
  assign rec_release = (state == SC_FREE && !scan_gone ? qpn_armed : {RXO_NUM_REC{1'b0}}) |
      (rec_stale & rec_armed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_stale <= {RXO_NUM_REC{1'b0}};
    else begin
      rec_stale <= rec_gone;
      if (rec_alloc) rec_stale[rec_index] <= alloc_gone;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy  <= {RXO_NUM_REC{1'b0}};
      rec_armed <= {RXO_NUM_REC{1'b0}};
    end else begin
      // The flush and the stale records clear whole vectors, so they come first and an arm of
      // another QP's record in the same cycle still lands.
      rec_busy  <= rec_busy & ~rec_release;
      rec_armed <= rec_armed & ~rec_release;
      if (rec_done_valid) begin
        if (rec_done_arm && !rec_gone[rec_done_index]) rec_armed[rec_done_index] <= 1'b1;
        else rec_busy[rec_done_index] <= 1'b0;
      end
      if (cqe_load_scan) begin
        rec_busy[scan_index]  <= 1'b0;
        rec_armed[scan_index] <= 1'b0;
      end
      if (rec_alloc) begin
        rec_busy[rec_index]  <= 1'b1;
        rec_armed[rec_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < RXO_NUM_REC; index = index + 1) begin
      if (rec_alloc && {27'd0, rec_index} == index) begin
        rec_qpn_store[index] <= rec_qpn;
        rec_msn_store[index] <= rec_msn;
        rec_psn_store[index] <= rec_psn;
        rec_len_store[index] <= rec_byte_len;
        rec_imm_store[index] <= rec_imm;
        rec_op_store[index] <= rec_opcode;
        rec_cq_store[index] <= rec_cq;
        rec_index_store[index] <= rec_wqe_index;
      end
    end
  end

  // Event queue
  // An event for a QP without records is taken and dropped, since there is nothing to complete.
  assign ev_keep = |ev_has_rec;
  assign flush_push = flush_found && drained && !ev_valid;
  assign ev_push = (ev_valid && ev_keep) || flush_push;
  assign ev_in = ev_valid ? {1'b0, ev_fence, ev_epsn, ev_qpn} :
      {1'b1, fence, {VDL_PSN_W{1'b0}}, flush_qpn};
  assign ev_ready = !ev_keep || ev_in_ready;
  assign flush_take = flush_push && ev_in_ready;

  // New packets wait while a flush is pending, so the flush follows every write of its QP.
  assign hold_ops = flush_found;

  vdl_fifo #(
      .WIDTH (EV_W),
      .DEPTH (EV_DEPTH),
      .ADDR_W(EV_ADDR_W)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_in),
      .out_valid(ev_out_valid),
      .out_ready(ev_out_ready),
      .out_data (ev_out),
      .count    (ev_count)
  );

  assign ev_out_ready = state == SC_IDLE;

  // Stale events
  // The queue keeps a copy of each event's QPN, so a reset can mark the events of its QP that are
  // still queued. The scan such an event starts loads nothing and writes nothing back.
  reg [VDL_QPN_W-1:0] ev_qpn_copy[0:EV_DEPTH-1];
  reg [EV_DEPTH-1:0] ev_stale;
  reg [EV_ADDR_W-1:0] ev_wr_ptr;
  reg [EV_ADDR_W-1:0] ev_rd_ptr;
  wire ev_in_fire = ev_push && ev_in_ready;
  wire ev_out_fire = ev_out_valid && ev_out_ready;
  wire [VDL_QPN_W-1:0] ev_in_qpn = ev_in[0+:VDL_QPN_W];
  wire ev_out_stale = ev_stale[ev_rd_ptr] ||
      (restart_valid && ev_out[0+:VDL_QPN_W] == host_qp_wr_qpn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_stale  <= {EV_DEPTH{1'b0}};
      ev_wr_ptr <= {EV_ADDR_W{1'b0}};
      ev_rd_ptr <= {EV_ADDR_W{1'b0}};
    end else begin
      for (index = 0; index < EV_DEPTH; index = index + 1) begin
        if (restart_valid && ev_qpn_copy[index] == host_qp_wr_qpn) ev_stale[index] <= 1'b1;
      end
      if (ev_in_fire) begin
        ev_stale[ev_wr_ptr] <= restart_valid && ev_in_qpn == host_qp_wr_qpn;
        ev_wr_ptr <= ev_wr_ptr + 1'b1;
      end
      if (ev_out_fire) ev_rd_ptr <= ev_rd_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ev_in_fire) ev_qpn_copy[ev_wr_ptr] <= ev_in_qpn;
  end

  assign scan_gone = scan_stale || (restart_valid && host_qp_wr_qpn == scan_qpn);

  // Consumer index per QP
  assign ci_rd_en = ev_out_valid && ev_out_ready;
  assign flush_rd_valid = ci_rd_en;
  assign flush_rd_qpn = ev_out[0+:VDL_QPN_W];
  assign ci_host_wr = !sweep_done || restart_valid;
  assign scan_write = state == SC_WRITE && !ci_host_wr && !scan_gone;
  assign ci_wr_en = ci_host_wr || scan_write;
  assign ci_wr_addr = !sweep_done ? sweep_qpn : ci_host_wr ? host_qp_wr_qpn : scan_qpn;
  assign ci_wr_data = ci_host_wr ? {VDL_WQE_IDX_W{1'b0}} : scan_ci;
  assign scan_mask = ~({VDL_WQE_IDX_W{1'b1}} << scan_log);

  // RQ size, for the ring index of flush CQEs
  // A reset restarts the index without the RQ words, so the size is kept in its own table and
  // only the RQ group writes it.
  assign log_wr_en = !sweep_done || (host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_RQ]);

  vdl_ram_1r1w #(
      .WIDTH (VDL_RING_LOG_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_rq_log (
      .clk    (clk),
      .wr_en  (log_wr_en),
      .wr_addr(sweep_done ? host_qp_wr_qpn : sweep_qpn),
      .wr_data(sweep_done ? host_rq_log : {VDL_RING_LOG_W{1'b0}}),
      .rd_en  (ci_rd_en),
      .rd_addr(ev_out[0+:VDL_QPN_W]),
      .rd_data(log_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_ci (
      .clk    (clk),
      .wr_en  (ci_wr_en),
      .wr_addr(ci_wr_addr),
      .wr_data(ci_wr_data),
      .rd_en  (ci_rd_en),
      .rd_addr(ev_out[0+:VDL_QPN_W]),
      .rd_data(ci_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_head_ci (
      .clk    (clk),
      .wr_en  (ci_wr_en),
      .wr_addr(ci_wr_addr),
      .wr_data(ci_wr_data),
      .rd_en  (head_rd_valid),
      .rd_addr(head_rd_qpn),
      .rd_data(head_ci)
  );

  // Transfer errors
  // The DMA holds its write count below a failed write until the context takes the error, so
  // a CQE can pass its fence only after this take. Every receive CQE of the QP from then on,
  // including one already waiting in the CQE register, leaves with FLUSH.
  assign err_take = dma_err_valid && dma_err_ready;
  assign err_scan_hit = err_take && dma_err_qpn == scan_qpn;
  assign err_cqe_hit = err_take && dma_err_qpn == cqe_qpn;
  assign scan_status_ok = !scan_failed && !err_scan_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) failed <= {VDL_NUM_QP{1'b0}};
    else begin
      if (ci_host_wr) failed[ci_wr_addr] <= 1'b0;
      if (qp_reset) failed[host_qp_wr_qpn] <= 1'b0;
      if (err_take) failed[dma_err_qpn] <= 1'b1;
    end
  end

  // Length errors
  // The flush walk gives LOCAL_LENGTH to the receive WQE of the SEND that ran past its buffer
  // and FLUSH to every other one. The flag is dropped once that CQE is loaded, so a later flush
  // of the QP never matches the same count again.
  vdl_ram_1r1w #(
      .WIDTH (VDL_WQE_IDX_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_length_msn (
      .clk    (clk),
      .wr_en  (length_valid),
      .wr_addr(length_qpn),
      .wr_data(length_msn),
      .rd_en  (ci_rd_en),
      .rd_addr(ev_out[0+:VDL_QPN_W]),
      .rd_data(length_rd_msn)
  );

  assign length_hit = scan_length && scan_ci == scan_length_msn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) length_failed <= {VDL_NUM_QP{1'b0}};
    else begin
      if (ci_host_wr) length_failed[ci_wr_addr] <= 1'b0;
      if (qp_reset) length_failed[host_qp_wr_qpn] <= 1'b0;
      if (cqe_load_flush && length_hit) length_failed[scan_qpn] <= 1'b0;
      if (length_valid) length_failed[length_qpn] <= 1'b1;
    end
  end

  // Scanner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SC_IDLE;
      scan_qpn <= {VDL_QPN_W{1'b0}};
      scan_epsn <= {VDL_PSN_W{1'b0}};
      scan_fence <= {VDL_WSEQ_W{1'b0}};
      scan_flush <= 1'b0;
      scan_ci <= {VDL_WQE_IDX_W{1'b0}};
      scan_pi <= {VDL_WQE_IDX_W{1'b0}};
      scan_cq <= {VDL_CQ_W{1'b0}};
      scan_log <= {VDL_RING_LOG_W{1'b0}};
      scan_failed <= 1'b0;
      scan_length <= 1'b0;
      scan_length_msn <= {VDL_WQE_IDX_W{1'b0}};
      scan_stale <= 1'b0;
    end else begin
      if (err_scan_hit) scan_failed <= 1'b1;
      if (state != SC_IDLE && scan_gone) scan_stale <= 1'b1;

      case (state)
        SC_IDLE: begin
          if (ev_out_valid) begin
            scan_stale <= ev_out_stale;
            scan_qpn <= ev_out[0+:VDL_QPN_W];
            scan_epsn <= ev_out[VDL_QPN_W+:VDL_PSN_W];
            scan_fence <= ev_out[VDL_QPN_W+VDL_PSN_W+:VDL_WSEQ_W];
            scan_flush <= ev_out[EV_W-1];
            state <= SC_READ;
          end
        end
        SC_READ: begin
          scan_ci <= ci_rd_data;
          scan_pi <= flush_pi;
          scan_cq <= flush_cq;
          scan_log <= log_rd_data;
          scan_failed <= failed[scan_qpn] || err_scan_hit;
          scan_length <= length_failed[scan_qpn];
          scan_length_msn <= length_rd_msn;
          state <= scan_gone ? SC_IDLE : scan_flush ? SC_FLUSH : SC_SCAN;
        end
        SC_SCAN: begin
          if (cqe_load_scan) scan_ci <= scan_ci + 1'b1;
          else if (scan_gone) state <= SC_IDLE;
          else if (!scan_ready) state <= SC_WRITE;
        end
        SC_FLUSH: begin
          if (cqe_load_flush) scan_ci <= scan_ci + 1'b1;
          else if (scan_gone) state <= SC_IDLE;
          else if (scan_ci == scan_pi) state <= SC_FREE;
        end
        SC_FREE:  state <= scan_gone ? SC_IDLE : SC_WRITE;
        SC_WRITE: begin
          if (scan_gone) state <= SC_IDLE;
          else if (scan_write) state <= scan_flush ? SC_DRAIN : SC_IDLE;
        end
        SC_DRAIN: if (drain_ready || scan_gone) state <= SC_IDLE;
        default:  state <= SC_IDLE;
      endcase
    end
  end

  // CQE register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid <= 1'b0;
      cqe_cq <= {VDL_CQ_W{1'b0}};
      cqe_qpn <= {VDL_QPN_W{1'b0}};
      cqe_opcode <= {VDL_COP_W{1'b0}};
      cqe_status <= {VDL_ST_W{1'b0}};
      cqe_wqe_index <= {VDL_WQE_IDX_W{1'b0}};
      cqe_byte_len <= {VDL_LEN_W{1'b0}};
      cqe_imm <= {VDL_IMM_W{1'b0}};
      cqe_fence <= {VDL_WSEQ_W{1'b0}};
    end else if (cqe_free) begin
      cqe_valid <= cqe_load_scan || cqe_load_flush;
      if (cqe_load_scan) begin
        cqe_cq <= rec_cq_store[scan_index];
        cqe_qpn <= scan_qpn;
        cqe_opcode <= rec_op_store[scan_index];
        cqe_status <= scan_status_ok ? VDL_ST_OK : VDL_ST_FLUSH;
        cqe_wqe_index <= rec_index_store[scan_index];
        cqe_byte_len <= rec_len_store[scan_index];
        cqe_imm <= rec_imm_store[scan_index];
        cqe_fence <= scan_fence;
      end else if (cqe_load_flush) begin
        cqe_cq <= scan_cq;
        cqe_qpn <= scan_qpn;
        cqe_opcode <= VDL_COP_RECV;
        cqe_status <= length_hit ? VDL_ST_LOCAL_LENGTH : VDL_ST_FLUSH;
        cqe_wqe_index <= scan_ci & scan_mask;
        cqe_byte_len <= {VDL_LEN_W{1'b0}};
        cqe_imm <= {VDL_IMM_W{1'b0}};
        cqe_fence <= scan_fence;
      end
    end else if (err_cqe_hit && cqe_status == VDL_ST_OK) begin
      cqe_status <= VDL_ST_FLUSH;
    end
  end

  // Drain report
  // The flush fence covers every write of the QP, since the flush waited for placement to empty.
  // The last flush CQE has left once the CQE register is empty, as the scanner loads no more.
  assign fence_gap   = done_seq - scan_fence - 1'b1;
  assign drain_ready = state == SC_DRAIN && !cqe_valid && !fence_gap[VDL_WSEQ_W-1] && !scan_gone;
  assign report_qpn  = scan_qpn;
  assign report_take = drain_ready && report_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid <= 1'b0;
      drained_qpn   <= {VDL_QPN_W{1'b0}};
    end else begin
      drained_valid <= report_take;
      if (report_take) drained_qpn <= scan_qpn;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_events;
  assign unused_events = |ev_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
