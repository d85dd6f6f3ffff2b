// Retransmission preparation.
// A QP with marked PSNs takes the lowest one with a retransmit op, finds its message in the
// message table, re-reads that WQE from the ring and has the packet translated, all before the
// scheduler sees it. At most eight QPs are in these steps at once, which bounds every queue
// between them. A prepared retransmission waits for its grant outside that count.
module vdl_sq_retx (
    clk,
    rst_n,
    mtu_valid,
    mtu_qpn,
    mtu_value,
    upd_valid,
    upd_qpn,
    upd_retx_pending,
    rts_vec,
    error_vec,
    error_set_valid,
    error_set_qpn,
    op_valid,
    op_ready,
    op_qpn,
    op_rsp_valid,
    op_rsp_qpn,
    op_rsp_ok,
    op_rsp_res,
    lookup_valid,
    lookup_ready,
    lookup_qpn,
    lookup_psn,
    found_valid,
    found_hit,
    found_qpn,
    found_index,
    found_first,
    found_msn,
    reread_valid,
    reread_ready,
    reread_qpn,
    reread_index,
    refetched_valid,
    refetched_qpn,
    refetched_err,
    prep_valid,
    prep_ready,
    prep_qpn,
    prep_index,
    prep_offset,
    prep_mtu,
    prep_psn,
    prep_msn,
    done_valid,
    done_qpn,
    done_ok,
    offer_valid,
    offer_qpn,
    drop_valid,
    drop_qpn,
    resent_valid,
    resent_qpn,
    busy_vec
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_ADDR_W = 3;
  localparam LOOKUP_W = VDL_QPN_W + VDL_PSN_W;
  localparam STEP_W = VDL_QPN_W + IDX_W + VDL_LEN_W + VDL_MTU_W + VDL_PSN_W + VDL_MSN_W;

  input wire clk;
  input wire rst_n;

  // MTU table
  input wire mtu_valid;
  input wire [VDL_QPN_W-1:0] mtu_qpn;
  input wire [VDL_MTU_W-1:0] mtu_value;

  // Context updates
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire upd_retx_pending;
  input wire [VDL_NUM_QP-1:0] rts_vec;
  input wire [VDL_NUM_QP-1:0] error_vec;
  input wire error_set_valid;
  input wire [VDL_QPN_W-1:0] error_set_qpn;

  // Retransmit ops
  output wire op_valid;
  input wire op_ready;
  output wire [VDL_QPN_W-1:0] op_qpn;
  input wire op_rsp_valid;
  input wire [VDL_QPN_W-1:0] op_rsp_qpn;
  input wire op_rsp_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // only the PSN of the result is needed
  input wire [VDL_CTX_RES_W-1:0] op_rsp_res;
  /* verilator lint_on UNUSEDSIGNAL */

  // Message lookups
  output wire lookup_valid;
  input wire lookup_ready;
  output wire [VDL_QPN_W-1:0] lookup_qpn;
  output wire [VDL_PSN_W-1:0] lookup_psn;
  input wire found_valid;
  input wire found_hit;
  input wire [VDL_QPN_W-1:0] found_qpn;
  input wire [IDX_W-1:0] found_index;
  input wire [VDL_PSN_W-1:0] found_first;
  input wire [VDL_MSN_W-1:0] found_msn;

  // WQE re-reads
  output wire reread_valid;
  input wire reread_ready;
  output wire [VDL_QPN_W-1:0] reread_qpn;
  output wire [IDX_W-1:0] reread_index;
  input wire refetched_valid;
  input wire [VDL_QPN_W-1:0] refetched_qpn;
  input wire refetched_err;

  // Preparation
  output wire prep_valid;
  input wire prep_ready;
  output wire [VDL_QPN_W-1:0] prep_qpn;
  output wire [IDX_W-1:0] prep_index;
  output wire [VDL_LEN_W-1:0] prep_offset;
  output wire [VDL_MTU_W-1:0] prep_mtu;
  output wire [VDL_PSN_W-1:0] prep_psn;
  output wire [VDL_MSN_W-1:0] prep_msn;
  input wire done_valid;
  input wire [VDL_QPN_W-1:0] done_qpn;
  input wire done_ok;

  // Prepared retransmissions
  output reg offer_valid;
  output reg [VDL_QPN_W-1:0] offer_qpn;
  output reg drop_valid;
  output reg [VDL_QPN_W-1:0] drop_qpn;
  input wire resent_valid;
  input wire [VDL_QPN_W-1:0] resent_qpn;

  // QPs with a retransmission being prepared or waiting for its grant
  output wire [VDL_NUM_QP-1:0] busy_vec;

  // Per-QP flags
  reg [VDL_NUM_QP-1:0] pending_vec;
  reg [VDL_NUM_QP-1:0] active_vec;
  reg [VDL_NUM_QP-1:0] offered_vec;
  reg [QUEUE_ADDR_W:0] steps;

  assign busy_vec = active_vec;

  // Start
  wire start_found;
  wire [VDL_QPN_W-1:0] start_qpn;
  wire start_room = steps < QUEUE_DEPTH;
  wire start_go;

  vdl_pri_enc #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_start_enc (
      .vec  (pending_vec & rts_vec & ~error_vec & ~active_vec),
      .found(start_found),
      .index(start_qpn)
  );

  reg start_valid;
  reg [VDL_QPN_W-1:0] start_qpn_q;

  assign start_go = start_found && start_room && (!start_valid || op_ready);
  assign op_valid = start_valid;
  assign op_qpn   = start_qpn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      start_qpn_q <= {VDL_QPN_W{1'b0}};
    end else begin
      if (start_go) begin
        start_valid <= 1'b1;
        start_qpn_q <= start_qpn;
      end else if (op_ready) begin
        start_valid <= 1'b0;
      end
    end
  end

  // Lookup queue
  wire op_hit = op_rsp_valid && op_rsp_ok;
  wire op_miss = op_rsp_valid && !op_rsp_ok;
  /* verilator lint_off UNUSEDSIGNAL */  // the step count bounds every queue
  wire lookup_in_ready;
  wire [QUEUE_ADDR_W:0] lookup_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOOKUP_W-1:0] lookup_out_data;

  vdl_fifo #(
      .WIDTH (LOOKUP_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_lookup_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_hit),
      .in_ready (lookup_in_ready),
      .in_data  ({op_rsp_qpn, op_rsp_res[VDL_R_RETX_PSN_LSB+:VDL_PSN_W]}),
      .out_valid(lookup_valid),
      .out_ready(lookup_ready),
      .out_data (lookup_out_data),
      .count    (lookup_fill)
  );

  assign {lookup_qpn, lookup_psn} = lookup_out_data;

  // PSNs in flight with their lookups, one per QP
  wire [VDL_PSN_W-1:0] psn_rd_data;
  wire [VDL_MTU_W-1:0] mtu_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (VDL_PSN_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_psn (
      .clk    (clk),
      .wr_en  (op_hit),
      .wr_addr(op_rsp_qpn),
      .wr_data(op_rsp_res[VDL_R_RETX_PSN_LSB+:VDL_PSN_W]),
      .rd_en  (found_valid),
      .rd_addr(found_qpn),
      .rd_data(psn_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_MTU_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_mtu (
      .clk    (clk),
      .wr_en  (mtu_valid),
      .wr_addr(mtu_qpn),
      .wr_data(mtu_value),
      .rd_en  (found_valid),
      .rd_addr(found_qpn),
      .rd_data(mtu_rd_data)
  );

  reg found_valid_s1;
  reg found_hit_s1;
  reg [VDL_QPN_W-1:0] found_qpn_s1;
  reg [IDX_W-1:0] found_index_s1;
  reg [VDL_PSN_W-1:0] found_first_s1;
  reg [VDL_MSN_W-1:0] found_msn_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_s1 <= 1'b0;
      found_hit_s1   <= 1'b0;
      found_qpn_s1   <= {VDL_QPN_W{1'b0}};
      found_index_s1 <= {IDX_W{1'b0}};
      found_first_s1 <= {VDL_PSN_W{1'b0}};
      found_msn_s1   <= {VDL_MSN_W{1'b0}};
    end else begin
      found_valid_s1 <= found_valid;
      found_hit_s1   <= found_hit;
      found_qpn_s1   <= found_qpn;
      found_index_s1 <= found_index;
      found_first_s1 <= found_first;
      found_msn_s1   <= found_msn;
    end
  end

  // The offset of a retransmitted packet is (PSN - first PSN) x MTU, a shift by 8 + code.
  wire [VDL_PSN_W-1:0] psn_into = psn_rd_data - found_first_s1;
  wire [3:0] mtu_shift = 4'd8 + {1'b0, mtu_rd_data};
  wire [VDL_LEN_W-1:0] offset = {{(VDL_LEN_W - VDL_PSN_W) {1'b0}}, psn_into} << mtu_shift;
  wire found_use = found_valid_s1 && found_hit_s1;
  wire found_lost = found_valid_s1 && !found_hit_s1;

  // Re-read queue, then the step waits in a table until its WQE is back
  /* verilator lint_off UNUSEDSIGNAL */  // the step count bounds every queue
  wire reread_in_ready;
  wire [QUEUE_ADDR_W:0] reread_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_QPN_W+IDX_W-1:0] reread_out_data;

  vdl_fifo #(
      .WIDTH (VDL_QPN_W + IDX_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_reread_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (found_use),
      .in_ready (reread_in_ready),
      .in_data  ({found_qpn_s1, found_index_s1}),
      .out_valid(reread_valid),
      .out_ready(reread_ready),
      .out_data (reread_out_data),
      .count    (reread_fill)
  );

  assign {reread_qpn, reread_index} = reread_out_data;

  wire [STEP_W-1:0] step_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (STEP_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_step (
      .clk    (clk),
      .wr_en  (found_use),
      .wr_addr(found_qpn_s1),
      .wr_data({found_qpn_s1, found_index_s1, offset, mtu_rd_data, psn_rd_data, found_msn_s1}),
      .rd_en  (refetched_valid),
      .rd_addr(refetched_qpn),
      .rd_data(step_rd_data)
  );

  reg refetched_valid_s1;
  reg refetched_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetched_valid_s1 <= 1'b0;
      refetched_err_s1   <= 1'b0;
    end else begin
      refetched_valid_s1 <= refetched_valid;
      refetched_err_s1   <= refetched_err;
    end
  end

  // Preparation queue
  /* verilator lint_off UNUSEDSIGNAL */  // the step count bounds every queue
  wire prep_in_ready;
  wire [QUEUE_ADDR_W:0] prep_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STEP_W-1:0] prep_out_data;
  wire [VDL_QPN_W-1:0] step_qpn = step_rd_data[STEP_W-1-:VDL_QPN_W];
  wire reread_bad = refetched_valid_s1 && refetched_err_s1;

  vdl_fifo #(
      .WIDTH (STEP_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_prep_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (refetched_valid_s1 && !refetched_err_s1),
      .in_ready (prep_in_ready),
      .in_data  (step_rd_data),
      .out_valid(prep_valid),
      .out_ready(prep_ready),
      .out_data (prep_out_data),
      .count    (prep_fill)
  );

  assign {prep_qpn, prep_index, prep_offset, prep_mtu, prep_psn, prep_msn} = prep_out_data;

  // Step count and flags
  // A step that finishes after its QP entered ERROR is dropped here. It was never offered, so
  // the error pulse found nothing to drop, and the QP must not stay busy or it never flushes.
  wire done_errored = error_vec[done_qpn] || error_set_valid && error_set_qpn == done_qpn;
  wire done_good = done_valid && done_ok && !done_errored;
  wire done_bad = done_valid && !done_good;
  wire step_end = op_miss || found_lost || reread_bad || done_valid;
  wire error_drop = error_set_valid && offered_vec[error_set_qpn];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps <= {(QUEUE_ADDR_W + 1) {1'b0}};
      pending_vec <= {VDL_NUM_QP{1'b0}};
      active_vec <= {VDL_NUM_QP{1'b0}};
      offered_vec <= {VDL_NUM_QP{1'b0}};
      offer_valid <= 1'b0;
      offer_qpn <= {VDL_QPN_W{1'b0}};
      drop_valid <= 1'b0;
      drop_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      steps <= steps + {{QUEUE_ADDR_W{1'b0}}, start_go} - {{QUEUE_ADDR_W{1'b0}}, step_end};
      if (upd_valid) pending_vec[upd_qpn] <= upd_retx_pending;
      if (op_miss) active_vec[op_rsp_qpn] <= 1'b0;
      if (found_lost) active_vec[found_qpn_s1] <= 1'b0;
      if (reread_bad) active_vec[step_qpn] <= 1'b0;
      if (done_bad) active_vec[done_qpn] <= 1'b0;
      if (done_good) offered_vec[done_qpn] <= 1'b1;
      if (resent_valid) begin
        active_vec[resent_qpn]  <= 1'b0;
        offered_vec[resent_qpn] <= 1'b0;
      end
      if (error_drop) begin
        active_vec[error_set_qpn]  <= 1'b0;
        offered_vec[error_set_qpn] <= 1'b0;
      end
      if (start_go) active_vec[start_qpn] <= 1'b1;
      offer_valid <= done_good;
      offer_qpn   <= done_qpn;
      drop_valid  <= error_drop;
      drop_qpn    <= error_set_qpn;
    end
  end

endmodule
