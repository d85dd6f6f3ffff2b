// Receive ops: one RX_REQ context op per resolved packet, results queued for placement
module vdl_rxo_op (
    clk,
    rst_n,
    hold,
    idle,
    opq_valid,
    opq_slot,
    opq_ready,
    op_fields,
    op_stale,
    qp_error,
    rdjob_avail,
    rdjob_reserve,
    rdexec_valid,
    rdexec_qpn,
    rdjob_free_valid,
    rdjob_free_qpn,
    ctx_req_valid,
    ctx_req_qpn,
    ctx_req_op,
    ctx_req_arg,
    ctx_req_tag,
    ctx_req_ready,
    ctx_rsp_valid,
    ctx_rsp_qpn,
    ctx_rsp_ok,
    ctx_rsp_res,
    ctx_rsp_tag,
    ackq_valid,
    ackq_qpn,
    park_valid,
    park_qpn,
    job_freed,
    job_released,
    tmr_arm_valid,
    tmr_arm_qpn,
    tmr_arm_ticks,
    length_valid,
    length_qpn,
    length_slot,
    pq_valid,
    pq_data,
    pq_ready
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

  input wire clk;
  input wire rst_n;
  input wire hold;
  output wire idle;

  // Op queue
  input wire opq_valid;
  input wire [RXO_SLOT_W-1:0] opq_slot;
  output wire opq_ready;
  input wire [RXO_OPF_W-1:0] op_fields;
  input wire op_stale;
  input wire qp_error;

  // READ job slots
  input wire rdjob_avail;
  output wire rdjob_reserve;
  output wire rdexec_valid;
  output wire [VDL_QPN_W-1:0] rdexec_qpn;
  input wire rdjob_free_valid;
  input wire [VDL_QPN_W-1:0] rdjob_free_qpn;

  // Receive client
  output reg ctx_req_valid;
  output reg [VDL_QPN_W-1:0] ctx_req_qpn;
  output wire [VDL_OP_W-1:0] ctx_req_op;
  output reg [VDL_CTX_ARG_W-1:0] ctx_req_arg;
  output reg [VDL_TAG_W-1:0] ctx_req_tag;
  input wire ctx_req_ready;
  input wire ctx_rsp_valid;
  input wire [VDL_QPN_W-1:0] ctx_rsp_qpn;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the RX_REQ result fields are used, and ok repeats the accept bit.
  input wire ctx_rsp_ok;
  input wire [VDL_CTX_RES_W-1:0] ctx_rsp_res;
  input wire [VDL_TAG_W-1:0] ctx_rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK requests
  output wire ackq_valid;
  output wire [VDL_QPN_W-1:0] ackq_qpn;
  output wire park_valid;
  output wire [VDL_QPN_W-1:0] park_qpn;
  output wire job_freed;
  output wire job_released;
  output wire tmr_arm_valid;
  output wire [VDL_QPN_W-1:0] tmr_arm_qpn;
  output wire [VDL_TICK_W-1:0] tmr_arm_ticks;

  // SEND longer than its receive buffer that moved its QP to ERROR
  output wire length_valid;
  output wire [VDL_QPN_W-1:0] length_qpn;
  output wire [RXO_SLOT_W-1:0] length_slot;

  // Placement queue
  output wire pq_valid;
  output wire [RXO_PQ_W-1:0] pq_data;
  input wire pq_ready;

  localparam [RXO_JOB_W:0] PLENTY_LIMIT = RXO_NUM_JOB - RXO_JOB_SHARE_FREE;

  reg [RXO_SLOT_W:0] outstanding;
  reg [RXO_NUM_SLOT-1:0] reserved;
  reg [RXO_NUM_SLOT-1:0] slot_read;
  reg [RXO_NUM_SLOT-1:0] slot_retx;
  reg [RXO_NUM_SLOT-1:0] slot_no_job;
  reg [RXO_NUM_SLOT-1:0] slot_length;
  reg [VDL_NUM_QP-1:0] read_dropped;
  wire needs_op;
  wire is_read;
  wire is_retx;
  wire [VDL_QPN_W-1:0] op_qpn;
  wire ask_next;
  wire no_job;
  wire load;
  wire skip;
  wire req_fire;
  wire [RXO_SLOT_W-1:0] rsp_slot;
  wire rsp_accept;
  wire [VDL_PSN_W-1:0] epsn_old;
  wire [VDL_PSN_W-1:0] epsn_new;
  wire [RXO_PQ_W-1:0] rsp_item;
  wire [RXO_PQ_W-1:0] skip_item;
  wire pq_push;
  wire pq_in_ready;
  wire [RXO_PQ_W-1:0] pq_push_data;
  wire [RXO_SLOT_W:0] pq_count;
  wire [VDL_CTX_ARG_W-1:0] arg_new;

  assign needs_op = op_fields[RXO_OPF_NEEDS_OP];
  assign is_read  = op_fields[RXO_OPF_READ];
  assign is_retx  = op_fields[RXO_OPF_RETX];
  assign op_qpn   = op_fields[RXO_OPF_QPN_LSB+:VDL_QPN_W];

  // Once a READ request of a QP was dropped with a sequence NAK, the READ requests behind it
  // were dropped too, and a single NAK brings back only the first. So every resent READ
  // request accepted in order asks for a NAK at the new EPSN, until a new request arrives in
  // order, and the requester does not have to wait for its RTO for the rest.
  assign ask_next = is_read && is_retx && read_dropped[op_qpn];

  // A READ request that finds no job slot free still runs its op, which leaves EPSN and records
  // a sequence NAK, so the requester resends it without waiting for its RTO. While 8 jobs or
  // fewer are free, a QP that already holds a job is refused in the same way, so the last jobs
  // go to QPs that hold none.
  wire holds_job;
  wire jobs_plenty;

  assign no_job = is_read && (!rdjob_avail || holds_job && !jobs_plenty);

  // Issue
  // A packet of a connection that has since been reset skips its op, which would otherwise run
  // on the new connection's context.
  assign load = opq_valid && !hold && needs_op && !op_stale && (!ctx_req_valid || ctx_req_ready);
  assign skip = opq_valid && !hold && (!needs_op || op_stale) && !ctx_rsp_valid;
  assign opq_ready = load || skip;
  assign rdjob_reserve = load && is_read && !no_job;
  assign req_fire = ctx_req_valid && ctx_req_ready;
  assign ctx_req_op = VDL_OP_RX_REQ;

  assign arg_new = {
    {(VDL_CTX_ARG_W - VDL_A_RX_NEXT_NAK - 1) {1'b0}},
    ask_next,
    no_job,
    op_fields[RXO_OPF_RNR],
    op_fields[RXO_OPF_CAUSE_LSB+:VDL_ST_W],
    op_fields[RXO_OPF_SYN_LSB+:VDL_SYN_W],
    op_fields[RXO_OPF_CHECK_OK],
    op_fields[RXO_OPF_SR_END],
    op_fields[RXO_OPF_MSG_END],
    op_fields[RXO_OPF_ACK_REQ],
    is_read,
    op_fields[RXO_OPF_COUNT_LSB+:VDL_COUNT_W],
    op_fields[RXO_OPF_TS_LSB+:VDL_TS_W],
    op_fields[RXO_OPF_PSN_LSB+:VDL_PSN_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_req_valid <= 1'b0;
      ctx_req_qpn   <= {VDL_QPN_W{1'b0}};
      ctx_req_arg   <= {VDL_CTX_ARG_W{1'b0}};
      ctx_req_tag   <= {VDL_TAG_W{1'b0}};
    end else begin
      if (req_fire) ctx_req_valid <= 1'b0;
      if (load) begin
        ctx_req_valid <= 1'b1;
        ctx_req_qpn   <= op_qpn;
        ctx_req_arg   <= arg_new;
        ctx_req_tag   <= {{(VDL_TAG_W - RXO_SLOT_W) {1'b0}}, opq_slot};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {(RXO_SLOT_W + 1) {1'b0}};
      reserved <= {RXO_NUM_SLOT{1'b0}};
      slot_read <= {RXO_NUM_SLOT{1'b0}};
      slot_retx <= {RXO_NUM_SLOT{1'b0}};
      slot_no_job <= {RXO_NUM_SLOT{1'b0}};
      slot_length <= {RXO_NUM_SLOT{1'b0}};
    end else begin
      outstanding <= outstanding + {{RXO_SLOT_W{1'b0}}, req_fire} -
          {{RXO_SLOT_W{1'b0}}, ctx_rsp_valid};
      if (load) begin
        reserved[opq_slot] <= is_read && !no_job;
        slot_read[opq_slot] <= is_read;
        slot_retx[opq_slot] <= is_retx;
        slot_no_job[opq_slot] <= no_job;
        slot_length[opq_slot] <= !op_fields[RXO_OPF_CHECK_OK] &&
            op_fields[RXO_OPF_CAUSE_LSB+:VDL_ST_W] == VDL_ST_LOCAL_LENGTH;
      end
    end
  end

  // READ requests dropped with a sequence NAK, per QP
  wire rsp_expected = ctx_rsp_res[VDL_R_RX_CLASS_LSB+:VDL_RXC_W] == VDL_RXC_EXPECTED;
  wire read_naked = ctx_rsp_valid && slot_read[rsp_slot] && !rsp_accept &&
      ctx_rsp_res[VDL_R_RX_NAK] && !ctx_rsp_res[VDL_R_RX_TO_ERROR];
  wire caught_up = ctx_rsp_valid && rsp_accept && rsp_expected && !slot_retx[rsp_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_dropped <= {VDL_NUM_QP{1'b0}};
    else if (read_naked) read_dropped[ctx_rsp_qpn] <= 1'b1;
    else if (caught_up) read_dropped[ctx_rsp_qpn] <= 1'b0;
  end

  assign idle = outstanding == 0 && !ctx_req_valid;

  // Length errors
  // Only the op that moved its QP to ERROR names the receive WQE that completes with
  // LOCAL_LENGTH. A later failed SEND of the QP finds it in ERROR and is flushed.
  assign length_valid = ctx_rsp_valid && ctx_rsp_res[VDL_R_RX_TO_ERROR] && slot_length[rsp_slot];
  assign length_qpn = ctx_rsp_qpn;
  assign length_slot = rsp_slot;

  // READ job holders
  // A table of 32 QPNs, one entry per job reserved here and not yet freed by vdl_sq, tells
  // whether a QP already holds a job. Entries of one QP are alike, so a free or a returned
  // reservation clears any one of them. The reservation is returned when the op did not
  // execute the request, a few cycles before placement hands it back to vdl_sq.
  reg [RXO_NUM_JOB-1:0] holder_valid;
  reg [VDL_QPN_W-1:0] holder_qpn[0:RXO_NUM_JOB-1];
  reg [RXO_JOB_W:0] jobs_taken;
  wire [RXO_NUM_JOB-1:0] match_load;
  wire [RXO_NUM_JOB-1:0] match_free;
  wire [RXO_NUM_JOB-1:0] match_back;
  wire [RXO_NUM_JOB-1:0] free_pick;
  wire returned;
  wire add_found;
  wire [RXO_JOB_W-1:0] add_index;
  wire free_found;
  wire [RXO_JOB_W-1:0] free_index;
  wire back_found;
  wire [RXO_JOB_W-1:0] back_index;
  wire remove_free;
  wire remove_back;

  genvar holder;
  generate
    for (holder = 0; holder < RXO_NUM_JOB; holder = holder + 1) begin : g_holder
      assign match_load[holder] = holder_valid[holder] && holder_qpn[holder] == op_qpn;
      assign match_free[holder] = holder_valid[holder] && holder_qpn[holder] == rdjob_free_qpn;
      assign match_back[holder] = holder_valid[holder] && holder_qpn[holder] == ctx_rsp_qpn;
    end
  endgenerate

  assign holds_job = |match_load;
  assign jobs_plenty = jobs_taken < PLENTY_LIMIT;
  assign returned = ctx_rsp_valid && reserved[rsp_slot] && !ctx_rsp_res[VDL_R_RX_EXECUTE];

  vdl_pri_enc #(
      .N    (RXO_NUM_JOB),
      .IDX_W(RXO_JOB_W)
  ) u_add_enc (
      .vec  (~holder_valid),
      .found(add_found),
      .index(add_index)
  );

  vdl_pri_enc #(
      .N    (RXO_NUM_JOB),
      .IDX_W(RXO_JOB_W)
  ) u_free_enc (
      .vec  (match_free),
      .found(free_found),
      .index(free_index)
  );

  assign remove_free = rdjob_free_valid && free_found;
  assign free_pick = remove_free ? {{(RXO_NUM_JOB - 1) {1'b0}}, 1'b1} << free_index :
      {RXO_NUM_JOB{1'b0}};

  vdl_pri_enc #(
      .N    (RXO_NUM_JOB),
      .IDX_W(RXO_JOB_W)
  ) u_back_enc (
      .vec  (match_back & ~free_pick),
      .found(back_found),
      .index(back_index)
  );

  assign remove_back = returned && back_found;

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid <= {RXO_NUM_JOB{1'b0}};
      jobs_taken   <= {(RXO_JOB_W + 1) {1'b0}};
      for (entry = 0; entry < RXO_NUM_JOB; entry = entry + 1) begin
        holder_qpn[entry] <= {VDL_QPN_W{1'b0}};
      end
    end else begin
      jobs_taken <= jobs_taken + {{RXO_JOB_W{1'b0}}, rdjob_reserve && add_found} -
          {{RXO_JOB_W{1'b0}}, remove_free} - {{RXO_JOB_W{1'b0}}, remove_back};
      if (remove_free) holder_valid[free_index] <= 1'b0;
      if (remove_back) holder_valid[back_index] <= 1'b0;
      if (rdjob_reserve && add_found) begin
        holder_valid[add_index] <= 1'b1;
        holder_qpn[add_index]   <= op_qpn;
      end
    end
  end

  // Results
  // The result fields decide everything, since ok only repeats the accept bit.
  assign rsp_slot = ctx_rsp_tag[RXO_SLOT_W-1:0];
  assign rsp_accept = ctx_rsp_res[VDL_R_RX_ACCEPT];
  assign rdexec_valid = ctx_rsp_valid && slot_read[rsp_slot] && ctx_rsp_res[VDL_R_RX_EXECUTE];
  assign rdexec_qpn = ctx_rsp_qpn;
  assign epsn_old = ctx_rsp_res[VDL_R_RX_EPSN_OLD_LSB+:VDL_PSN_W];
  assign epsn_new = ctx_rsp_res[VDL_R_RX_EPSN_NEW_LSB+:VDL_PSN_W];

  assign rsp_item = {
    ctx_rsp_qpn,
    1'b0,
    reserved[rsp_slot],
    epsn_new,
    epsn_new != epsn_old,
    ctx_rsp_res[VDL_R_RX_DROP_LSB+:VDL_DROP_W],
    ctx_rsp_res[VDL_R_RX_CLASS_LSB+:VDL_RXC_W],
    ctx_rsp_res[VDL_R_RX_EXECUTE],
    rsp_accept,
    1'b1,
    rsp_slot
  };

  // A READ response has no op to find its QP in error, so the flag goes with it to placement.
  assign skip_item = {
    op_fields[RXO_OPF_QPN_LSB+:VDL_QPN_W],
    qp_error || op_stale,
    1'b0,
    {VDL_PSN_W{1'b0}},
    1'b0,
    qp_error || op_stale ? VDL_DROP_QP_STATE : VDL_DROP_NOT_READY,
    VDL_RXC_EXPECTED,
    1'b0,
    1'b0,
    1'b0,
    opq_slot
  };

  assign pq_push = ctx_rsp_valid || skip;
  assign pq_push_data = ctx_rsp_valid ? rsp_item : skip_item;

  // The queue holds one entry per slot at most, so a response always finds room.
  vdl_fifo #(
      .WIDTH (RXO_PQ_W),
      .DEPTH (RXO_NUM_SLOT),
      .ADDR_W(RXO_SLOT_W)
  ) u_pq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pq_push),
      .in_ready (pq_in_ready),
      .in_data  (pq_push_data),
      .out_valid(pq_valid),
      .out_ready(pq_ready),
      .out_data (pq_data),
      .count    (pq_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pq;
  assign unused_pq = pq_in_ready ^ (|pq_count);
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK requests follow the op result at once, except the sequence NAK of a READ request that
  // found no job. That one is parked in vdl_loss and goes out once a job is back, so a QP
  // refused again and again does not send a NAK for every resend.
  wire ack_push = ctx_rsp_valid && ctx_rsp_res[VDL_R_RX_ACK_QUEUE];
  wire refused = slot_no_job[rsp_slot] && rsp_expected && !rsp_accept &&
      !ctx_rsp_res[VDL_R_RX_TO_ERROR];

  assign ackq_valid = ack_push && !refused;
  assign ackq_qpn = ctx_rsp_qpn;
  assign park_valid = ack_push && refused;
  assign park_qpn = ctx_rsp_qpn;
  assign job_freed = rdjob_free_valid;
  assign job_released = returned;
  assign tmr_arm_valid = ctx_rsp_valid && ctx_rsp_res[VDL_R_RX_ACK_TIMER];
  assign tmr_arm_qpn = ctx_rsp_qpn;
  assign tmr_arm_ticks = ctx_rsp_res[VDL_R_RX_ACK_TIME_LSB+:VDL_TICK_W];

endmodule
