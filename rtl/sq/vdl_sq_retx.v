// Retransmission preparation with a cursor per QP.
// Each QP owns two step slots and two retransmission rows of vdl_sq_issue. A step takes a
// marked PSN with a retransmit op and looks it up in the message table in a slot, is prepared
// into a free row, and gives the slot back once it is offered, so the next two PSNs are already
// taken and looked up while two resends wait for their grants.
// The cursor remembers which message the re-read WQE buffer holds, so a step of the same message
// goes straight to translation and only a step that enters another message re-reads its WQE.
// Up to sixteen steps of any QPs are in motion at once, which bounds every queue between them.
module vdl_sq_retx (
    clk,
    rst_n,
    mtu_valid,
    mtu_qpn,
    mtu_value,
    clear_valid,
    clear_qpn,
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
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_ADDR_W = 4;
  localparam [QUEUE_ADDR_W:0] MOTION_LIMIT = QUEUE_DEPTH;
  localparam LOOKUP_W = VDL_QPN_W + 3 + VDL_PSN_W;
  localparam KEY_W = IDX_W + VDL_PSN_W;
  localparam PACKET_W = VDL_LEN_W + VDL_MTU_W + VDL_PSN_W + VDL_MSN_W;
  localparam OLDER_W = 2;
  localparam STEP_W = KEY_W + PACKET_W + OLDER_W;
  localparam HISTORY_W = 3 * VDL_PSN_W;
  localparam PREP_W = VDL_QPN_W + IDX_W + PACKET_W;
  localparam AGE_W = 6;

  input wire clk;
  input wire rst_n;

  // MTU table
  input wire mtu_valid;
  input wire [VDL_QPN_W-1:0] mtu_qpn;
  input wire [VDL_MTU_W-1:0] mtu_value;

  // SQ set up again
  input wire clear_valid;
  input wire [VDL_QPN_W-1:0] clear_qpn;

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

  // QPs with a step in any phase
  output wire [VDL_NUM_QP-1:0] busy_vec;

  // Per-QP flags
  reg [VDL_NUM_QP-1:0] pending_vec;
  reg [VDL_NUM_QP-1:0] op_vec;
  reg [VDL_NUM_QP-1:0] op_slot_vec;
  reg [VDL_NUM_QP-1:0] used_0_vec;
  reg [VDL_NUM_QP-1:0] used_1_vec;
  reg [VDL_NUM_QP-1:0] stored_0_vec;
  reg [VDL_NUM_QP-1:0] stored_1_vec;
  reg [VDL_NUM_QP-1:0] older_vec;
  reg [VDL_NUM_QP-1:0] front_vec;
  reg [VDL_NUM_QP-1:0] front_slot_vec;
  reg [VDL_NUM_QP-1:0] rows_1_vec;
  reg [VDL_NUM_QP-1:0] rows_2_vec;
  reg [VDL_NUM_QP-1:0] cursor_vec;
  reg [QUEUE_ADDR_W:0] motion;

  // Rows held by offered steps, one or two (rows_2_vec)
  wire [VDL_NUM_QP-1:0] rows_vec = rows_1_vec | rows_2_vec;
  assign busy_vec = used_0_vec | used_1_vec | rows_vec;

  // The head is the older of the used slots. It is released once stored, while a row is free.
  // The front flags mark the step in preparation.
  wire [VDL_NUM_QP-1:0] head_1_vec = used_1_vec & (~used_0_vec | older_vec);
  wire [VDL_NUM_QP-1:0] head_stored_vec = (head_1_vec & stored_1_vec) |
      (~head_1_vec & stored_0_vec);

  // Start
  // A QP takes its next PSN while a slot is free and no op of its own is in flight. Release
  // goes first for the last place in motion, so stored steps can always drain.
  wire start_found;
  wire [VDL_QPN_W-1:0] start_pick;
  reg [VDL_QPN_W-1:0] start_pointer;
  reg start_valid;
  reg [VDL_QPN_W-1:0] start_qpn_q;
  wire release_go;
  wire start_room = motion < MOTION_LIMIT - 1'b1;
  wire start_go = start_found && start_room && (!start_valid || op_ready);
  wire start_slot = used_0_vec[start_pick];

  vdl_find_next #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_start_find (
      .vec  (pending_vec & rts_vec & ~error_vec & ~op_vec & ~(used_0_vec & used_1_vec)),
      .start(start_pointer),
      .found(start_found),
      .index(start_pick)
  );

  assign op_valid = start_valid;
  assign op_qpn   = start_qpn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      start_qpn_q <= {VDL_QPN_W{1'b0}};
      start_pointer <= {VDL_QPN_W{1'b0}};
    end else begin
      if (start_go) begin
        start_valid <= 1'b1;
        start_qpn_q <= start_pick;
        start_pointer <= start_pick + 1'b1;
      end else if (op_ready) begin
        start_valid <= 1'b0;
      end
    end
  end

  // Lookup queue
  wire op_hit = op_rsp_valid && op_rsp_ok;
  wire op_miss = op_rsp_valid && !op_rsp_ok;
  wire op_slot = op_slot_vec[op_rsp_qpn];

  // A PSN taken while older steps of the QP are still to be validated may have been marked
  // again for one of them, which serves the new mark when it leaves. The step keeps how many
  // older steps there were, up to three, and is dropped at release if it names the PSN of one
  // of them. They are the last ones released before it.
  wire op_older_slot = op_slot ? used_0_vec[op_rsp_qpn] : used_1_vec[op_rsp_qpn];
  wire op_resent = resent_valid && resent_qpn == op_rsp_qpn && rows_vec[op_rsp_qpn];
  wire [OLDER_W-1:0] op_rows = {rows_2_vec[op_rsp_qpn], rows_1_vec[op_rsp_qpn]};
  wire [OLDER_W-1:0] op_older = op_rows - {1'b0, op_resent} + {1'b0, op_older_slot};
  /* verilator lint_off UNUSEDSIGNAL */  // the motion count bounds every queue
  wire lookup_in_ready;
  wire [QUEUE_ADDR_W:0] lookup_fill;
  wire looking_in_ready;
  wire looking_out_valid;
  wire [QUEUE_ADDR_W:0] looking_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOOKUP_W-1:0] lookup_out_data;
  wire lookup_take = lookup_valid && lookup_ready;

  vdl_fifo #(
      .WIDTH (LOOKUP_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_lookup_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_hit),
      .in_ready (lookup_in_ready),
      .in_data  ({op_rsp_qpn, op_slot, op_older, op_rsp_res[VDL_R_RETX_PSN_LSB+:VDL_PSN_W]}),
      .out_valid(lookup_valid),
      .out_ready(lookup_ready),
      .out_data (lookup_out_data),
      .count    (lookup_fill)
  );

  assign lookup_qpn = lookup_out_data[LOOKUP_W-1-:VDL_QPN_W];
  assign lookup_psn = lookup_out_data[VDL_PSN_W-1:0];

  // The message table answers lookups in order, so slot, count and PSN wait here for the answer.
  wire [VDL_PSN_W+2:0] looking_out_data;

  vdl_fifo #(
      .WIDTH (3 + VDL_PSN_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_looking_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_take),
      .in_ready (looking_in_ready),
      .in_data  (lookup_out_data[VDL_PSN_W+2:0]),
      .out_valid(looking_out_valid),
      .out_ready(found_valid),
      .out_data (looking_out_data),
      .count    (looking_fill)
  );

  // Found stage
  wire [VDL_MTU_W-1:0] mtu_rd_data;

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
  reg found_slot_s1;
  reg [OLDER_W-1:0] found_older_s1;
  reg [VDL_PSN_W-1:0] found_psn_s1;
  reg [IDX_W-1:0] found_index_s1;
  reg [VDL_PSN_W-1:0] found_first_s1;
  reg [VDL_MSN_W-1:0] found_msn_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_s1 <= 1'b0;
      found_hit_s1   <= 1'b0;
      found_qpn_s1   <= {VDL_QPN_W{1'b0}};
      found_slot_s1  <= 1'b0;
      found_older_s1 <= {OLDER_W{1'b0}};
      found_psn_s1   <= {VDL_PSN_W{1'b0}};
      found_index_s1 <= {IDX_W{1'b0}};
      found_first_s1 <= {VDL_PSN_W{1'b0}};
      found_msn_s1   <= {VDL_MSN_W{1'b0}};
    end else begin
      found_valid_s1 <= found_valid;
      found_hit_s1   <= found_hit;
      found_qpn_s1   <= found_qpn;
      found_slot_s1  <= looking_out_data[VDL_PSN_W+2];
      found_older_s1 <= looking_out_data[VDL_PSN_W+:OLDER_W];
      found_psn_s1   <= looking_out_data[VDL_PSN_W-1:0];
      found_index_s1 <= found_index;
      found_first_s1 <= found_first;
      found_msn_s1   <= found_msn;
    end
  end

  // The offset of a retransmitted packet is (PSN - first PSN) x MTU, a shift by 8 + code.
  wire [VDL_PSN_W-1:0] psn_into = found_psn_s1 - found_first_s1;
  wire [3:0] mtu_shift = 4'd8 + {1'b0, mtu_rd_data};
  wire [VDL_LEN_W-1:0] offset = {{(VDL_LEN_W - VDL_PSN_W) {1'b0}}, psn_into} << mtu_shift;
  wire found_use = found_valid_s1 && found_hit_s1;
  wire found_lost = found_valid_s1 && !found_hit_s1;

  // Steps, two per QP
  // The re-read answer and the cursor check share the step read port. A re-read answer cannot
  // wait, so the picked release holds for a cycle when one arrives.
  reg release_valid;
  reg [VDL_QPN_W-1:0] release_qpn;
  reg release_s1;
  reg [VDL_QPN_W-1:0] release_qpn_s1;
  reg refetch_s1;
  reg refetch_err_s1;
  reg [VDL_QPN_W-1:0] refetch_qpn_s1;
  wire release_found;
  wire [VDL_QPN_W-1:0] release_pick;
  reg [VDL_QPN_W-1:0] release_pointer;
  wire release_read = release_valid && !refetched_valid;
  wire [STEP_W-1:0] step_rd_data;
  wire step_rd_en = refetched_valid || release_read;
  wire [VDL_QPN_W-1:0] step_rd_qpn = refetched_valid ? refetched_qpn : release_qpn;

  vdl_ram_1r1w #(
      .WIDTH (STEP_W),
      .DEPTH (2 * VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W + 1)
  ) u_step (
      .clk    (clk),
      .wr_en  (found_use),
      .wr_addr({found_qpn_s1, found_slot_s1}),
      .wr_data({
        found_index_s1, found_first_s1, offset, mtu_rd_data, found_psn_s1, found_msn_s1, found_older_s1
      }),
      .rd_en  (step_rd_en),
      .rd_addr({step_rd_qpn, front_slot_vec[step_rd_qpn]}),
      .rd_data(step_rd_data)
  );

  // Release of a QP's oldest step
  assign release_go = release_found && (!release_valid || release_read) && motion < MOTION_LIMIT;

  vdl_find_next #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_release_find (
      .vec  (head_stored_vec & ~front_vec & ~rows_2_vec),
      .start(release_pointer),
      .found(release_found),
      .index(release_pick)
  );

  // Cursor: the message whose WQE the re-read buffer holds
  wire [KEY_W-1:0] cursor_rd_data;
  wire [KEY_W-1:0] step_key = step_rd_data[STEP_W-1-:KEY_W];
  wire [IDX_W-1:0] step_index = step_rd_data[STEP_W-1-:IDX_W];
  wire [PACKET_W-1:0] step_packet = step_rd_data[OLDER_W+:PACKET_W];
  wire [VDL_PSN_W-1:0] step_psn = step_rd_data[VDL_MSN_W+OLDER_W+:VDL_PSN_W];
  wire [OLDER_W-1:0] step_older = step_rd_data[OLDER_W-1:0];

  vdl_ram_1r1w #(
      .WIDTH (KEY_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_cursor (
      .clk    (clk),
      .wr_en  (refetch_s1 && !refetch_err_s1),
      .wr_addr(refetch_qpn_s1),
      .wr_data(step_key),
      .rd_en  (release_read),
      .rd_addr(release_qpn),
      .rd_data(cursor_rd_data)
  );

  // PSNs of the last three steps released per QP, the newest in the low bits
  wire [HISTORY_W-1:0] history_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (HISTORY_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_history (
      .clk    (clk),
      .wr_en  (release_s1),
      .wr_addr(release_qpn_s1),
      .wr_data({history_rd_data[0+:2*VDL_PSN_W], step_psn}),
      .rd_en  (release_read),
      .rd_addr(release_qpn),
      .rd_data(history_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_qpn <= {VDL_QPN_W{1'b0}};
      release_pointer <= {VDL_QPN_W{1'b0}};
      release_s1 <= 1'b0;
      release_qpn_s1 <= {VDL_QPN_W{1'b0}};
      refetch_s1 <= 1'b0;
      refetch_err_s1 <= 1'b0;
      refetch_qpn_s1 <= {VDL_QPN_W{1'b0}};
    end else begin
      if (release_go) begin
        release_valid   <= 1'b1;
        release_qpn     <= release_pick;
        release_pointer <= release_pick + 1'b1;
      end else if (release_read) begin
        release_valid <= 1'b0;
      end
      release_s1 <= release_read;
      if (release_read) release_qpn_s1 <= release_qpn;
      refetch_s1 <= refetched_valid;
      refetch_err_s1 <= refetched_err;
      refetch_qpn_s1 <= refetched_qpn;
    end
  end

  // Released step: translate at once if the cursor holds its message, otherwise re-read
  wire release_errored = error_vec[release_qpn_s1] ||
      error_set_valid && error_set_qpn == release_qpn_s1;
  wire release_cached = cursor_vec[release_qpn_s1] && cursor_rd_data == step_key;
  wire [VDL_PSN_W-1:0] history_0 = history_rd_data[0+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] history_1 = history_rd_data[VDL_PSN_W+:VDL_PSN_W];
  wire [VDL_PSN_W-1:0] history_2 = history_rd_data[2*VDL_PSN_W+:VDL_PSN_W];
  wire release_served = step_older >= 2'd1 && step_psn == history_0 ||
      step_older >= 2'd2 && step_psn == history_1 || step_older == 2'd3 && step_psn == history_2;
  wire release_bad = release_s1 && (release_errored || release_served);
  wire release_direct = release_s1 && !release_bad && release_cached;
  wire release_reread = release_s1 && !release_bad && !release_cached;
  wire refetch_bad = refetch_s1 && refetch_err_s1;
  wire refetch_good = refetch_s1 && !refetch_err_s1;

  /* verilator lint_off UNUSEDSIGNAL */  // the motion count bounds every queue
  wire reread_in_ready;
  wire [QUEUE_ADDR_W:0] reread_fill;
  wire prep_in_ready;
  wire [QUEUE_ADDR_W:0] prep_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_QPN_W+IDX_W-1:0] reread_out_data;

  vdl_fifo #(
      .WIDTH (VDL_QPN_W + IDX_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_reread_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_reread),
      .in_ready (reread_in_ready),
      .in_data  ({release_qpn_s1, step_index}),
      .out_valid(reread_valid),
      .out_ready(reread_ready),
      .out_data (reread_out_data),
      .count    (reread_fill)
  );

  assign {reread_qpn, reread_index} = reread_out_data;

  // Preparation queue
  // A step that comes back from its re-read after its QP entered ERROR still goes to
  // preparation, and the done result drops it there.
  wire prep_push = release_direct || refetch_good;
  wire [VDL_QPN_W-1:0] prep_push_qpn = release_s1 ? release_qpn_s1 : refetch_qpn_s1;
  wire [PREP_W-1:0] prep_out_data;

  vdl_fifo #(
      .WIDTH (PREP_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_prep_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prep_push),
      .in_ready (prep_in_ready),
      .in_data  ({prep_push_qpn, step_index, step_packet}),
      .out_valid(prep_valid),
      .out_ready(prep_ready),
      .out_data (prep_out_data),
      .count    (prep_fill)
  );

  assign {prep_qpn, prep_index, prep_offset, prep_mtu, prep_psn, prep_msn} = prep_out_data;

  // Done and resent
  // A step that finishes after its QP entered ERROR is dropped here. It was never offered, so
  // the error pulse found nothing to drop, and the QP must not stay busy or it never flushes.
  wire done_errored = error_vec[done_qpn] || error_set_valid && error_set_qpn == done_qpn;
  wire done_good = done_valid && done_ok && !done_errored;
  wire done_bad = done_valid && !done_good;
  wire error_drop = error_set_valid && rows_vec[error_set_qpn];

  // Front step ends: at most one per source per cycle, each naming its QP
  wire release_end = release_bad;
  wire refetch_end = refetch_bad;
  wire done_end = done_bad;
  // The op of an offer that the error pulse dropped still reports back, and is ignored
  wire resent_end = resent_valid && rows_vec[resent_qpn];
  wire drop_end = error_drop;

  // Row counts. An offer and a resend of the same QP in one cycle leave its count as it is.
  wire rows_same = done_good && resent_end && done_qpn == resent_qpn;
  wire [1:0] done_rows = {rows_2_vec[done_qpn], rows_1_vec[done_qpn]};
  wire [1:0] done_rows_next = done_rows + 2'd1;
  wire [1:0] resent_rows = {rows_2_vec[resent_qpn], rows_1_vec[resent_qpn]};
  wire [1:0] resent_rows_next = resent_rows - 2'd1;

  // Steps in motion, from start to stored and from release to done
  wire [2:0] motion_up = {2'b00, start_go} + {2'b00, release_go};
  wire [2:0] motion_down_a = {2'b00, op_miss} + {2'b00, found_valid_s1} + {2'b00, release_bad};
  wire [2:0] motion_down_b = {2'b00, refetch_bad} + {2'b00, done_valid};
  wire [QUEUE_ADDR_W:0] motion_next = motion + {{(QUEUE_ADDR_W - 2) {1'b0}}, motion_up} -
      {{(QUEUE_ADDR_W - 2) {1'b0}}, motion_down_a} - {{(QUEUE_ADDR_W - 2) {1'b0}}, motion_down_b};

  // Cursor aging
  // A ring slot and a first PSN repeat only after 2^24 PSNs, far more than a QP sends while we
  // visit every cursor once (64 x 1,024 cycles), so clearing one cursor every 64 cycles keeps
  // a stale cursor from ever matching.
  reg [VDL_QPN_W+AGE_W-1:0] age_count;
  wire age_clear = age_count[AGE_W-1:0] == {AGE_W{1'b0}};
  wire [VDL_QPN_W-1:0] age_qpn = age_count[VDL_QPN_W+AGE_W-1:AGE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      motion <= {(QUEUE_ADDR_W + 1) {1'b0}};
      age_count <= {(VDL_QPN_W + AGE_W) {1'b0}};
      pending_vec <= {VDL_NUM_QP{1'b0}};
      op_vec <= {VDL_NUM_QP{1'b0}};
      op_slot_vec <= {VDL_NUM_QP{1'b0}};
      used_0_vec <= {VDL_NUM_QP{1'b0}};
      used_1_vec <= {VDL_NUM_QP{1'b0}};
      stored_0_vec <= {VDL_NUM_QP{1'b0}};
      stored_1_vec <= {VDL_NUM_QP{1'b0}};
      older_vec <= {VDL_NUM_QP{1'b0}};
      front_vec <= {VDL_NUM_QP{1'b0}};
      front_slot_vec <= {VDL_NUM_QP{1'b0}};
      rows_1_vec <= {VDL_NUM_QP{1'b0}};
      rows_2_vec <= {VDL_NUM_QP{1'b0}};
      cursor_vec <= {VDL_NUM_QP{1'b0}};
      offer_valid <= 1'b0;
      offer_qpn <= {VDL_QPN_W{1'b0}};
      drop_valid <= 1'b0;
      drop_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      motion <= motion_next;
      age_count <= age_count + 1'b1;
      if (upd_valid) pending_vec[upd_qpn] <= upd_retx_pending;

      // Start and op result
      if (start_go) begin
        op_vec[start_pick] <= 1'b1;
        op_slot_vec[start_pick] <= start_slot;
        older_vec[start_pick] <= !used_0_vec[start_pick] && used_1_vec[start_pick];
        if (start_slot) used_1_vec[start_pick] <= 1'b1;
        else used_0_vec[start_pick] <= 1'b1;
      end
      if (op_rsp_valid) op_vec[op_rsp_qpn] <= 1'b0;
      if (op_miss) begin
        if (op_slot) used_1_vec[op_rsp_qpn] <= 1'b0;
        else used_0_vec[op_rsp_qpn] <= 1'b0;
      end

      // Lookup result
      if (found_use) begin
        if (found_slot_s1) stored_1_vec[found_qpn_s1] <= 1'b1;
        else stored_0_vec[found_qpn_s1] <= 1'b1;
      end
      if (found_lost) begin
        if (found_slot_s1) used_1_vec[found_qpn_s1] <= 1'b0;
        else used_0_vec[found_qpn_s1] <= 1'b0;
      end

      // Release
      if (release_go) begin
        front_vec[release_pick] <= 1'b1;
        front_slot_vec[release_pick] <= head_1_vec[release_pick];
      end

      // An offered step holds a row and gives its slot back
      if (done_good) begin
        front_vec[done_qpn] <= 1'b0;
        if (front_slot_vec[done_qpn]) begin
          used_1_vec[done_qpn]   <= 1'b0;
          stored_1_vec[done_qpn] <= 1'b0;
        end else begin
          used_0_vec[done_qpn]   <= 1'b0;
          stored_0_vec[done_qpn] <= 1'b0;
        end
        if (!rows_same) begin
          rows_1_vec[done_qpn] <= done_rows_next[0];
          rows_2_vec[done_qpn] <= done_rows_next[1];
        end
      end

      // Front step ends
      if (release_end) begin
        front_vec[release_qpn_s1] <= 1'b0;
        if (front_slot_vec[release_qpn_s1]) begin
          used_1_vec[release_qpn_s1]   <= 1'b0;
          stored_1_vec[release_qpn_s1] <= 1'b0;
        end else begin
          used_0_vec[release_qpn_s1]   <= 1'b0;
          stored_0_vec[release_qpn_s1] <= 1'b0;
        end
      end
      if (refetch_end) begin
        front_vec[refetch_qpn_s1] <= 1'b0;
        if (front_slot_vec[refetch_qpn_s1]) begin
          used_1_vec[refetch_qpn_s1]   <= 1'b0;
          stored_1_vec[refetch_qpn_s1] <= 1'b0;
        end else begin
          used_0_vec[refetch_qpn_s1]   <= 1'b0;
          stored_0_vec[refetch_qpn_s1] <= 1'b0;
        end
      end
      if (done_end) begin
        front_vec[done_qpn] <= 1'b0;
        if (front_slot_vec[done_qpn]) begin
          used_1_vec[done_qpn]   <= 1'b0;
          stored_1_vec[done_qpn] <= 1'b0;
        end else begin
          used_0_vec[done_qpn]   <= 1'b0;
          stored_0_vec[done_qpn] <= 1'b0;
        end
      end
      // Rows end with the resend that passed its op, oldest first, or all at once on an error
      if (resent_end && !rows_same) begin
        rows_1_vec[resent_qpn] <= resent_rows_next[0];
        rows_2_vec[resent_qpn] <= resent_rows_next[1];
      end
      if (drop_end) begin
        rows_1_vec[error_set_qpn] <= 1'b0;
        rows_2_vec[error_set_qpn] <= 1'b0;
      end

      // Cursor
      if (age_clear) cursor_vec[age_qpn] <= 1'b0;
      if (refetch_bad) cursor_vec[refetch_qpn_s1] <= 1'b0;
      if (refetch_good) cursor_vec[refetch_qpn_s1] <= 1'b1;
      if (error_set_valid) cursor_vec[error_set_qpn] <= 1'b0;
      if (clear_valid) cursor_vec[clear_qpn] <= 1'b0;

      offer_valid <= done_good;
      offer_qpn   <= done_qpn;
      drop_valid  <= error_drop;
      drop_qpn    <= error_set_qpn;
    end
  end

endmodule
