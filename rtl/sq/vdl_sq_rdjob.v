// READ-response jobs of the responder.
// Each READ request accepted by the receive side becomes a job in a store of 32, linked behind
// the older jobs of its QP, so responses of one QP leave in PSN order while other QPs interleave.
// The oldest job of each QP keeps exactly one response prepared: we segment it at the QP's MTU,
// translate its source range and hand the finished row to the transmit sequencer, and we start
// the next response as soon as the previous one has taken its transmit op. A response whose
// source check fails stops its job and reports the QP with the response's PSN, so the context
// can NAK it. A QP moved to error or reset stops all its jobs, and a job still on its way
// then is known by the note of its execution and stopped as it arrives. A row offered before a
// region rewrite is withdrawn and prepared again through the new translation.
module vdl_sq_rdjob (
    clk,
    rst_n,
    cfg_valid,
    cfg_qpn,
    cfg_mtu,
    cfg_pd,
    cfg_class,
    error_vec,
    error_set_valid,
    error_set_qpn,
    reset_valid,
    reset_qpn,
    exec_valid,
    exec_qpn,
    avail,
    reserve,
    release_slot,
    free_valid,
    free_qpn,
    job_valid,
    job_qpn,
    job_psn,
    job_count,
    job_addr,
    job_key,
    job_offset,
    job_msg_len,
    job_sink_addr,
    job_sink_key,
    job_ts,
    mpt_req_valid,
    mpt_req_ready,
    mpt_req_key,
    mpt_req_pd,
    mpt_req_va,
    mpt_req_len,
    mpt_req_access,
    mpt_req_tag,
    mpt_req_qpn,
    mpt_rsp_valid,
    mpt_rsp_job,
    mpt_rsp_ok,
    mpt_rsp_status,
    mpt_rsp_pa0,
    mpt_rsp_len0,
    mpt_rsp_pa1,
    mpt_epoch,
    row_wr_en,
    row_wr_job,
    row_wr_qpn,
    row_wr_data,
    sent_valid,
    sent_job,
    sent_ok,
    retract_valid,
    retract_qpn,
    withdraw_valid,
    withdraw_qpn,
    err_valid,
    err_ready,
    err_qpn,
    err_cause,
    err_psn
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_sq_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A 128-PSN window holds at most eight full requests of 16 responses, so 32 jobs let four
  // QPs each keep a whole window of READs queued, or 32 QPs one request each.
  localparam NUM_JOB = SQ_RJ_NUM;
  localparam JOB_W = SQ_RJ_W;
  localparam STATIC_W = 2 * VDL_KEY_W + VDL_ADDR_W + VDL_LEN_W + VDL_MTU_W + VDL_PD_W +
      VDL_CLASS_W;
  localparam DYN_W = VDL_PSN_W + VDL_COUNT_W + 2 * VDL_LEN_W + VDL_ADDR_W + 1;
  localparam CFG_W = VDL_MTU_W + VDL_PD_W + VDL_CLASS_W;
  localparam [VDL_TAG_W-1:0] TAG_JOB = 8'h80;

  input wire clk;
  input wire rst_n;

  // QP configuration
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire [VDL_MTU_W-1:0] cfg_mtu;
  input wire [VDL_PD_W-1:0] cfg_pd;
  input wire [VDL_CLASS_W-1:0] cfg_class;

  // QP errors
  input wire [VDL_NUM_QP-1:0] error_vec;
  input wire error_set_valid;
  input wire [VDL_QPN_W-1:0] error_set_qpn;

  // QP resets
  input wire reset_valid;
  input wire [VDL_QPN_W-1:0] reset_qpn;

  // READ requests executed by the context
  input wire exec_valid;
  input wire [VDL_QPN_W-1:0] exec_qpn;

  // Job slots
  output wire avail;
  input wire reserve;
  input wire release_slot;
  output wire free_valid;
  output wire [VDL_QPN_W-1:0] free_qpn;
  input wire job_valid;
  input wire [VDL_QPN_W-1:0] job_qpn;
  input wire [VDL_PSN_W-1:0] job_psn;
  input wire [VDL_COUNT_W-1:0] job_count;
  input wire [VDL_ADDR_W-1:0] job_addr;
  input wire [VDL_KEY_W-1:0] job_key;
  input wire [VDL_LEN_W-1:0] job_offset;
  input wire [VDL_LEN_W-1:0] job_msg_len;
  input wire [VDL_ADDR_W-1:0] job_sink_addr;
  input wire [VDL_KEY_W-1:0] job_sink_key;
  input wire [VDL_TS_W-1:0] job_ts;

  // Translation
  output reg mpt_req_valid;
  input wire mpt_req_ready;
  output reg [VDL_KEY_W-1:0] mpt_req_key;
  output reg [VDL_PD_W-1:0] mpt_req_pd;
  output reg [VDL_ADDR_W-1:0] mpt_req_va;
  output reg [VDL_DMA_LEN_W-1:0] mpt_req_len;
  output reg [VDL_ACCESS_W-1:0] mpt_req_access;
  output reg [VDL_TAG_W-1:0] mpt_req_tag;
  output reg [VDL_QPN_W-1:0] mpt_req_qpn;
  input wire mpt_rsp_valid;
  input wire [JOB_W-1:0] mpt_rsp_job;
  input wire mpt_rsp_ok;
  input wire [VDL_ST_W-1:0] mpt_rsp_status;
  input wire [VDL_ADDR_W-1:0] mpt_rsp_pa0;
  input wire [VDL_DMA_LEN_W-1:0] mpt_rsp_len0;
  input wire [VDL_ADDR_W-1:0] mpt_rsp_pa1;
  input wire mpt_epoch;

  // Prepared responses
  output reg row_wr_en;
  output reg [JOB_W-1:0] row_wr_job;
  output reg [VDL_QPN_W-1:0] row_wr_qpn;
  output reg [SQ_PR_W-1:0] row_wr_data;
  input wire sent_valid;
  input wire [JOB_W-1:0] sent_job;
  input wire sent_ok;
  input wire retract_valid;
  input wire [VDL_QPN_W-1:0] retract_qpn;
  output wire withdraw_valid;
  output wire [VDL_QPN_W-1:0] withdraw_qpn;

  // Failed source checks
  output reg err_valid;
  input wire err_ready;
  output reg [VDL_QPN_W-1:0] err_qpn;
  output reg [VDL_ST_W-1:0] err_cause;
  output reg [VDL_PSN_W-1:0] err_psn;

  // Job control
  reg [NUM_JOB-1:0] used;
  reg [NUM_JOB-1:0] live;
  reg [NUM_JOB-1:0] head;
  reg [NUM_JOB-1:0] has_next;
  reg [NUM_JOB-1:0] busy;
  reg [NUM_JOB-1:0] offered;
  reg [NUM_JOB-1:0] stop;
  reg [NUM_JOB-1:0] done;
  reg [NUM_JOB-1:0] erred;
  reg [NUM_JOB-1:0] row_epoch;
  reg [NUM_JOB-1:0] withdrawing;
  reg [NUM_JOB-1:0] redo;
  reg [JOB_W-1:0] next_job[0:NUM_JOB-1];
  reg [VDL_QPN_W-1:0] owner[0:NUM_JOB-1];
  reg [JOB_W:0] free_count;
  reg [JOB_W:0] reserved;
  reg [JOB_W-1:0] err_job;
  reg [VDL_ST_W-1:0] fail_cause[0:NUM_JOB-1];
  reg [VDL_PSN_W-1:0] fail_psn[0:NUM_JOB-1];

  assign avail = free_count > reserved;

  // Jobs still on their way
  // The receive side hands jobs over in the order their context ops executed them, and no
  // more than one per job slot is executed and not yet here. We note each execution and mark
  // the notes of a QP when it is reset, so the job that arrives against a marked note belongs
  // to a connection that is gone, however soon its QP was set up again.
  reg [VDL_QPN_W-1:0] exec_note_qpn[0:NUM_JOB-1];
  reg [NUM_JOB-1:0] exec_note_old;
  reg [JOB_W-1:0] exec_head;
  reg [JOB_W-1:0] exec_tail;
  wire in_stale = exec_note_old[exec_head] || reset_valid && reset_qpn == job_qpn;
  integer note;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_note_old <= {NUM_JOB{1'b0}};
      exec_head <= {JOB_W{1'b0}};
      exec_tail <= {JOB_W{1'b0}};
      for (note = 0; note < NUM_JOB; note = note + 1) begin
        exec_note_qpn[note] <= {VDL_QPN_W{1'b0}};
      end
    end else begin
      for (note = 0; note < NUM_JOB; note = note + 1) begin
        if (reset_valid && exec_note_qpn[note] == reset_qpn) exec_note_old[note] <= 1'b1;
      end

      if (exec_valid) begin
        exec_note_qpn[exec_tail] <= exec_qpn;
        exec_note_old[exec_tail] <= 1'b0;
        exec_tail <= exec_tail + 1'b1;
      end

      if (job_valid) exec_head <= exec_head + 1'b1;
    end
  end

  // Configuration tables
  wire [CFG_W-1:0] cfg_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_cfg (
      .clk    (clk),
      .wr_en  (cfg_valid),
      .wr_addr(cfg_qpn),
      .wr_data({cfg_mtu, cfg_pd, cfg_class}),
      .rd_en  (job_valid),
      .rd_addr(job_qpn),
      .rd_data(cfg_rd_data)
  );

  // Intake, first cycle: take a slot
  /* verilator lint_off UNUSEDSIGNAL */  // a reserved job always finds a slot, see the checker
  wire slot_found;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [JOB_W-1:0] slot_free;

  vdl_pri_enc #(
      .N    (NUM_JOB),
      .IDX_W(JOB_W)
  ) u_slot_enc (
      .vec  (~used),
      .found(slot_found),
      .index(slot_free)
  );

  reg in_valid_a1;
  reg in_stale_a1;
  reg [JOB_W-1:0] in_slot_a1;
  reg [VDL_QPN_W-1:0] in_qpn_a1;
  reg [VDL_PSN_W-1:0] in_psn_a1;
  reg [VDL_COUNT_W-1:0] in_count_a1;
  reg [VDL_ADDR_W-1:0] in_addr_a1;
  reg [VDL_KEY_W-1:0] in_key_a1;
  reg [VDL_LEN_W-1:0] in_offset_a1;
  reg [VDL_LEN_W-1:0] in_msg_len_a1;
  reg [VDL_ADDR_W-1:0] in_sink_addr_a1;
  reg [VDL_KEY_W-1:0] in_sink_key_a1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_a1 <= 1'b0;
      in_stale_a1 <= 1'b0;
      in_slot_a1 <= {JOB_W{1'b0}};
      in_qpn_a1 <= {VDL_QPN_W{1'b0}};
      in_psn_a1 <= {VDL_PSN_W{1'b0}};
      in_count_a1 <= {VDL_COUNT_W{1'b0}};
      in_addr_a1 <= {VDL_ADDR_W{1'b0}};
      in_key_a1 <= {VDL_KEY_W{1'b0}};
      in_offset_a1 <= {VDL_LEN_W{1'b0}};
      in_msg_len_a1 <= {VDL_LEN_W{1'b0}};
      in_sink_addr_a1 <= {VDL_ADDR_W{1'b0}};
      in_sink_key_a1 <= {VDL_KEY_W{1'b0}};
    end else begin
      in_valid_a1 <= job_valid;
      if (job_valid) begin
        in_stale_a1 <= in_stale;
        in_slot_a1 <= slot_free;
        in_qpn_a1 <= job_qpn;
        in_psn_a1 <= job_psn;
        in_count_a1 <= job_count;
        in_addr_a1 <= job_addr;
        in_key_a1 <= job_key;
        in_offset_a1 <= job_offset;
        in_msg_len_a1 <= job_msg_len;
        in_sink_addr_a1 <= job_sink_addr;
        in_sink_key_a1 <= job_sink_key;
      end
    end
  end

  // Intake, second cycle: write the job and link it behind the youngest job of its QP
  wire [VDL_MTU_W-1:0] in_mtu_a1 = cfg_rd_data[CFG_W-1-:VDL_MTU_W];
  wire [VDL_PD_W-1:0] in_pd_a1 = cfg_rd_data[VDL_CLASS_W+:VDL_PD_W];
  wire [VDL_CLASS_W-1:0] in_class_a1 = cfg_rd_data[VDL_CLASS_W-1:0];
  wire [VDL_COUNT_W-1:0] in_left_a1 = in_count_a1 == {VDL_COUNT_W{1'b0}} ? 5'd1 : in_count_a1;
  wire in_stop_a1 = error_vec[in_qpn_a1] || (error_set_valid && error_set_qpn == in_qpn_a1) ||
      in_stale_a1 || (reset_valid && reset_qpn == in_qpn_a1);
  reg [NUM_JOB-1:0] tail_match;
  integer candidate;

  always @(*) begin
    for (candidate = 0; candidate < NUM_JOB; candidate = candidate + 1) begin
      tail_match[candidate] = live[candidate] && !has_next[candidate] &&
          owner[candidate] == in_qpn_a1;
    end
  end

  wire tail_found;
  wire [JOB_W-1:0] tail_job;

  vdl_pri_enc #(
      .N    (NUM_JOB),
      .IDX_W(JOB_W)
  ) u_tail_enc (
      .vec  (tail_match),
      .found(tail_found),
      .index(tail_job)
  );

  // Release, one head job per cycle
  wire [NUM_JOB-1:0] release_match = live & head & ~busy & ~erred & (stop | done);
  wire free_fire;
  wire [JOB_W-1:0] free_job;

  vdl_pri_enc #(
      .N    (NUM_JOB),
      .IDX_W(JOB_W)
  ) u_free_enc (
      .vec  (release_match),
      .found(free_fire),
      .index(free_job)
  );

  assign free_valid = free_fire;
  assign free_qpn = owner[free_job];

  // A tail released in the cycle we link to it leaves the new job at the head.
  wire link = in_valid_a1 && tail_found && !(free_fire && free_job == tail_job);

  // Job tables
  wire [STATIC_W-1:0] static_rd_data;
  wire [DYN_W-1:0] dyn_rd_data;
  wire pick_go;
  wire [JOB_W-1:0] pick_job;
  reg update_en;
  reg [JOB_W-1:0] update_job;
  reg [DYN_W-1:0] update_data;

  vdl_ram_1r1w #(
      .WIDTH (STATIC_W),
      .DEPTH (NUM_JOB),
      .ADDR_W(JOB_W)
  ) u_static (
      .clk(clk),
      .wr_en(in_valid_a1),
      .wr_addr(in_slot_a1),
      .wr_data({
        in_key_a1, in_sink_addr_a1, in_sink_key_a1, in_msg_len_a1, in_mtu_a1, in_pd_a1, in_class_a1
      }),
      .rd_en(pick_go),
      .rd_addr(pick_job),
      .rd_data(static_rd_data)
  );

  // Request timestamp, echoed by every response of the job
  reg  [VDL_TS_W-1:0] in_ts_a1;
  wire [VDL_TS_W-1:0] stamp_rd_data;

  always @(posedge clk) begin
    if (job_valid) in_ts_a1 <= job_ts;
  end

  vdl_ram_1r1w #(
      .WIDTH (VDL_TS_W),
      .DEPTH (NUM_JOB),
      .ADDR_W(JOB_W)
  ) u_stamp (
      .clk    (clk),
      .wr_en  (in_valid_a1),
      .wr_addr(in_slot_a1),
      .wr_data(in_ts_a1),
      .rd_en  (pick_go),
      .rd_addr(pick_job),
      .rd_data(stamp_rd_data)
  );

  // The intake owns the write port in its cycle, so an update waits a cycle for it.
  vdl_ram_1r1w #(
      .WIDTH (DYN_W),
      .DEPTH (NUM_JOB),
      .ADDR_W(JOB_W)
  ) u_dyn (
      .clk(clk),
      .wr_en(in_valid_a1 || update_en),
      .wr_addr(in_valid_a1 ? in_slot_a1 : update_job),
      .wr_data(in_valid_a1 ? {in_psn_a1, in_left_a1, in_offset_a1, in_msg_len_a1, in_addr_a1, 1'b1} :
                             update_data),
      .rd_en(pick_go),
      .rd_addr(pick_job),
      .rd_data(dyn_rd_data)
  );

  // State before the response in preparation, to prepare a withdrawn one again
  wire [DYN_W-1:0] undo_rd_data;
  reg [DYN_W-1:0] undo_p2;

  // Pick a head job with no response on the way
  reg valid_p1;
  reg valid_p2;
  wire advance_p2;
  wire free_p1 = !valid_p1 || !valid_p2 || advance_p2;
  wire [NUM_JOB-1:0] pick_match = live & head & ~busy & ~stop & ~done;
  wire [NUM_JOB-1:0] pick_grant;

  vdl_rr_arb #(
      .N(NUM_JOB)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_match),
      .advance    (pick_go),
      .grant      (pick_grant),
      .grant_index(pick_job)
  );

  assign pick_go = |pick_grant && free_p1;

  reg [JOB_W-1:0] job_p1;
  reg redo_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      job_p1   <= {JOB_W{1'b0}};
      redo_p1  <= 1'b0;
    end else if (free_p1) begin
      valid_p1 <= pick_go;
      if (pick_go) begin
        job_p1  <= pick_job;
        redo_p1 <= redo[pick_job];
      end
    end
  end

  wire [DYN_W-1:0] state_p1 = redo_p1 ? undo_rd_data : dyn_rd_data;

  // Segment the next response
  wire [VDL_KEY_W-1:0] src_key_p1 = static_rd_data[STATIC_W-1-:VDL_KEY_W];
  wire [VDL_ADDR_W-1:0] sink_addr_p1 = static_rd_data[STATIC_W-VDL_KEY_W-1-:VDL_ADDR_W];
  wire [VDL_KEY_W-1:0] sink_key_p1 =
      static_rd_data[STATIC_W-VDL_KEY_W-VDL_ADDR_W-1-:VDL_KEY_W];
  wire [VDL_LEN_W-1:0] msg_len_p1 =
      static_rd_data[VDL_MTU_W+VDL_PD_W+VDL_CLASS_W+:VDL_LEN_W];
  wire [VDL_MTU_W-1:0] mtu_p1 = static_rd_data[VDL_PD_W+VDL_CLASS_W+:VDL_MTU_W];
  wire [VDL_PD_W-1:0] pd_p1 = static_rd_data[VDL_CLASS_W+:VDL_PD_W];
  wire [VDL_CLASS_W-1:0] class_p1 = static_rd_data[VDL_CLASS_W-1:0];
  wire [VDL_PSN_W-1:0] psn_p1 = state_p1[DYN_W-1-:VDL_PSN_W];
  wire [VDL_COUNT_W-1:0] left_p1 = state_p1[DYN_W-VDL_PSN_W-1-:VDL_COUNT_W];
  wire [VDL_LEN_W-1:0] offset_p1 = state_p1[1+VDL_ADDR_W+VDL_LEN_W+:VDL_LEN_W];
  wire [VDL_LEN_W-1:0] remain_p1 = state_p1[1+VDL_ADDR_W+:VDL_LEN_W];
  wire [VDL_ADDR_W-1:0] addr_p1 = state_p1[1+:VDL_ADDR_W];
  wire first_p1 = state_p1[0];

  wire [3:0] mtu_shift_p1 = 4'd8 + {1'b0, mtu_p1};
  wire [VDL_LEN_W-1:0] mtu_bytes_p1 = {{(VDL_LEN_W - 1) {1'b0}}, 1'b1} << mtu_shift_p1;
  wire last_p1 = left_p1 == 5'd1;
  wire [VDL_LEN_W-1:0] bytes_p1 = remain_p1 > mtu_bytes_p1 ? mtu_bytes_p1 : remain_p1;
  reg [VDL_OPC_W-1:0] opcode_p1;

  always @(*) begin
    if (first_p1) opcode_p1 = last_p1 ? VDL_OPC_READ_RESP_ONLY : VDL_OPC_READ_RESP_FIRST;
    else opcode_p1 = last_p1 ? VDL_OPC_READ_RESP_LAST : VDL_OPC_READ_RESP_MIDDLE;
  end

  reg [SQ_PR_SAVED_W-1:0] saved_p1;

  always @(*) begin
    saved_p1 = {SQ_PR_SAVED_W{1'b0}};
    saved_p1[SQ_PR_OPCODE_LSB+:VDL_OPC_W] = opcode_p1;
    saved_p1[SQ_PR_WOP_LSB+:VDL_WOP_W] = VDL_WOP_READ;
    saved_p1[SQ_PR_LAST] = last_p1;
    saved_p1[SQ_PR_COUNT_LSB+:VDL_COUNT_W] = 5'd1;
    saved_p1[SQ_PR_OFFSET_LSB+:VDL_LEN_W] = offset_p1;
    saved_p1[SQ_PR_MSG_LEN_LSB+:VDL_LEN_W] = msg_len_p1;
    saved_p1[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W] = bytes_p1[VDL_DMA_LEN_W-1:0];
    saved_p1[SQ_PR_RADDR_LSB+:VDL_ADDR_W] = sink_addr_p1;
    saved_p1[SQ_PR_RKEY_LSB+:VDL_KEY_W] = sink_key_p1;
    saved_p1[SQ_PR_CLASS_LSB+:VDL_CLASS_W] = class_p1;
    saved_p1[SQ_PR_PSN_LSB+:VDL_PSN_W] = psn_p1;
    saved_p1[SQ_PR_MTU_LSB+:VDL_MTU_W] = mtu_p1;
    // A response has no immediate, so its row carries the echo in that field.
    saved_p1[SQ_PR_IMM_LSB+:VDL_IMM_W] = stamp_rd_data;
  end

  reg [JOB_W-1:0] job_p2;
  reg [SQ_PR_SAVED_W-1:0] saved_p2;
  reg [DYN_W-1:0] dyn_p2;
  reg [VDL_KEY_W-1:0] src_key_p2;
  reg [VDL_PD_W-1:0] pd_p2;
  reg [VDL_ADDR_W-1:0] addr_p2;
  reg last_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      job_p2 <= {JOB_W{1'b0}};
      saved_p2 <= {SQ_PR_SAVED_W{1'b0}};
      dyn_p2 <= {DYN_W{1'b0}};
      undo_p2 <= {DYN_W{1'b0}};
      src_key_p2 <= {VDL_KEY_W{1'b0}};
      pd_p2 <= {VDL_PD_W{1'b0}};
      addr_p2 <= {VDL_ADDR_W{1'b0}};
      last_p2 <= 1'b0;
    end else if (!valid_p2 || advance_p2) begin
      valid_p2 <= valid_p1;
      if (valid_p1) begin
        job_p2 <= job_p1;
        saved_p2 <= saved_p1;
        dyn_p2 <= {
          psn_p1 + 1'b1,
          left_p1 - 1'b1,
          offset_p1 + bytes_p1,
          remain_p1 - bytes_p1,
          addr_p1 + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, bytes_p1},
          1'b0
        };
        undo_p2 <= state_p1;
        src_key_p2 <= src_key_p1;
        pd_p2 <= pd_p1;
        addr_p2 <= addr_p1;
        last_p2 <= last_p1;
      end
    end
  end

  // The response in preparation, kept until the next one starts
  vdl_ram_1r1w #(
      .WIDTH (DYN_W),
      .DEPTH (NUM_JOB),
      .ADDR_W(JOB_W)
  ) u_undo (
      .clk    (clk),
      .wr_en  (advance_p2),
      .wr_addr(job_p2),
      .wr_data(undo_p2),
      .rd_en  (pick_go),
      .rd_addr(pick_job),
      .rd_data(undo_rd_data)
  );

  // Translate, or write an empty response at once
  reg valid_r1;
  wire [VDL_DMA_LEN_W-1:0] bytes_p2 = saved_p2[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  wire needs_xlate_p2 = bytes_p2 != {VDL_DMA_LEN_W{1'b0}};
  wire mpt_free = !mpt_req_valid || mpt_req_ready;
  wire xlate_go = valid_p2 && needs_xlate_p2 && !in_valid_a1 && mpt_free;
  wire direct_go = valid_p2 && !needs_xlate_p2 && !in_valid_a1 && !valid_r1;

  assign advance_p2 = xlate_go || direct_go;

  always @(*) begin
    update_en = advance_p2;
    update_job = job_p2;
    update_data = dyn_p2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpt_req_valid <= 1'b0;
      mpt_req_key <= {VDL_KEY_W{1'b0}};
      mpt_req_pd <= {VDL_PD_W{1'b0}};
      mpt_req_va <= {VDL_ADDR_W{1'b0}};
      mpt_req_len <= {VDL_DMA_LEN_W{1'b0}};
      mpt_req_access <= {VDL_ACCESS_W{1'b0}};
      mpt_req_tag <= {VDL_TAG_W{1'b0}};
      mpt_req_qpn <= {VDL_QPN_W{1'b0}};
    end else if (xlate_go) begin
      mpt_req_valid <= 1'b1;
      mpt_req_key <= src_key_p2;
      mpt_req_pd <= pd_p2;
      mpt_req_va <= addr_p2;
      mpt_req_len <= bytes_p2;
      mpt_req_access <= 4'd1 << VDL_RIGHT_REMOTE_READ;
      mpt_req_tag <= TAG_JOB | {{(VDL_TAG_W - JOB_W) {1'b0}}, job_p2};
      mpt_req_qpn <= owner[job_p2];
    end else if (mpt_req_ready) begin
      mpt_req_valid <= 1'b0;
    end
  end

  // Rows waiting for their translation
  wire [SQ_PR_SAVED_W-1:0] parked_rd_data;
  wire [JOB_W-1:0] rsp_job = mpt_rsp_job;

  vdl_ram_1r1w #(
      .WIDTH (SQ_PR_SAVED_W),
      .DEPTH (NUM_JOB),
      .ADDR_W(JOB_W)
  ) u_parked (
      .clk    (clk),
      .wr_en  (xlate_go),
      .wr_addr(job_p2),
      .wr_data(saved_p2),
      .rd_en  (mpt_rsp_valid),
      .rd_addr(rsp_job),
      .rd_data(parked_rd_data)
  );

  reg [JOB_W-1:0] job_r1;
  reg ok_r1;
  reg [VDL_ST_W-1:0] status_r1;
  reg [VDL_ADDR_W-1:0] pa0_r1;
  reg [VDL_DMA_LEN_W-1:0] len0_r1;
  reg [VDL_ADDR_W-1:0] pa1_r1;
  reg epoch_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      job_r1 <= {JOB_W{1'b0}};
      ok_r1 <= 1'b0;
      status_r1 <= {VDL_ST_W{1'b0}};
      pa0_r1 <= {VDL_ADDR_W{1'b0}};
      len0_r1 <= {VDL_DMA_LEN_W{1'b0}};
      pa1_r1 <= {VDL_ADDR_W{1'b0}};
      epoch_r1 <= 1'b0;
    end else begin
      valid_r1 <= mpt_rsp_valid;
      job_r1 <= rsp_job;
      ok_r1 <= mpt_rsp_ok;
      status_r1 <= mpt_rsp_status;
      pa0_r1 <= mpt_rsp_pa0;
      len0_r1 <= mpt_rsp_len0;
      pa1_r1 <= mpt_rsp_pa1;
      epoch_r1 <= mpt_epoch;
    end
  end

  // Finished rows
  wire [VDL_DMA_LEN_W-1:0] parked_bytes = parked_rd_data[SQ_PR_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  wire [VDL_PSN_W-1:0] parked_psn = parked_rd_data[SQ_PR_PSN_LSB+:VDL_PSN_W];
  wire one_segment = len0_r1 >= parked_bytes;
  wire reset_r1 = reset_valid && owner[job_r1] == reset_qpn;
  wire reset_p2 = reset_valid && owner[job_p2] == reset_qpn;
  wire offer_r1 = valid_r1 && ok_r1 && !stop[job_r1] && !reset_r1;
  wire offer_p2 = direct_go && !stop[job_p2] && !reset_p2;
  wire fail_r1 = valid_r1 && !ok_r1 && !stop[job_r1] && !reset_r1;

  // Failed source checks, by job
  // A QP has one response in preparation at a time and its job stops at the first failure,
  // so the PSN kept here is that of the first response of the QP that was not sent.
  always @(posedge clk) begin
    if (fail_r1) begin
      fail_cause[job_r1] <= status_r1;
      fail_psn[job_r1]   <= parked_psn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_wr_en   <= 1'b0;
      row_wr_job  <= {JOB_W{1'b0}};
      row_wr_qpn  <= {VDL_QPN_W{1'b0}};
      row_wr_data <= {SQ_PR_W{1'b0}};
    end else begin
      row_wr_en <= offer_r1 || offer_p2;
      if (valid_r1) begin
        row_wr_job  <= job_r1;
        row_wr_qpn  <= owner[job_r1];
        row_wr_data <= {
          pa1_r1,
          pa0_r1,
          one_segment ? parked_bytes : len0_r1,
          one_segment ? 2'd1 : 2'd2,
          parked_rd_data
        };
      end else begin
        row_wr_job  <= job_p2;
        row_wr_qpn  <= owner[job_p2];
        row_wr_data <= {{(SQ_PR_W - SQ_PR_SAVED_W) {1'b0}}, saved_p2};
      end
    end
  end

  // Rows made stale by a region rewrite
  // A row offered before vdl_mpt last changed an entry is withdrawn through the retraction path
  // and its response prepared again, so WRITE_REGION never waits for a QP that is not sending.
  // An empty row is withdrawn too, because the transmit side counts every row offered before
  // the change as old. The retraction path is the reset's in its cycle, so no row goes then.
  wire [NUM_JOB-1:0] sent_mask = {{(NUM_JOB - 1) {1'b0}}, sent_valid} << sent_job;
  wire [NUM_JOB-1:0] stale_rows = offered & (row_epoch ^ {NUM_JOB{mpt_epoch}}) & ~withdrawing &
      ~stop & ~sent_mask;
  wire withdraw_found;
  wire [JOB_W-1:0] withdraw_job;

  vdl_pri_enc #(
      .N    (NUM_JOB),
      .IDX_W(JOB_W)
  ) u_withdraw_enc (
      .vec  (stale_rows),
      .found(withdraw_found),
      .index(withdraw_job)
  );

  assign withdraw_valid = withdraw_found && !reset_valid;
  assign withdraw_qpn   = owner[withdraw_job];

  // Job control updates
  integer job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= {NUM_JOB{1'b0}};
      live <= {NUM_JOB{1'b0}};
      head <= {NUM_JOB{1'b0}};
      has_next <= {NUM_JOB{1'b0}};
      busy <= {NUM_JOB{1'b0}};
      offered <= {NUM_JOB{1'b0}};
      stop <= {NUM_JOB{1'b0}};
      done <= {NUM_JOB{1'b0}};
      erred <= {NUM_JOB{1'b0}};
      row_epoch <= {NUM_JOB{1'b0}};
      withdrawing <= {NUM_JOB{1'b0}};
      redo <= {NUM_JOB{1'b0}};
      for (job = 0; job < NUM_JOB; job = job + 1) begin
        next_job[job] <= {JOB_W{1'b0}};
        owner[job] <= {VDL_QPN_W{1'b0}};
      end
    end else begin
      // Release
      if (free_fire) begin
        used[free_job] <= 1'b0;
        live[free_job] <= 1'b0;
        head[free_job] <= 1'b0;
        has_next[free_job] <= 1'b0;
        stop[free_job] <= 1'b0;
        done[free_job] <= 1'b0;
        withdrawing[free_job] <= 1'b0;
        redo[free_job] <= 1'b0;
        if (has_next[free_job]) head[next_job[free_job]] <= 1'b1;
      end

      // Intake
      if (job_valid) used[slot_free] <= 1'b1;
      if (in_valid_a1) begin
        live[in_slot_a1] <= 1'b1;
        head[in_slot_a1] <= !link;
        has_next[in_slot_a1] <= 1'b0;
        busy[in_slot_a1] <= 1'b0;
        offered[in_slot_a1] <= 1'b0;
        stop[in_slot_a1] <= in_stop_a1;
        done[in_slot_a1] <= 1'b0;
        withdrawing[in_slot_a1] <= 1'b0;
        redo[in_slot_a1] <= 1'b0;
        owner[in_slot_a1] <= in_qpn_a1;
        if (link) begin
          has_next[tail_job] <= 1'b1;
          next_job[tail_job] <= in_slot_a1;
        end
      end

      // Preparation
      if (pick_go) begin
        busy[pick_job] <= 1'b1;
        redo[pick_job] <= 1'b0;
      end
      if (advance_p2 && last_p2) done[job_p2] <= 1'b1;
      if (direct_go) begin
        if (stop[job_p2] || reset_p2) busy[job_p2] <= 1'b0;
        else offered[job_p2] <= 1'b1;
        row_epoch[job_p2] <= mpt_epoch;
      end
      if (valid_r1) begin
        if (offer_r1) begin
          offered[job_r1]   <= 1'b1;
          row_epoch[job_r1] <= epoch_r1;
        end else begin
          busy[job_r1] <= 1'b0;
          if (fail_r1) begin
            stop[job_r1]  <= 1'b1;
            erred[job_r1] <= 1'b1;
          end
        end
      end

      // Transmit op results
      // A withdrawn row comes back as a retraction, and its job then prepares the same response
      // again from the state kept before it.
      if (withdraw_valid) withdrawing[withdraw_job] <= 1'b1;
      if (sent_valid) begin
        busy[sent_job] <= 1'b0;
        offered[sent_job] <= 1'b0;
        withdrawing[sent_job] <= 1'b0;
        if (!sent_ok) stop[sent_job] <= 1'b1;
      end
      for (job = 0; job < NUM_JOB; job = job + 1) begin
        if (retract_valid && offered[job] && owner[job] == retract_qpn) begin
          busy[job] <= 1'b0;
          offered[job] <= 1'b0;
          withdrawing[job] <= 1'b0;
          if (withdrawing[job]) begin
            redo[job] <= 1'b1;
            done[job] <= 1'b0;
          end else begin
            stop[job] <= 1'b1;
          end
        end
        if (error_set_valid && live[job] && owner[job] == error_set_qpn) stop[job] <= 1'b1;
      end

      // Error report
      if (err_valid && err_ready) erred[err_job] <= 1'b0;

      // A reset QP has no error left to report, and one already offered is withdrawn below.
      for (job = 0; job < NUM_JOB; job = job + 1) begin
        if (reset_valid && live[job] && owner[job] == reset_qpn) begin
          stop[job]  <= 1'b1;
          erred[job] <= 1'b0;
        end
      end
    end
  end

  // Slot counts
  // Every job was reserved by the receive side before its context op, so it always finds a
  // slot, and the reservation is handed back when the op did not execute the request.
  wire [JOB_W:0] reserved_next = reserved + {{JOB_W{1'b0}}, reserve} -
      {{JOB_W{1'b0}}, release_slot} - {{JOB_W{1'b0}}, job_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= NUM_JOB[JOB_W:0];
      reserved   <= {(JOB_W + 1) {1'b0}};
    end else begin
      free_count <= free_count + {{JOB_W{1'b0}}, free_fire} - {{JOB_W{1'b0}}, job_valid};
      reserved   <= reserved_next;
    end
  end

  // Error reports, one job at a time
  // A report that waits when its QP is reset is withdrawn, even though the context has seen it
  // offered, because a quick set-up to RTR would otherwise let it NAK the new connection.
  wire err_found;
  wire [JOB_W-1:0] err_next;
  wire err_reset = reset_valid && err_valid && err_qpn == reset_qpn;
  wire next_reset = reset_valid && owner[err_next] == reset_qpn;

  vdl_pri_enc #(
      .N    (NUM_JOB),
      .IDX_W(JOB_W)
  ) u_err_enc (
      .vec  (erred),
      .found(err_found),
      .index(err_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_qpn   <= {VDL_QPN_W{1'b0}};
      err_job   <= {JOB_W{1'b0}};
      err_cause <= {VDL_ST_W{1'b0}};
      err_psn   <= {VDL_PSN_W{1'b0}};
    end else if (err_reset) begin
      err_valid <= 1'b0;
    end else if (!err_valid || err_ready) begin
      err_valid <= err_found && !(err_valid && err_job == err_next) && !next_reset;
      err_qpn   <= owner[err_next];
      err_job   <= err_next;
      err_cause <= fail_cause[err_next];
      err_psn   <= fail_psn[err_next];
    end
  end

endmodule
