// Transmit scheduler: weighted deficit round robin over classes and over the QPs of a class.
// A decision takes two cycles: the first finds, in every class, the next ready QP with a
// positive deficit from the class pointer, and the second picks the class, starts a new round
// for a class whose ready QPs are all spent, and issues the grant.
// Decisions alternate between a data slot and a reserved slot for ACK work and READ
// responses, and an unused slot of either kind falls through to the other. A grant is made
// only while vdl_sq can run its op at once and has byte room, and a QP has one grant out.
module vdl_sched (
    clk,
    rst_n,
    ctx_init_done,
    tmr_now_ts,
    tmr_tick,
    host_cfg_tx_enable,
    host_cfg_class_type,
    host_cfg_class_share,
    host_cfg_class_rate,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    host_sched_pacer_valid,
    host_sched_pacer_qpn,
    host_sched_pacer_rate,
    host_sched_pacer_burst,
    ctx_upd_valid,
    ctx_upd_qpn,
    ctx_upd_state,
    ctx_upd_class,
    ctx_upd_window_open,
    ctx_upd_retx_pending,
    ctx_upd_una,
    ctx_upd_next_psn,
    ctx_upd_epsn,
    ctx_upd_to_error,
    ctx_upd_err_cause,
    sq_sched_prep_valid,
    sq_sched_prep_qpn,
    sq_sched_prep_new,
    sq_sched_prep_retx,
    sq_sched_prep_rdresp,
    sq_sched_prep_bytes,
    sq_sched_prep_end,
    sched_sq_grant_valid,
    sched_sq_grant_qpn,
    sched_sq_grant_kind,
    sq_sched_charge_valid,
    sq_sched_charge_qpn,
    sq_sched_charge_class,
    sq_sched_charge_bytes,
    sq_sched_backlog,
    sq_sched_room,
    loss_sched_ack_req,
    sched_loss_ack_grant
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Init sweep
  input wire ctx_init_done;

  // Time base
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  /* verilator lint_off UNUSEDSIGNAL */  // pacer time is taken from tmr_now_ts
  input wire tmr_tick;
  /* verilator lint_on UNUSEDSIGNAL */

  // Global configuration
  input wire host_cfg_tx_enable;

  // Class configuration
  input wire [VDL_NUM_CLASS*VDL_CLASS_TYPE_W-1:0] host_cfg_class_type;
  input wire [VDL_NUM_CLASS*VDL_SHARE_W-1:0] host_cfg_class_share;
  input wire [VDL_NUM_CLASS*VDL_RATE_W-1:0] host_cfg_class_rate;

  // QP table writes
  /* verilator lint_off UNUSEDSIGNAL */  // the class comes from the context updates
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pacer command
  input wire host_sched_pacer_valid;
  input wire [VDL_QPN_W-1:0] host_sched_pacer_qpn;
  input wire [VDL_RATE_W-1:0] host_sched_pacer_rate;
  input wire [VDL_RATE_W-1:0] host_sched_pacer_burst;

  // Context updates
  input wire ctx_upd_valid;
  input wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  input wire [VDL_QPS_W-1:0] ctx_upd_state;
  input wire [VDL_CLASS_W-1:0] ctx_upd_class;
  input wire ctx_upd_window_open;
  /* verilator lint_off UNUSEDSIGNAL */  // readiness comes from the prepared bits and the window flag
  input wire ctx_upd_retx_pending;
  input wire [VDL_PSN_W-1:0] ctx_upd_una;
  input wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  input wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_upd_to_error;
  /* verilator lint_off UNUSEDSIGNAL */  // the cause does not matter here
  input wire [VDL_ST_W-1:0] ctx_upd_err_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prepared packets
  input wire sq_sched_prep_valid;
  input wire [VDL_QPN_W-1:0] sq_sched_prep_qpn;
  input wire sq_sched_prep_new;
  input wire sq_sched_prep_retx;
  input wire sq_sched_prep_rdresp;
  input wire [VDL_CHARGE_W-1:0] sq_sched_prep_bytes;
  input wire sq_sched_prep_end;

  // Grants
  output wire sched_sq_grant_valid;
  output wire [VDL_QPN_W-1:0] sched_sq_grant_qpn;
  output wire [VDL_GRANT_W-1:0] sched_sq_grant_kind;

  // Charges
  input wire sq_sched_charge_valid;
  input wire [VDL_QPN_W-1:0] sq_sched_charge_qpn;
  /* verilator lint_off UNUSEDSIGNAL */  // a charge goes to the class recorded at its grant
  input wire [VDL_CLASS_W-1:0] sq_sched_charge_class;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_CHARGE_W-1:0] sq_sched_charge_bytes;

  // Descriptors queued in vdl_sq, and room for an op there
  input wire sq_sched_backlog;
  input wire sq_sched_room;

  // ACK slots
  input wire loss_sched_ack_req;
  output wire sched_loss_ack_grant;


  localparam NUM_CLASS = VDL_NUM_CLASS;
  localparam DEF_W = 20;
  localparam TOKEN_W = 40;
  localparam UNIT_SHIFT = 6;
  localparam OUT_W = 4;
  localparam [OUT_W-1:0] GRANT_CAP = 4'd8;
  localparam STALL_W = 6;
  localparam [STALL_W-1:0] STALL_MAX = 6'd63;
  localparam signed [DEF_W-1:0] DEF_FLOOR = -20'sd262144;
  localparam signed [DEF_W-1:0] DEF_CEIL = 20'sd524287;
  localparam MULTIPLE_W = 14;
  localparam AMOUNT_W = VDL_SHARE_W + UNIT_SHIFT + MULTIPLE_W - 1;
  localparam SUM_W = AMOUNT_W + 2;
  localparam [TOKEN_W-1:0] TOKEN_CAP = 40'd8388608;

  // Slot choices
  localparam CHOICE_W = 2;
  localparam [CHOICE_W-1:0] CHOICE_NONE = 2'd0;
  localparam [CHOICE_W-1:0] CHOICE_DATA = 2'd1;
  localparam [CHOICE_W-1:0] CHOICE_READ = 2'd2;
  localparam [CHOICE_W-1:0] CHOICE_ACK = 2'd3;

  // QP flags
  reg [VDL_NUM_QP-1:0] new_vec;
  reg [VDL_NUM_QP-1:0] retx_vec;
  reg [VDL_NUM_QP-1:0] read_vec;
  reg [VDL_NUM_QP-1:0] window_vec;
  reg [VDL_NUM_QP-1:0] rts_vec;
  reg [VDL_NUM_QP-1:0] held_vec;
  reg [VDL_NUM_QP-1:0] member_vec[0:NUM_CLASS-1];
  wire [VDL_NUM_QP-1:0] pacer_vec;
  wire [VDL_NUM_QP-1:0] positive_vec;
  wire [VDL_NUM_QP-1:0] usable_vec;
  wire [VDL_NUM_QP-1:0] open_vec = rts_vec & pacer_vec & ~held_vec;
  wire [VDL_NUM_QP-1:0] ready_vec = open_vec & (retx_vec | read_vec | (new_vec & window_vec));
  wire [VDL_NUM_QP-1:0] read_ready_vec = open_vec & read_vec & positive_vec;
  wire [VDL_NUM_QP-1:0] positive_ready_vec = ready_vec & positive_vec;
  wire [VDL_NUM_QP-1:0] usable_ready_vec = ready_vec & usable_vec;

  // QPs away only for the moment: granted, or released and not yet offered their next packet.
  // One that sent the last packet of a message (ended) has nothing prepared ahead, so it is
  // not waited for, but its class still gets its part of a refill. A QP out of RTS offers no
  // packet until it is set up again, so it is never away, even while its last grant is held.
  reg [VDL_NUM_QP-1:0] busy_vec;
  reg [VDL_NUM_QP-1:0] ended_vec;
  wire [VDL_NUM_QP-1:0] absent_vec = (busy_vec | held_vec) & rts_vec;
  wire [VDL_NUM_QP-1:0] coming_vec = (held_vec | (busy_vec & ~ended_vec)) & rts_vec;
  wire [VDL_NUM_QP-1:0] waiting_vec = positive_vec & coming_vec;

  // Class state
  // Bit k of reach is set when 2^k quanta bring the class deficit above zero. At the floor a
  // class of share 1 needs 2^13 quanta, so bit 13 is always set for a share above 0.
  reg [VDL_QPN_W-1:0] pointer[0:NUM_CLASS-1];
  reg signed [DEF_W-1:0] deficit[0:NUM_CLASS-1];
  reg [MULTIPLE_W-1:0] reach[0:NUM_CLASS-1];
  reg signed [TOKEN_W-1:0] tokens[0:NUM_CLASS-1];

  // Decision timing
  wire enable = ctx_init_done && host_cfg_tx_enable;
  reg phase;
  reg reserved_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
      reserved_slot <= 1'b0;
    end else begin
      phase <= !phase;
      if (phase) reserved_slot <= !reserved_slot;
    end
  end

  // Registered inputs
  // The class registers are static settings, and the backlog flag and the time base feed deep
  // logic (the class choice and the pacer calendar), so we take all of them one cycle late and
  // those paths start at flops rather than at a neighbouring unit.
  reg [VDL_NUM_CLASS*VDL_CLASS_TYPE_W-1:0] class_type_q;
  reg [VDL_NUM_CLASS*VDL_SHARE_W-1:0] class_share_q;
  reg [VDL_NUM_CLASS*VDL_RATE_W-1:0] class_rate_q;
  reg backlog_q;
  reg [VDL_TS_W-1:0] now_ts_q;
  reg [NUM_CLASS-1:0] share_zero_q;

  integer share_loop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_type_q  <= {VDL_NUM_CLASS * VDL_CLASS_TYPE_W{1'b0}};
      class_share_q <= {VDL_NUM_CLASS * VDL_SHARE_W{1'b0}};
      class_rate_q  <= {VDL_NUM_CLASS * VDL_RATE_W{1'b0}};
      backlog_q     <= 1'b0;
      now_ts_q      <= {VDL_TS_W{1'b0}};
      share_zero_q  <= {NUM_CLASS{1'b0}};
    end else begin
      class_type_q  <= host_cfg_class_type;
      class_share_q <= host_cfg_class_share;
      class_rate_q  <= host_cfg_class_rate;
      backlog_q     <= sq_sched_backlog;
      now_ts_q      <= tmr_now_ts;
      for (share_loop = 0; share_loop < NUM_CLASS; share_loop = share_loop + 1)
      share_zero_q[share_loop] <=
          host_cfg_class_share[share_loop*VDL_SHARE_W+:VDL_SHARE_W] == {VDL_SHARE_W{1'b0}};
    end
  end

  // Grant registers
  reg grant_valid_q;
  reg [VDL_QPN_W-1:0] grant_qpn_q;
  reg [VDL_GRANT_W-1:0] grant_kind_q;
  reg [VDL_CLASS_W-1:0] grant_class_q;
  reg ack_grant_q;

  // Search, first cycle of a decision
  // In every class we look for the next ready QP with deficit left, the next that may still
  // overdraw and the next of any kind, and take the first of the three that finds one. The
  // last serves in the decision that starts a new round, so a refill never costs a slot.
  reg [NUM_CLASS-1:0] data_found_q;
  reg [NUM_CLASS-1:0] positive_q;
  reg [NUM_CLASS-1:0] usable_q;
  reg [NUM_CLASS-1:0] waiting_q;
  reg [NUM_CLASS-1:0] away_q;
  reg [NUM_CLASS-1:0] absent_q;
  reg [NUM_CLASS-1:0] read_found_q;
  reg [VDL_QPN_W-1:0] data_index_q[0:NUM_CLASS-1];
  reg [VDL_QPN_W-1:0] read_index_q[0:NUM_CLASS-1];

  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASS; class_index = class_index + 1) begin : g_search
      // A visit sends one packet. A granted QP is held until its charge, so a turn of
      // several packets in a row could not be served at line rate anyway.
      wire [VDL_QPN_W-1:0] start = pointer[class_index] + 1'b1;
      wire positive_found;
      wire usable_found;
      wire data_found;
      wire read_found;
      wire [VDL_QPN_W-1:0] positive_index;
      wire [VDL_QPN_W-1:0] usable_index;
      wire [VDL_QPN_W-1:0] data_index;
      wire [VDL_QPN_W-1:0] read_index;

      vdl_sched_search u_positive (
          .vec  (positive_ready_vec & member_vec[class_index]),
          .start(start),
          .found(positive_found),
          .index(positive_index)
      );

      vdl_sched_search u_usable (
          .vec  (usable_ready_vec & member_vec[class_index]),
          .start(start),
          .found(usable_found),
          .index(usable_index)
      );

      vdl_sched_search u_data (
          .vec  (ready_vec & member_vec[class_index]),
          .start(start),
          .found(data_found),
          .index(data_index)
      );

      vdl_sched_search u_read (
          .vec  (read_ready_vec & member_vec[class_index]),
          .start(start),
          .found(read_found),
          .index(read_index)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_found_q[class_index] <= 1'b0;
          positive_q[class_index] <= 1'b0;
          usable_q[class_index] <= 1'b0;
          waiting_q[class_index] <= 1'b0;
          away_q[class_index] <= 1'b0;
          absent_q[class_index] <= 1'b0;
          read_found_q[class_index] <= 1'b0;
          data_index_q[class_index] <= {VDL_QPN_W{1'b0}};
          read_index_q[class_index] <= {VDL_QPN_W{1'b0}};
        end else if (!phase) begin
          data_found_q[class_index] <= data_found;
          positive_q[class_index] <= positive_found;
          usable_q[class_index] <= usable_found;
          waiting_q[class_index] <= |(waiting_vec & member_vec[class_index]);
          away_q[class_index] <= |(coming_vec & member_vec[class_index]);
          absent_q[class_index] <= |(absent_vec & member_vec[class_index]);
          read_found_q[class_index] <= read_found;
          data_index_q[class_index] <= positive_found ? positive_index :
              usable_found ? usable_index : data_index;
          read_index_q[class_index] <= read_index;
        end
      end
    end
  endgenerate

  // New rounds
  // A class whose ready QPs have all spent their deficit starts a new round in this decision.
  // Every QP of the class gets its positive bit back at once and its refill at its next
  // charge, so no deficit is swept. While a QP of the class with deficit left is only away
  // (granted, or released and not yet offered its next packet), the round waits for it, and
  // the class goes on with a QP that may still overdraw by up to a quantum. A QP that sends
  // small packets is away after nearly every grant and would otherwise lose its turns to
  // rounds that end early. Once no ready QP may overdraw, the round starts anyway.
  // While vdl_sq has a backlog, such a class sits the decision out instead, for up to 63
  // decisions in a row. A round started while every QP with deficit left is away refills the
  // QPs with long packets before those with short packets have spent theirs. The backlog keeps
  // the line busy meanwhile, and the limit covers a QP that ran out of work while busy.
  reg [STALL_W-1:0] stall_count[0:NUM_CLASS-1];
  reg [NUM_CLASS-1:0] stall_open;
  wire [NUM_CLASS-1:0] stalled = {NUM_CLASS{backlog_q}} & stall_open & data_found_q &
      ~positive_q & ~usable_q & waiting_q;
  wire [NUM_CLASS-1:0] class_found = data_found_q & ~stalled;

  // A class with no ready QP while one of its QPs is granted or being prepared is absent for
  // the moment. It is waited for in the same way (away) unless that QP ended a message.
  wire [NUM_CLASS-1:0] absent = {NUM_CLASS{backlog_q}} & stall_open & ~data_found_q & absent_q;
  wire [NUM_CLASS-1:0] away = absent & away_q;
  wire [NUM_CLASS-1:0] round_start = {NUM_CLASS{phase && enable}} & class_found & ~positive_q &
      (~waiting_q | ~usable_q);
  reg [VDL_NUM_QP-1:0] round_start_vec;

  integer round_loop;
  always @(*) begin
    round_start_vec = {VDL_NUM_QP{1'b0}};
    for (round_loop = 0; round_loop < NUM_CLASS; round_loop = round_loop + 1)
    if (round_start[round_loop]) round_start_vec = round_start_vec | member_vec[round_loop];
  end

  // Class eligibility
  reg [NUM_CLASS-1:0] guaranteed;
  reg [NUM_CLASS-1:0] best_effort;
  reg [NUM_CLASS-1:0] tokens_ok;
  reg [NUM_CLASS-1:0] deficit_positive;

  integer class_loop;
  always @(*) begin
    for (class_loop = 0; class_loop < NUM_CLASS; class_loop = class_loop + 1) begin
      guaranteed[class_loop] =
          class_type_q[class_loop*VDL_CLASS_TYPE_W+:VDL_CLASS_TYPE_W] == VDL_CLASS_EXACT ||
          class_type_q[class_loop*VDL_CLASS_TYPE_W+:VDL_CLASS_TYPE_W] == VDL_CLASS_MINIMUM;
      best_effort[class_loop] =
          class_type_q[class_loop*VDL_CLASS_TYPE_W+:VDL_CLASS_TYPE_W] ==
          VDL_CLASS_BEST_EFFORT;
      tokens_ok[class_loop] =
          class_type_q[class_loop*VDL_CLASS_TYPE_W+:VDL_CLASS_TYPE_W] != VDL_CLASS_EXACT ||
          tokens[class_loop] > 0;
      deficit_positive[class_loop] = deficit[class_loop] > 0;
    end
  end

  // Class choice, second cycle of a decision
  // Best-effort classes are looked at only when no exact or minimum class can send, and the
  // classes of share 0 (spare) only when no class of a share above 0 can send. When no
  // candidate of the group has deficit left, the whole group gets the same power-of-two
  // multiple of its quanta in this same decision, the least that brings one of them above
  // zero, so a refill does not cost a slot of its own. Spare classes take turns one packet
  // at a time and keep no deficit, since a quantum of zero would never bring them a turn.
  wire [NUM_CLASS-1:0] guaranteed_kind = guaranteed & tokens_ok & ~share_zero_q;
  wire [NUM_CLASS-1:0] best_kind = best_effort & ~share_zero_q;
  wire [NUM_CLASS-1:0] spare_kind = (guaranteed & tokens_ok | best_effort) & share_zero_q;
  wire [NUM_CLASS-1:0] guaranteed_set = class_found & guaranteed_kind;
  wire [NUM_CLASS-1:0] best_set = class_found & best_kind;
  wire [NUM_CLASS-1:0] spare_set = class_found & spare_kind;
  wire use_guaranteed = |guaranteed_set;
  wire use_best = !use_guaranteed && |best_set;
  wire use_spare = !use_guaranteed && !(|best_set);
  wire [NUM_CLASS-1:0] group_kind = use_guaranteed ? guaranteed_kind : best_kind;
  wire [NUM_CLASS-1:0] group_set = use_guaranteed ? guaranteed_set : best_set;
  wire [NUM_CLASS-1:0] group_positive = group_set & deficit_positive;

  // A class that sits out or is away with deficit left holds the refill back, and the classes
  // of its group that have spent theirs wait for it. Otherwise a class of few QPs with short
  // packets would lose every slot that came while its QPs were busy, and get its bytes only
  // when its QPs happened to be ready as room came free.
  wire [NUM_CLASS-1:0] stalled_positive = (stalled | away) & deficit_positive & group_kind;
  wire hold = |stalled_positive;

  // The refill also goes to a class of the group that is absent, or away with its deficit
  // spent, since it is as backlogged as the others and would otherwise miss the refill of
  // this round. The stall budget ends this for a class whose QPs have run out of work.
  wire [NUM_CLASS-1:0] refill_set = group_set |
      (absent | away_q & stall_open & ~deficit_positive) & group_kind;
  wire refill = |group_set && !(|group_positive) && !hold;

  // Candidates of the refill
  // The multiple is the least that brings a class of the group above zero, among the classes
  // with a ready QP and those whose QPs are away. The classes that need the fewest quanta
  // share one reach, and one of them with a ready QP is granted. An away class that is
  // nearest leaves the decision without a grant, as it would have had its QPs been ready, so
  // the others do not take its turns. One away with deficit left keeps the multiple at one
  // for the same reason. Whether one class needs fewer than another is known from flops.
  wire [NUM_CLASS-1:0] coming = away_q & stall_open;
  wire [NUM_CLASS-1:0] backlogged = group_set | coming & group_kind;
  reg [NUM_CLASS-1:0] nearest;
  reg [MULTIPLE_W-1:0] refill_reach;

  integer near_loop;
  integer other_loop;
  always @(*) begin
    refill_reach = {MULTIPLE_W{1'b0}};
    for (near_loop = 0; near_loop < NUM_CLASS; near_loop = near_loop + 1) begin
      nearest[near_loop] = backlogged[near_loop];
      for (other_loop = 0; other_loop < NUM_CLASS; other_loop = other_loop + 1)
      if (backlogged[other_loop] && |(reach[other_loop] & ~reach[near_loop]))
        nearest[near_loop] = 1'b0;
      if (nearest[near_loop]) refill_reach = refill_reach | reach[near_loop];
    end
  end

  wire [NUM_CLASS-1:0] data_candidates = use_spare ? spare_set :
      refill ? nearest & group_set : |group_positive ? group_positive :
      hold ? {NUM_CLASS{1'b0}} : group_set;
  wire [NUM_CLASS-1:0] read_candidates = read_found_q & (guaranteed | best_effort) & tokens_ok &
      deficit_positive;
  reg [2:0] guaranteed_pointer;
  reg [2:0] best_pointer;
  reg [2:0] spare_pointer;
  reg [2:0] read_pointer;
  wire data_class_found;
  wire [2:0] data_class;
  wire read_class_found;
  wire [2:0] read_class;

  vdl_find_next #(
      .N    (NUM_CLASS),
      .IDX_W(3)
  ) u_data_class (
      .vec  (data_candidates),
      .start(use_guaranteed ? guaranteed_pointer : use_best ? best_pointer : spare_pointer),
      .found(data_class_found),
      .index(data_class)
  );

  vdl_find_next #(
      .N    (NUM_CLASS),
      .IDX_W(3)
  ) u_read_class (
      .vec  (read_candidates),
      .start(read_pointer),
      .found(read_class_found),
      .index(read_class)
  );

  reg [OUT_W-1:0] outstanding;
  wire decide = phase && enable;
  // A grant is made only when vdl_sq could run its op at once. One that waited there for
  // descriptor room would hold its QP, and a QP with short packets would then get one packet
  // per packet of the other classes.
  wire room = outstanding < GRANT_CAP && sq_sched_room;
  wire data_ok = data_class_found && room;
  wire read_ok = read_class_found && room;
  reg [CHOICE_W-1:0] choice;

  always @(*) begin
    choice = CHOICE_NONE;
    if (decide) begin
      if (reserved_slot) begin
        if (loss_sched_ack_req) choice = CHOICE_ACK;
        else if (read_ok) choice = CHOICE_READ;
        else if (data_ok) choice = CHOICE_DATA;
      end else begin
        if (data_ok) choice = CHOICE_DATA;
        else if (loss_sched_ack_req) choice = CHOICE_ACK;
        else if (read_ok) choice = CHOICE_READ;
      end
    end
  end

  wire grant_data = choice == CHOICE_DATA;
  wire grant_read = choice == CHOICE_READ;
  wire grant_any = grant_data || grant_read;
  wire do_refill = decide && refill && (choice == CHOICE_DATA || choice == CHOICE_NONE);
  wire [2:0] grant_class = grant_read ? read_class : data_class;
  wire [VDL_QPN_W-1:0] grant_qpn = grant_read ? read_index_q[read_class] : data_index_q[data_class];
  wire [VDL_GRANT_W-1:0] grant_kind = grant_read ? VDL_GRANT_RDRESP :
      retx_vec[grant_qpn] ? VDL_GRANT_RETX : read_vec[grant_qpn] ? VDL_GRANT_RDRESP :
      VDL_GRANT_NEW;

  // QP deficits and class charges
  wire estimate_valid;
  wire [VDL_CLASS_W-1:0] estimate_class;
  wire [VDL_CHARGE_W-1:0] estimate_bytes;
  wire correct_valid;
  wire [VDL_CLASS_W-1:0] correct_class;
  wire signed [VDL_CHARGE_W:0] correct_bytes;

  vdl_sched_deficit u_deficit (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep_valid     (sq_sched_prep_valid),
      .prep_qpn       (sq_sched_prep_qpn),
      .prep_bytes     (sq_sched_prep_bytes),
      .grant_valid    (grant_valid_q),
      .grant_qpn      (grant_qpn_q),
      .grant_class    (grant_class_q),
      .round_start    (round_start),
      .round_start_vec(round_start_vec),
      .charge_valid   (sq_sched_charge_valid),
      .charge_qpn     (sq_sched_charge_qpn),
      .charge_bytes   (sq_sched_charge_bytes),
      .positive_vec   (positive_vec),
      .usable_vec     (usable_vec),
      .estimate_valid (estimate_valid),
      .estimate_class (estimate_class),
      .estimate_bytes (estimate_bytes),
      .correct_valid  (correct_valid),
      .correct_class  (correct_class),
      .correct_bytes  (correct_bytes)
  );

  // Pacer
  wire release_valid;
  wire [VDL_QPN_W-1:0] release_qpn;

  vdl_sched_pacer u_pacer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tmr_now_ts   (now_ts_q),
      .cfg_valid    (host_sched_pacer_valid),
      .cfg_qpn      (host_sched_pacer_qpn),
      .cfg_rate     (host_sched_pacer_rate),
      .cfg_burst    (host_sched_pacer_burst),
      .charge_valid (sq_sched_charge_valid),
      .charge_qpn   (sq_sched_charge_qpn),
      .charge_bytes (sq_sched_charge_bytes),
      .release_valid(release_valid),
      .release_qpn  (release_qpn),
      .pacer_vec    (pacer_vec)
  );

  // Grants
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_qpn_q   <= {VDL_QPN_W{1'b0}};
      grant_kind_q  <= VDL_GRANT_NEW;
      grant_class_q <= {VDL_CLASS_W{1'b0}};
      ack_grant_q   <= 1'b0;
    end else begin
      grant_valid_q <= grant_any;
      grant_qpn_q   <= grant_qpn;
      grant_kind_q  <= grant_kind;
      grant_class_q <= grant_class;
      ack_grant_q   <= choice == CHOICE_ACK;
    end
  end

  assign sched_sq_grant_valid = grant_valid_q;
  assign sched_sq_grant_qpn   = grant_qpn_q;
  assign sched_sq_grant_kind  = grant_kind_q;
  assign sched_loss_ack_grant = ack_grant_q;

  // QP flags
  reg [VDL_NUM_QP-1:0] busy_next;

  always @(*) begin
    busy_next = busy_vec & rts_vec & ~round_start_vec;
    if (sq_sched_prep_valid && (sq_sched_prep_new || sq_sched_prep_retx || sq_sched_prep_rdresp))
      busy_next[sq_sched_prep_qpn] = 1'b0;
    if (grant_any) busy_next[grant_qpn] = 1'b1;
  end

  integer member_loop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_vec <= {VDL_NUM_QP{1'b0}};
      retx_vec <= {VDL_NUM_QP{1'b0}};
      read_vec <= {VDL_NUM_QP{1'b0}};
      window_vec <= {VDL_NUM_QP{1'b0}};
      rts_vec <= {VDL_NUM_QP{1'b0}};
      held_vec <= {VDL_NUM_QP{1'b0}};
      busy_vec <= {VDL_NUM_QP{1'b0}};
      ended_vec <= {VDL_NUM_QP{1'b0}};
      for (member_loop = 0; member_loop < NUM_CLASS; member_loop = member_loop + 1)
      member_vec[member_loop] <= {VDL_NUM_QP{1'b0}};
      outstanding <= {OUT_W{1'b0}};
    end else begin
      if (sq_sched_prep_valid) begin
        new_vec[sq_sched_prep_qpn]  <= sq_sched_prep_new;
        retx_vec[sq_sched_prep_qpn] <= sq_sched_prep_retx;
        read_vec[sq_sched_prep_qpn] <= sq_sched_prep_rdresp;
      end
      if (ctx_upd_valid) begin
        rts_vec[ctx_upd_qpn] <= ctx_upd_state == VDL_QPS_RTS && !ctx_upd_to_error;
        window_vec[ctx_upd_qpn] <= ctx_upd_window_open;
        for (member_loop = 0; member_loop < NUM_CLASS; member_loop = member_loop + 1)
        member_vec[member_loop][ctx_upd_qpn] <= ctx_upd_class == member_loop[2:0];
      end
      if (release_valid) held_vec[release_qpn] <= 1'b0;
      if (grant_any) held_vec[grant_qpn] <= 1'b1;
      busy_vec <= busy_next;
      if (sq_sched_prep_valid && sq_sched_prep_end) ended_vec[sq_sched_prep_qpn] <= 1'b1;
      if (grant_any) ended_vec[grant_qpn] <= 1'b0;
      outstanding <= outstanding + {{(OUT_W - 1) {1'b0}}, grant_any} -
          {{(OUT_W - 1) {1'b0}}, release_valid};
    end
  end

  // Refill amounts
  // The refill is added one cycle after its decision, which is still before the next one. The
  // reach bits of the decision were formed from the shares of the cycle before it, so the
  // quanta are taken from those same shares, two cycles late. A CLASS_CFG write between the
  // two would otherwise pair the multiple of the old share with the quantum of the new one.
  reg refill_q;
  reg [NUM_CLASS-1:0] refill_set_q;
  reg [MULTIPLE_W-1:0] refill_reach_q;
  reg [VDL_NUM_CLASS*VDL_SHARE_W-1:0] reach_share_q;
  reg [VDL_NUM_CLASS*VDL_SHARE_W-1:0] refill_share_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
      refill_set_q <= {NUM_CLASS{1'b0}};
      refill_reach_q <= {MULTIPLE_W{1'b0}};
      reach_share_q <= {VDL_NUM_CLASS * VDL_SHARE_W{1'b0}};
      refill_share_q <= {VDL_NUM_CLASS * VDL_SHARE_W{1'b0}};
    end else begin
      refill_q <= do_refill;
      refill_set_q <= refill_set;
      refill_reach_q <= refill_reach;
      reach_share_q <= class_share_q;
      refill_share_q <= reach_share_q;
    end
  end

  wire [MULTIPLE_W-1:0] refill_multiple = refill_reach_q & ~(refill_reach_q << 1);
  reg [AMOUNT_W-1:0] refill_amount[0:NUM_CLASS-1];

  integer amount_loop;
  integer multiple_loop;
  always @(*) begin
    for (amount_loop = 0; amount_loop < NUM_CLASS; amount_loop = amount_loop + 1) begin
      refill_amount[amount_loop] = {AMOUNT_W{1'b0}};
      for (multiple_loop = 0; multiple_loop < MULTIPLE_W; multiple_loop = multiple_loop + 1)
      if (refill_q && refill_set_q[amount_loop] && refill_multiple[multiple_loop])
        refill_amount[amount_loop] = refill_amount[amount_loop] | {
          {(AMOUNT_W - VDL_SHARE_W) {1'b0}}, refill_share_q[amount_loop*VDL_SHARE_W+:VDL_SHARE_W]
        } << (UNIT_SHIFT + multiple_loop);
    end
  end

  // Class deficits, pointers and exact-class tokens
  // Tokens are kept in 1/1024 byte, so the rate in bytes per 1,024 cycles is added every cycle
  // and the credit of an interval is spread evenly across it. A class is charged four cycles
  // after its grant, so the next decision may still see its deficit from before, and the
  // difference is carried into the following rounds.
  wire signed [DEF_W-1:0] estimate_amount = {{(DEF_W - VDL_CHARGE_W) {1'b0}}, estimate_bytes};
  wire signed [DEF_W-1:0] correct_amount = {
    {(DEF_W - VDL_CHARGE_W - 1) {correct_bytes[VDL_CHARGE_W]}}, correct_bytes
  };

  reg signed [DEF_W-1:0] class_charge[0:NUM_CLASS-1];

  integer charge_loop;
  always @(posedge clk or negedge rst_n) begin : class_charges
    reg signed [DEF_W-1:0] charge_amount;
    if (!rst_n) begin
      for (charge_loop = 0; charge_loop < NUM_CLASS; charge_loop = charge_loop + 1)
      class_charge[charge_loop] <= {DEF_W{1'b0}};
    end else begin
      for (charge_loop = 0; charge_loop < NUM_CLASS; charge_loop = charge_loop + 1) begin
        charge_amount = {DEF_W{1'b0}};
        if (estimate_valid && estimate_class == charge_loop[2:0])
          charge_amount = charge_amount + estimate_amount;
        if (correct_valid && correct_class == charge_loop[2:0])
          charge_amount = charge_amount + correct_amount;
        class_charge[charge_loop] <= charge_amount;
      end
    end
  end

  integer state_loop;
  integer reach_loop;
  always @(posedge clk or negedge rst_n) begin : class_update
    reg signed [  SUM_W-1:0] next_sum;
    reg signed [  SUM_W-1:0] next_need;
    reg                      below_floor;
    reg                      above_ceil;
    reg signed [  DEF_W-1:0] next_deficit;
    reg        [  SUM_W-1:0] need_value;
    reg signed [TOKEN_W-1:0] next_tokens;
    reg signed [  DEF_W-1:0] charge_amount;
    if (!rst_n) begin
      for (state_loop = 0; state_loop < NUM_CLASS; state_loop = state_loop + 1) begin
        pointer[state_loop] <= {VDL_QPN_W{1'b0}};
        deficit[state_loop] <= {DEF_W{1'b0}};
        reach[state_loop]   <= {MULTIPLE_W{1'b0}};
        tokens[state_loop]  <= {TOKEN_W{1'b0}};
      end
      guaranteed_pointer <= 3'd0;
      best_pointer <= 3'd0;
      spare_pointer <= 3'd0;
      read_pointer <= 3'd0;
    end else begin
      for (state_loop = 0; state_loop < NUM_CLASS; state_loop = state_loop + 1) begin
        charge_amount = class_charge[state_loop];

        next_sum = $signed({{(SUM_W - DEF_W) {deficit[state_loop][DEF_W-1]}},
                            deficit[state_loop]}) + $signed({2'b00, refill_amount[state_loop]}) -
            $signed({{(SUM_W - DEF_W) {charge_amount[DEF_W-1]}}, charge_amount});
        below_floor = next_sum < $signed({{(SUM_W - DEF_W) {DEF_FLOOR[DEF_W-1]}}, DEF_FLOOR});
        above_ceil = next_sum > $signed({{(SUM_W - DEF_W) {1'b0}}, DEF_CEIL});
        next_deficit = below_floor ? DEF_FLOOR : above_ceil ? DEF_CEIL : next_sum[DEF_W-1:0];
        if (share_zero_q[state_loop]) next_deficit = {DEF_W{1'b0}};
        deficit[state_loop] <= next_deficit;

        // Reach bits
        // A share above floor(need / 2^(6+k)) is the same as 2^k quanta above the need. The
        // need is summed apart from the deficit so that no negation follows the clamp.
        next_need = $signed({{(SUM_W - DEF_W) {charge_amount[DEF_W-1]}}, charge_amount}) -
            $signed({{(SUM_W - DEF_W) {deficit[state_loop][DEF_W-1]}}, deficit[state_loop]}) -
            $signed({2'b00, refill_amount[state_loop]});
        need_value = below_floor ? -$signed({{(SUM_W - DEF_W) {DEF_FLOOR[DEF_W-1]}}, DEF_FLOOR}) :
            next_need;
        for (reach_loop = 0; reach_loop < MULTIPLE_W; reach_loop = reach_loop + 1)
        reach[state_loop][reach_loop] <= !share_zero_q[state_loop] &&
            (above_ceil || !below_floor && next_need[SUM_W-1] ||
            need_value >> (UNIT_SHIFT + reach_loop) <
            {{(SUM_W - VDL_SHARE_W) {1'b0}}, class_share_q[state_loop*VDL_SHARE_W+:VDL_SHARE_W]});

        if (grant_any && grant_class == state_loop[2:0]) pointer[state_loop] <= grant_qpn;

        next_tokens = tokens[state_loop] +
            $signed({8'd0, class_rate_q[state_loop*VDL_RATE_W+:VDL_RATE_W]});
        if (next_tokens > $signed(TOKEN_CAP)) next_tokens = $signed(TOKEN_CAP);
        next_tokens = next_tokens -
            $signed({{(TOKEN_W - DEF_W - 10) {charge_amount[DEF_W-1]}}, charge_amount, 10'd0});
        tokens[state_loop] <= next_tokens;
      end
      if (grant_data && use_guaranteed) guaranteed_pointer <= data_class + 1'b1;
      if (grant_data && use_best) best_pointer <= data_class + 1'b1;
      if (grant_data && use_spare) spare_pointer <= data_class + 1'b1;
      if (grant_read) read_pointer <= read_class + 1'b1;
    end
  end

  // Stall budget of each class
  // Only a data grant renews it, because READ grants of the class can go on while it sits out.
  // Only decisions that could have made a grant use it up, so a class is not given up on while
  // vdl_sq has no room for anyone. A class with no ready QP that still counts as coming uses it
  // up without a backlog too, because it holds the refill multiple of its group at one. A QP
  // that stays busy with nothing more to offer (after its last resend, say) would otherwise
  // hold it there for good.
  integer stall_loop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stall_loop = 0; stall_loop < NUM_CLASS; stall_loop = stall_loop + 1)
      stall_count[stall_loop] <= {STALL_W{1'b0}};
      stall_open <= {NUM_CLASS{1'b1}};
    end else begin
      for (stall_loop = 0; stall_loop < NUM_CLASS; stall_loop = stall_loop + 1) begin
        if (grant_data && data_class == stall_loop[2:0] || round_start[stall_loop]) begin
          stall_count[stall_loop] <= {STALL_W{1'b0}};
          stall_open[stall_loop]  <= 1'b1;
        end else if (decide && room && (stalled[stall_loop] || absent[stall_loop] ||
                                        coming[stall_loop] && !data_found_q[stall_loop])) begin
          stall_count[stall_loop] <= stall_count[stall_loop] + 1'b1;
          if (stall_count[stall_loop] == STALL_MAX - 1'b1) stall_open[stall_loop] <= 1'b0;
        end
      end
    end
  end

endmodule
