// Message table and send completions.
// Each QP has 16 message slots, written when the first packet of a message leaves. A QP whose
// UNA, error state or READ fence may have moved is marked dirty. A completion pass reads its
// oldest slot and completes at most one message, in post order, and marks the QP dirty again
// when it did. A READ stays in its slot until its fence write has completed, and a queue of
// open fences in write order marks its QP dirty again then, so every CQE that enters the shared
// queue is ready for the host. The same table answers PSN lookups for retransmissions.
module vdl_sq_cmpl (
    clk,
    rst_n,
    sweep_active,
    sweep_qpn,
    cfg_valid,
    cfg_qpn,
    cfg_sq,
    cq_valid,
    cq_qpn,
    cq_value,
    msg_wr_valid,
    msg_wr_qpn,
    msg_wr_data,
    entry_valid,
    entry_qpn,
    entry_data,
    entry_room,
    upd_valid,
    upd_qpn,
    upd_una,
    error_vec,
    reset_valid,
    reset_qpn,
    dma_err_valid,
    dma_err_qpn,
    dma_err_ready,
    dma_wr_done_seq,
    rdfence_valid,
    rdfence_qpn,
    rdfence_psn,
    rdfence_seq,
    flush_valid,
    flush_qpn,
    flush_pi,
    flush_room,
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
    credit_valid,
    credit_ready,
    credit_qpn,
    credit_index,
    sq_host_cqe_valid,
    sq_host_cqe_cq,
    sq_host_cqe_qpn,
    sq_host_cqe_opcode,
    sq_host_cqe_status,
    sq_host_cqe_wqe_index,
    sq_host_cqe_byte_len,
    sq_host_cqe_imm,
    sq_host_cqe_fence,
    host_sq_cqe_ready,
    flushed_valid,
    flushed_ready,
    flushed_qpn,
    flushed_index
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_sq_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam SLOT_W = 4;
  localparam ST_W = 2 * IDX_W + 2;
  localparam ST_MARKED = 2 * IDX_W + 1;
  localparam FENCE_W = 1 + VDL_PSN_W + VDL_WSEQ_W;
  localparam FLUSH_W = VDL_QPN_W + IDX_W;
  localparam ENTRY_W = VDL_QPN_W + SQ_MT_W;
  localparam CQE_W = 1 + VDL_CQ_W + VDL_QPN_W + VDL_COP_W + VDL_ST_W + IDX_W + VDL_LEN_W +
      VDL_WSEQ_W;
  localparam CREDIT_W = VDL_QPN_W + IDX_W;
  localparam [VDL_PSN_W-1:0] PSN_HALF = 24'h800000;

  // Pass kinds
  localparam PASS_W = 2;
  localparam [PASS_W-1:0] PASS_CHECK = 2'd0;
  localparam [PASS_W-1:0] PASS_RESET = 2'd1;
  localparam [PASS_W-1:0] PASS_FLUSH = 2'd2;
  localparam [PASS_W-1:0] PASS_LOOKUP = 2'd3;

  // Open fences
  localparam WAKE_W = VDL_QPN_W + VDL_WSEQ_W;
  localparam WAKE_DEPTH = 1024;
  localparam WAKE_ADDR_W = 10;

  // A write numbered s is complete once (done - s - 1) mod 2^16 < 2^15
  function automatic write_complete;
    input [VDL_WSEQ_W-1:0] done;
    input [VDL_WSEQ_W-1:0] seq;
    reg [VDL_WSEQ_W-1:0] distance;
    begin
      distance = done - seq - 1'b1;
      write_complete = !distance[VDL_WSEQ_W-1];
    end
  endfunction

  input wire clk;
  input wire rst_n;

  // Init sweep
  input wire sweep_active;
  input wire [VDL_QPN_W-1:0] sweep_qpn;

  // Configuration
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire cfg_sq;
  input wire cq_valid;
  input wire [VDL_QPN_W-1:0] cq_qpn;
  input wire [VDL_CQ_W-1:0] cq_value;

  // Message starts
  input wire msg_wr_valid;
  input wire [VDL_QPN_W-1:0] msg_wr_qpn;
  input wire [SQ_MT_W-1:0] msg_wr_data;

  // Flush entries
  input wire entry_valid;
  input wire [VDL_QPN_W-1:0] entry_qpn;
  input wire [SQ_MT_W-1:0] entry_data;
  output wire entry_room;

  // Context updates
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire [VDL_PSN_W-1:0] upd_una;
  input wire [VDL_NUM_QP-1:0] error_vec;
  input wire reset_valid;
  input wire [VDL_QPN_W-1:0] reset_qpn;

  // Transfer errors taken by the context
  input wire dma_err_valid;
  input wire [VDL_QPN_W-1:0] dma_err_qpn;
  input wire dma_err_ready;

  // Write and READ placement fences
  input wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;
  input wire rdfence_valid;
  input wire [VDL_QPN_W-1:0] rdfence_qpn;
  input wire [VDL_PSN_W-1:0] rdfence_psn;
  input wire [VDL_WSEQ_W-1:0] rdfence_seq;

  // Flush requests
  input wire flush_valid;
  input wire [VDL_QPN_W-1:0] flush_qpn;
  input wire [IDX_W-1:0] flush_pi;
  output wire flush_room;

  // PSN lookups
  input wire lookup_valid;
  output wire lookup_ready;
  input wire [VDL_QPN_W-1:0] lookup_qpn;
  input wire [VDL_PSN_W-1:0] lookup_psn;
  output reg found_valid;
  output reg found_hit;
  output reg [VDL_QPN_W-1:0] found_qpn;
  output reg [IDX_W-1:0] found_index;
  output reg [VDL_PSN_W-1:0] found_first;
  output reg [VDL_MSN_W-1:0] found_msn;

  // Freed message slots
  output wire credit_valid;
  input wire credit_ready;
  output wire [VDL_QPN_W-1:0] credit_qpn;
  output wire [IDX_W-1:0] credit_index;

  // Completions
  output wire sq_host_cqe_valid;
  output wire [VDL_CQ_W-1:0] sq_host_cqe_cq;
  output wire [VDL_QPN_W-1:0] sq_host_cqe_qpn;
  output wire [VDL_COP_W-1:0] sq_host_cqe_opcode;
  output wire [VDL_ST_W-1:0] sq_host_cqe_status;
  output wire [VDL_WQE_IDX_W-1:0] sq_host_cqe_wqe_index;
  output wire [VDL_LEN_W-1:0] sq_host_cqe_byte_len;
  output wire [VDL_IMM_W-1:0] sq_host_cqe_imm;
  output wire [VDL_WSEQ_W-1:0] sq_host_cqe_fence;
  input wire host_sq_cqe_ready;

  // Flush ends
  output wire flushed_valid;
  input wire flushed_ready;
  output wire [VDL_QPN_W-1:0] flushed_qpn;
  output wire [IDX_W-1:0] flushed_index;

  // Row clears
  // A reconfigured QP must lose its old slots and fence. The clear waits for a cycle in which
  // neither the message table nor the fence table has another write.
  reg clear_pending;
  reg [VDL_QPN_W-1:0] clear_qpn;
  wire clear_now = sweep_active || (clear_pending && !msg_wr_valid && !rdfence_valid);
  wire [VDL_QPN_W-1:0] clear_addr = sweep_active ? sweep_qpn : clear_qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending <= 1'b0;
      clear_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      if (clear_now && !sweep_active) clear_pending <= 1'b0;
      if (cfg_valid && cfg_sq) begin
        clear_pending <= 1'b1;
        clear_qpn <= cfg_qpn;
      end
    end
  end

  // UNA table
  // A context update that meets a sweep write is held for one cycle and then written before
  // the next one, so updates of one QP stay in order.
  reg una_held_valid;
  reg [VDL_QPN_W-1:0] una_held_qpn;
  reg [VDL_PSN_W-1:0] una_held_value;
  reg una_wr_en;
  reg [VDL_QPN_W-1:0] una_wr_addr;
  reg [VDL_PSN_W-1:0] una_wr_data;

  always @(*) begin
    una_wr_en   = 1'b1;
    una_wr_addr = sweep_qpn;
    una_wr_data = {VDL_PSN_W{1'b0}};
    if (!sweep_active) begin
      if (una_held_valid) begin
        una_wr_addr = una_held_qpn;
        una_wr_data = una_held_value;
      end else begin
        una_wr_en   = upd_valid;
        una_wr_addr = upd_qpn;
        una_wr_data = upd_una;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      una_held_valid <= 1'b0;
      una_held_qpn   <= {VDL_QPN_W{1'b0}};
      una_held_value <= {VDL_PSN_W{1'b0}};
    end else begin
      if (sweep_active || una_held_valid) begin
        una_held_valid <= upd_valid || (sweep_active && una_held_valid);
        if (upd_valid) begin
          una_held_qpn   <= upd_qpn;
          una_held_value <= upd_una;
        end
      end
    end
  end

  // Flush entry queue
  // Flush entries take the table write port in cycles without a clear or a message start.
  wire entry_out_valid;
  wire [ENTRY_W-1:0] entry_out_data;
  wire [2:0] entry_fill;
  /* verilator lint_off UNUSEDSIGNAL */  // the preparation side checks entry_room
  wire entry_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire entry_take = entry_out_valid && !clear_now && !msg_wr_valid;
  wire [VDL_QPN_W-1:0] entry_out_qpn = entry_out_data[ENTRY_W-1-:VDL_QPN_W];
  wire [SQ_MT_W-1:0] entry_out_entry = entry_out_data[SQ_MT_W-1:0];

  vdl_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_in_ready),
      .in_data  ({entry_qpn, entry_data}),
      .out_valid(entry_out_valid),
      .out_ready(entry_take),
      .out_data (entry_out_data),
      .count    (entry_fill)
  );

  assign entry_room = entry_fill <= 3'd2;

  // Tables
  reg pass_valid_s0;
  reg [PASS_W-1:0] pass_kind_s0;
  reg [VDL_QPN_W-1:0] pass_qpn_s0;
  wire [VDL_PSN_W-1:0] una_rd_data;
  wire [FENCE_W-1:0] fence_rd_data;
  wire [VDL_CQ_W-1:0] cq_rd_data;
  wire [ST_W-1:0] state_rd_data;
  reg state_wr_en;
  reg [VDL_QPN_W-1:0] state_wr_addr;
  reg [ST_W-1:0] state_wr_data;
  wire [SQ_MT_SLOTS*SQ_MT_W-1:0] slots_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (VDL_PSN_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_una (
      .clk    (clk),
      .wr_en  (una_wr_en),
      .wr_addr(una_wr_addr),
      .wr_data(una_wr_data),
      .rd_en  (pass_valid_s0),
      .rd_addr(pass_qpn_s0),
      .rd_data(una_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (FENCE_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_fence (
      .clk    (clk),
      .wr_en  (clear_now || rdfence_valid),
      .wr_addr(clear_now ? clear_addr : rdfence_qpn),
      .wr_data(clear_now ? {FENCE_W{1'b0}} : {1'b1, rdfence_psn, rdfence_seq}),
      .rd_en  (pass_valid_s0),
      .rd_addr(pass_qpn_s0),
      .rd_data(fence_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_CQ_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_cq (
      .clk    (clk),
      .wr_en  (cq_valid),
      .wr_addr(cq_qpn),
      .wr_data(cq_value),
      .rd_en  (pass_valid_s0),
      .rd_addr(pass_qpn_s0),
      .rd_data(cq_rd_data)
  );

  vdl_ram_1r1w #(
      .WIDTH (ST_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_state (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data),
      .rd_en  (pass_valid_s0),
      .rd_addr(pass_qpn_s0),
      .rd_data(state_rd_data)
  );

  genvar slot;
  generate
    for (slot = 0; slot < SQ_MT_SLOTS; slot = slot + 1) begin : g_slot
      wire write_slot = msg_wr_valid && msg_wr_data[SQ_MT_INDEX_LSB+:SLOT_W] == slot;
      wire write_entry = entry_take && entry_out_entry[SQ_MT_INDEX_LSB+:SLOT_W] == slot;

      vdl_ram_1r1w #(
          .WIDTH (SQ_MT_W),
          .DEPTH (VDL_NUM_QP),
          .ADDR_W(VDL_QPN_W)
      ) u_slot (
          .clk    (clk),
          .wr_en  (clear_now || write_slot || write_entry),
          .wr_addr(clear_now ? clear_addr : msg_wr_valid ? msg_wr_qpn : entry_out_qpn),
          .wr_data(clear_now ? {SQ_MT_W{1'b0}} : msg_wr_valid ? msg_wr_data : entry_out_entry),
          .rd_en  (pass_valid_s0),
          .rd_addr(pass_qpn_s0),
          .rd_data(slots_rd_data[slot*SQ_MT_W+:SQ_MT_W])
      );
    end
  endgenerate

  // Dirty QPs
  // The next QP to check is picked a cycle ahead, round robin from the one after the current
  // pick, so the search stays off the path to the table address and a busy QP with a low
  // number never holds the others back. A pick that could not be taken is kept, and one still
  // in a pass waits for it, so the search never skips a dirty QP.
  reg [VDL_NUM_QP-1:0] dirty_vec;
  reg [VDL_NUM_QP-1:0] in_flight_vec;
  reg dirty_found;
  reg [VDL_QPN_W-1:0] dirty_qpn;
  reg [VDL_NUM_QP-1:0] dirty_mask;
  wire next_dirty_found;
  wire [VDL_QPN_W-1:0] next_dirty_qpn;
  wire take_check;

  always @(*) begin
    dirty_mask = {VDL_NUM_QP{1'b0}};
    dirty_mask[dirty_qpn] = dirty_found;
  end

  vdl_find_next #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_dirty_find (
      .vec  (dirty_vec & ~dirty_mask),
      .start(dirty_qpn + 1'b1),
      .found(next_dirty_found),
      .index(next_dirty_qpn)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_found <= 1'b0;
      dirty_qpn   <= {VDL_QPN_W{1'b0}};
    end else if (take_check || !dirty_found) begin
      dirty_found <= next_dirty_found;
      if (next_dirty_found) dirty_qpn <= next_dirty_qpn;
    end
  end

  // Open READ fences
  // Fences arrive in write order, so this queue is sorted by sequence number and only its head
  // is compared with the write count. A fence that repeats the number queued last, or finds the
  // queue full, marks its QP late instead. Late QPs are woken together once the newest late
  // fence has completed.
  reg wake_last_valid;
  reg [VDL_WSEQ_W-1:0] wake_last_seq;
  reg [VDL_NUM_QP-1:0] late_vec;
  reg late_valid;
  reg [VDL_WSEQ_W-1:0] late_seq;
  reg late_done;
  wire wake_in_ready;
  wire wake_out_valid;
  wire [WAKE_W-1:0] wake_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker reads the fill
  wire [WAKE_ADDR_W:0] wake_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_QPN_W-1:0] wake_out_qpn = wake_out_data[WAKE_W-1-:VDL_QPN_W];
  wire [VDL_WSEQ_W-1:0] wake_out_seq = wake_out_data[VDL_WSEQ_W-1:0];
  wire fence_open = rdfence_valid && !write_complete(dma_wr_done_seq, rdfence_seq);
  wire fence_repeat = wake_last_valid && rdfence_seq == wake_last_seq;
  wire wake_push = fence_open && !fence_repeat && wake_in_ready;
  wire late_push = fence_open && !wake_push;
  wire wake_pop = wake_out_valid && write_complete(dma_wr_done_seq, wake_out_seq);

  vdl_fifo_ram #(
      .WIDTH (WAKE_W),
      .DEPTH (WAKE_DEPTH),
      .ADDR_W(WAKE_ADDR_W)
  ) u_wake_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wake_push),
      .in_ready (wake_in_ready),
      .in_data  ({rdfence_qpn, rdfence_seq}),
      .out_valid(wake_out_valid),
      .out_ready(wake_pop),
      .out_data (wake_out_data),
      .count    (wake_fill)
  );

  // The release compares in one cycle and ORs the vector in the next, so a QP marked late in
  // the compare cycle waits for the next release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_last_valid <= 1'b0;
      wake_last_seq <= {VDL_WSEQ_W{1'b0}};
      late_vec <= {VDL_NUM_QP{1'b0}};
      late_valid <= 1'b0;
      late_seq <= {VDL_WSEQ_W{1'b0}};
      late_done <= 1'b0;
    end else begin
      if (wake_push) begin
        wake_last_valid <= 1'b1;
        wake_last_seq   <= rdfence_seq;
      end
      late_done <= late_valid && !late_push && write_complete(dma_wr_done_seq, late_seq);
      if (late_done) begin
        late_vec   <= {VDL_NUM_QP{1'b0}};
        late_valid <= 1'b0;
      end
      if (late_push) begin
        late_vec[rdfence_qpn] <= 1'b1;
        late_valid <= 1'b1;
        late_seq <= rdfence_seq;
      end
    end
  end

  // Flush queue
  wire flush_out_valid;
  wire flush_pop;
  wire [FLUSH_W-1:0] flush_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the state loop checks flush_room
  wire flush_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] flush_fill;

  vdl_fifo #(
      .WIDTH (FLUSH_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_flush_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flush_valid),
      .in_ready (flush_in_ready),
      .in_data  ({flush_qpn, flush_pi}),
      .out_valid(flush_out_valid),
      .out_ready(flush_pop),
      .out_data (flush_out_data),
      .count    (flush_fill)
  );

  assign flush_room = flush_fill <= 4'd4;

  // Output queues
  wire [3:0] cqe_fill;
  wire [3:0] credit_fill;
  wire out_room = cqe_fill <= 4'd4 && credit_fill <= 4'd4;

  // Pass selection
  // A QP is never in two passes at once, so no state is forwarded between passes.
  reg pass_valid_s1;
  reg [PASS_W-1:0] pass_kind_s1;
  reg [VDL_QPN_W-1:0] pass_qpn_s1;
  reg [VDL_PSN_W-1:0] pass_psn_s1;
  reg [IDX_W-1:0] pass_pi_s1;
  reg pass_valid_s2;
  reg [PASS_W-1:0] pass_kind_s2;
  reg [VDL_QPN_W-1:0] pass_qpn_s2;
  wire [VDL_QPN_W-1:0] flush_head_qpn = flush_out_data[FLUSH_W-1-:VDL_QPN_W];
  wire flush_free = !in_flight_vec[flush_head_qpn];
  wire lookup_free = !in_flight_vec[lookup_qpn];
  wire take_reset = !sweep_active && cfg_valid && cfg_sq;
  wire take_flush = !sweep_active && !take_reset && flush_out_valid && flush_free;
  wire take_lookup = !sweep_active && !take_reset && !take_flush && lookup_valid && lookup_free;
  assign take_check = !sweep_active && !take_reset && !take_flush && !take_lookup &&
      dirty_found && !in_flight_vec[dirty_qpn] && out_room;

  assign flush_pop = take_flush;
  assign lookup_ready = take_lookup;

  always @(*) begin
    pass_valid_s0 = take_reset || take_flush || take_lookup || take_check;
    pass_kind_s0  = PASS_CHECK;
    pass_qpn_s0   = dirty_qpn;
    if (take_reset) begin
      pass_kind_s0 = PASS_RESET;
      pass_qpn_s0  = cfg_qpn;
    end else if (take_flush) begin
      pass_kind_s0 = PASS_FLUSH;
      pass_qpn_s0  = flush_head_qpn;
    end else if (take_lookup) begin
      pass_kind_s0 = PASS_LOOKUP;
      pass_qpn_s0  = lookup_qpn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s1 <= 1'b0;
      pass_kind_s1 <= PASS_CHECK;
      pass_qpn_s1 <= {VDL_QPN_W{1'b0}};
      pass_psn_s1 <= {VDL_PSN_W{1'b0}};
      pass_pi_s1 <= {IDX_W{1'b0}};
    end else begin
      pass_valid_s1 <= pass_valid_s0;
      pass_kind_s1 <= pass_kind_s0;
      pass_qpn_s1 <= pass_qpn_s0;
      pass_psn_s1 <= lookup_psn;
      pass_pi_s1 <= flush_out_data[IDX_W-1:0];
    end
  end

  // Oldest slot and lookup match
  wire [IDX_W-1:0] cmpl_index_s1 = state_rd_data[IDX_W-1:0];
  wire [SQ_MT_W-1:0] oldest_s1 = slots_rd_data[cmpl_index_s1[SLOT_W-1:0]*SQ_MT_W+:SQ_MT_W];
  reg [SQ_MT_SLOTS-1:0] match_s1;
  wire match_found;
  wire [SLOT_W-1:0] match_slot;

  integer slot_index;
  always @(*) begin : slot_match
    reg [SQ_MT_W-1:0] entry;
    reg [VDL_PSN_W-1:0] into;
    reg [VDL_PSN_W-1:0] span;
    reg [IDX_W-1:0] age;
    for (slot_index = 0; slot_index < SQ_MT_SLOTS; slot_index = slot_index + 1) begin
      entry = slots_rd_data[slot_index*SQ_MT_W+:SQ_MT_W];
      into = pass_psn_s1 - entry[SQ_MT_FIRST_LSB+:VDL_PSN_W];
      span = entry[SQ_MT_LAST_LSB+:VDL_PSN_W] - entry[SQ_MT_FIRST_LSB+:VDL_PSN_W];
      age = entry[SQ_MT_INDEX_LSB+:IDX_W] - cmpl_index_s1;
      match_s1[slot_index] = entry[SQ_MT_VALID] && age < SQ_MT_SLOTS && into <= span;
    end
  end

  vdl_pri_enc #(
      .N    (SQ_MT_SLOTS),
      .IDX_W(SLOT_W)
  ) u_match_enc (
      .vec  (match_s1),
      .found(match_found),
      .index(match_slot)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // a lookup returns only what a retransmission needs
  wire [SQ_MT_W-1:0] matched_s1 = slots_rd_data[match_slot*SQ_MT_W+:SQ_MT_W];

  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid <= 1'b0;
      found_hit   <= 1'b0;
      found_qpn   <= {VDL_QPN_W{1'b0}};
      found_index <= {IDX_W{1'b0}};
      found_first <= {VDL_PSN_W{1'b0}};
      found_msn   <= {VDL_MSN_W{1'b0}};
    end else begin
      found_valid <= pass_valid_s1 && pass_kind_s1 == PASS_LOOKUP;
      found_hit   <= match_found;
      found_qpn   <= pass_qpn_s1;
      found_index <= matched_s1[SQ_MT_INDEX_LSB+:IDX_W];
      found_first <= matched_s1[SQ_MT_FIRST_LSB+:VDL_PSN_W];
      found_msn   <= matched_s1[SQ_MT_MSN_LSB+:VDL_MSN_W];
    end
  end

  // Decision stage registers
  // The write count only moves forward, so a fence seen complete here is still complete in
  // the decision stage.
  wire fence_done_s1 = write_complete(dma_wr_done_seq, fence_rd_data[VDL_WSEQ_W-1:0]);
  reg fence_done_s2;
  reg [ST_W-1:0] state_s2;
  reg [SQ_MT_W-1:0] oldest_s2;
  reg [VDL_PSN_W-1:0] una_s2;
  reg [FENCE_W-1:0] fence_s2;
  reg [VDL_CQ_W-1:0] cq_s2;
  reg [IDX_W-1:0] pi_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s2 <= 1'b0;
      pass_kind_s2 <= PASS_CHECK;
      pass_qpn_s2 <= {VDL_QPN_W{1'b0}};
      state_s2 <= {ST_W{1'b0}};
      oldest_s2 <= {SQ_MT_W{1'b0}};
      una_s2 <= {VDL_PSN_W{1'b0}};
      fence_s2 <= {FENCE_W{1'b0}};
      fence_done_s2 <= 1'b0;
      cq_s2 <= {VDL_CQ_W{1'b0}};
      pi_s2 <= {IDX_W{1'b0}};
    end else begin
      pass_valid_s2 <= pass_valid_s1 && pass_kind_s1 != PASS_LOOKUP;
      pass_kind_s2 <= pass_kind_s1;
      pass_qpn_s2 <= pass_qpn_s1;
      state_s2 <= state_rd_data;
      oldest_s2 <= oldest_s1;
      una_s2 <= una_rd_data;
      fence_s2 <= fence_rd_data;
      fence_done_s2 <= fence_done_s1;
      cq_s2 <= cq_rd_data;
      pi_s2 <= pass_pi_s1;
    end
  end

  // Completion decision
  wire [IDX_W-1:0] cmpl_index = state_s2[IDX_W-1:0];
  wire flush_armed = state_s2[IDX_W];
  wire [IDX_W-1:0] flush_limit = state_s2[IDX_W+1+:IDX_W];
  wire started = oldest_s2[SQ_MT_VALID] && oldest_s2[SQ_MT_INDEX_LSB+:IDX_W] == cmpl_index;
  wire flush_entry = oldest_s2[SQ_MT_FLUSH];
  wire [VDL_PSN_W-1:0] first_psn = oldest_s2[SQ_MT_FIRST_LSB+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] last_psn = oldest_s2[SQ_MT_LAST_LSB+:VDL_PSN_W];
  wire [VDL_WOP_W-1:0] oldest_wop = oldest_s2[SQ_MT_WOP_LSB+:VDL_WOP_W];
  wire [VDL_PSN_W-1:0] una_past = una_s2 - last_psn;
  wire acked = una_past != {VDL_PSN_W{1'b0}} && una_past < PSN_HALF;
  wire fence_valid = fence_s2[FENCE_W-1];
  wire [VDL_PSN_W-1:0] fence_psn = fence_s2[VDL_WSEQ_W+:VDL_PSN_W];
  wire [VDL_WSEQ_W-1:0] fence_seq = fence_s2[VDL_WSEQ_W-1:0];
  wire [VDL_PSN_W-1:0] fence_past = fence_psn - last_psn;
  wire [VDL_PSN_W-1:0] fence_into = fence_psn - first_psn;
  wire is_read = oldest_wop == VDL_WOP_READ;
  wire placed = !is_read || (fence_valid && fence_past < PSN_HALF);
  wire done_ok = started && !flush_entry && acked && placed;
  wire in_error = error_vec[pass_qpn_s2];

  // A READ whose responses have reached the fence table, even in part, completes only once that
  // fence write has completed. Its QP is woken by the fence queue then, and CQEs of other QPs
  // go on meanwhile. A fence from before the READ is ignored, since its number can be old
  // enough to read as open again.
  wire read_fenced = is_read && started && !flush_entry && fence_valid && fence_into < PSN_HALF;
  wire fence_hold = read_fenced && !fence_done_s2;

  // Every flushed WQE waits for its table entry, written by its first packet or by the flush
  // walk, so its CQE carries its own opcode and length.
  wire flushing = in_error && flush_armed && cmpl_index != flush_limit && started;
  wire check = pass_valid_s2 && pass_kind_s2 == PASS_CHECK;
  wire complete = check && !fence_hold && (in_error ? flushing : done_ok);
  wire marked = state_s2[ST_MARKED];
  wire flush_mark = check && in_error && flush_armed && cmpl_index == flush_limit && !marked;
  wire cqe_push = complete || flush_mark;
  reg [VDL_COP_W-1:0] cqe_opcode;

  always @(*) begin
    case (oldest_wop)
      VDL_WOP_SEND: cqe_opcode = VDL_COP_SEND;
      VDL_WOP_WRITE: cqe_opcode = VDL_COP_WRITE;
      VDL_WOP_WRITE_IMM: cqe_opcode = VDL_COP_WRITE_IMM;
      default: cqe_opcode = VDL_COP_READ;
    endcase
  end

  // A WQE still here when its QP is in error flushes, even with every PSN acknowledged, so an
  // OK completion never follows a FLUSH of its QP.
  wire [VDL_LEN_W-1:0] cqe_length = oldest_s2[SQ_MT_LEN_LSB+:VDL_LEN_W];
  wire [VDL_ST_W-1:0] cqe_status = done_ok && !in_error ? VDL_ST_OK : VDL_ST_FLUSH;
  wire [VDL_WSEQ_W-1:0] cqe_fence = read_fenced ? fence_seq : dma_wr_done_seq - 1'b1;

  // A QP that has left the error state drops its flush limit, so a later error waits for its
  // own flush request.
  wire disarm = check && !in_error && (flush_armed || marked);

  always @(*) begin
    state_wr_en = pass_valid_s2 && (pass_kind_s2 != PASS_CHECK || complete || flush_mark || disarm);
    state_wr_addr = pass_qpn_s2;
    state_wr_data = state_s2;
    case (pass_kind_s2)
      PASS_RESET: state_wr_data = {ST_W{1'b0}};
      PASS_FLUSH: state_wr_data = {marked && pi_s2 == flush_limit, pi_s2, 1'b1, cmpl_index};
      default: begin
        if (complete) state_wr_data[IDX_W-1:0] = cmpl_index + 1'b1;
        if (flush_mark) state_wr_data[ST_MARKED] = 1'b1;
        if (disarm) begin
          state_wr_data[IDX_W] = 1'b0;
          state_wr_data[ST_MARKED] = 1'b0;
        end
      end
    endcase
    if (sweep_active) begin
      state_wr_en   = 1'b1;
      state_wr_addr = sweep_qpn;
      state_wr_data = {ST_W{1'b0}};
    end
  end

  // Transfer errors
  // The READ fence is sent when the response's placement write is requested, and the DMA holds
  // its write count below a failed write until the context takes the error. We therefore mark
  // the QP at that take, a few cycles before its move to ERROR reaches error_vec. From then on
  // every CQE of the QP still queued, whatever its opcode, leaves with FLUSH, so a READ that
  // turns to FLUSH here is never followed by an OK CQE of its QP.
  reg [VDL_NUM_QP-1:0] failed;
  wire err_take = dma_err_valid && dma_err_ready;
  wire queued_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) failed <= {VDL_NUM_QP{1'b0}};
    else begin
      if (cfg_valid && cfg_sq) failed[cfg_qpn] <= 1'b0;
      if (reset_valid) failed[reset_qpn] <= 1'b0;
      if (err_take) failed[dma_err_qpn] <= 1'b1;
    end
  end

  // Completion queue
  /* verilator lint_off UNUSEDSIGNAL */  // a pass starts only with room for its CQE
  wire cqe_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CQE_W-1:0] cqe_out_data;
  wire cqe_out_valid;
  wire cqe_pop;
  wire cqe_marker;

  // A QP that reaches its flush limit queues a marker behind its last CQEs, so the state loop
  // sees the end of the flush only after vdl_host has taken every one of them.
  vdl_fifo #(
      .WIDTH (CQE_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cqe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cqe_push),
      .in_ready(cqe_in_ready),
      .in_data({
        flush_mark, cq_s2, pass_qpn_s2, cqe_opcode, cqe_status, cmpl_index, cqe_length, cqe_fence
      }),
      .out_valid(cqe_out_valid),
      .out_ready(cqe_pop),
      .out_data(cqe_out_data),
      .count(cqe_fill)
  );

  wire [VDL_ST_W-1:0] queued_status;

  assign {cqe_marker, sq_host_cqe_cq, sq_host_cqe_qpn, sq_host_cqe_opcode, queued_status,
          sq_host_cqe_wqe_index, sq_host_cqe_byte_len, sq_host_cqe_fence} = cqe_out_data;
  assign sq_host_cqe_status = queued_flush ? VDL_ST_FLUSH : queued_status;
  assign sq_host_cqe_valid = cqe_out_valid && !cqe_marker;
  assign sq_host_cqe_imm = {VDL_IMM_W{1'b0}};
  assign cqe_pop = cqe_out_valid && (cqe_marker ? flushed_ready : host_sq_cqe_ready);
  assign queued_flush = failed[sq_host_cqe_qpn] || error_vec[sq_host_cqe_qpn] ||
      (err_take && dma_err_qpn == sq_host_cqe_qpn);
  assign flushed_valid = cqe_out_valid && cqe_marker;
  assign flushed_qpn = sq_host_cqe_qpn;
  assign flushed_index = sq_host_cqe_wqe_index;

  // Freed slots for the state loop
  /* verilator lint_off UNUSEDSIGNAL */  // a pass starts only with room for its credit
  wire credit_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CREDIT_W-1:0] credit_out_data;

  vdl_fifo #(
      .WIDTH (CREDIT_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_credit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (complete),
      .in_ready (credit_in_ready),
      .in_data  ({pass_qpn_s2, cmpl_index + 1'b1}),
      .out_valid(credit_valid),
      .out_ready(credit_ready),
      .out_data (credit_out_data),
      .count    (credit_fill)
  );

  assign {credit_qpn, credit_index} = credit_out_data;

  // Dirty and in-flight vectors
  // A fence or an update marks the QP only once its write has reached the table, so the next
  // pass reads it.
  reg mark_una_valid;
  reg [VDL_QPN_W-1:0] mark_una_qpn;
  reg mark_fence_valid;
  reg [VDL_QPN_W-1:0] mark_fence_qpn;
  reg mark_msg_valid;
  reg [VDL_QPN_W-1:0] mark_msg_qpn;
  reg mark_wake_valid;
  reg [VDL_QPN_W-1:0] mark_wake_qpn;
  reg [VDL_NUM_QP-1:0] dirty_next;

  always @(*) begin
    dirty_next = dirty_vec;
    if (take_check) dirty_next[dirty_qpn] = 1'b0;
    if (mark_una_valid) dirty_next[mark_una_qpn] = 1'b1;
    if (mark_fence_valid) dirty_next[mark_fence_qpn] = 1'b1;
    if (mark_msg_valid) dirty_next[mark_msg_qpn] = 1'b1;
    if (mark_wake_valid) dirty_next[mark_wake_qpn] = 1'b1;
    if (pass_valid_s2 && (complete || pass_kind_s2 == PASS_FLUSH)) dirty_next[pass_qpn_s2] = 1'b1;
    if (late_done) dirty_next = dirty_next | late_vec;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vec <= {VDL_NUM_QP{1'b0}};
      in_flight_vec <= {VDL_NUM_QP{1'b0}};
      mark_una_valid <= 1'b0;
      mark_una_qpn <= {VDL_QPN_W{1'b0}};
      mark_fence_valid <= 1'b0;
      mark_fence_qpn <= {VDL_QPN_W{1'b0}};
      mark_msg_valid <= 1'b0;
      mark_msg_qpn <= {VDL_QPN_W{1'b0}};
      mark_wake_valid <= 1'b0;
      mark_wake_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      mark_una_valid <= una_wr_en && !sweep_active;
      mark_una_qpn <= una_wr_addr;
      mark_fence_valid <= rdfence_valid && !clear_now;
      mark_fence_qpn <= rdfence_qpn;
      mark_msg_valid <= msg_wr_valid || entry_take;
      mark_msg_qpn <= msg_wr_valid ? msg_wr_qpn : entry_out_qpn;
      mark_wake_valid <= wake_pop;
      mark_wake_qpn <= wake_out_qpn;
      dirty_vec <= dirty_next;
      if (pass_valid_s2) in_flight_vec[pass_qpn_s2] <= 1'b0;
      if (pass_valid_s1 && pass_kind_s1 == PASS_LOOKUP) in_flight_vec[pass_qpn_s1] <= 1'b0;
      if (pass_valid_s0) in_flight_vec[pass_qpn_s0] <= 1'b1;
    end
  end

endmodule
