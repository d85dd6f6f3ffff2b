// Two-level timer wheel for the 1,024 RTO timers (ids 0 to 1,023) and the 1,024 ACK timers
// (ids 1,024 to 2,047). Level 0 has a slot per tick for this block of 256 ticks and the next,
// level 1 a slot per block, and each slot is a list of nodes from a pool of 4,096. We restart
// lazily: a later deadline only updates the table and the node moves when its slot comes up,
// while an earlier one takes a new node. One job enters the four-stage pipeline (read,
// deadline, decide, write) every second cycle.
module vdl_tmr_wheel (
    clk,
    rst_n,
    enable,
    now_tick,
    cfg_rto_max,
    cfg_rto_init,
    upd_valid,
    upd_qpn,
    upd_outstanding,
    stop_valid,
    stop_qpn,
    clear_valid,
    clear_qpn,
    sq_arm_valid,
    sq_arm_qpn,
    loss_valid,
    loss_ready,
    loss_stamp,
    loss_qpn,
    loss_cmd,
    loss_ticks,
    rxo_valid,
    rxo_ready,
    rxo_stamp,
    rxo_qpn,
    rxo_ticks,
    rearm_valid,
    rearm_ready,
    rearm_stamp,
    rearm_qpn,
    rearm_rnr,
    rearm_backoff,
    expiry_valid,
    expiry_ready,
    expiry_qpn,
    expiry_op
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NOW_W = 18;
  localparam TIMER_W = VDL_QPN_W + 1;
  localparam NUM_TIMER = 2 * VDL_NUM_QP;
  localparam NODE_W = 12;
  localparam NUM_NODE = 4096;
  localparam SLOT_W = 10;
  localparam NUM_SLOT = 768;
  localparam LEVEL0_SLOTS = 512;
  localparam BACKOFF_W = VDL_CX_BACKOFF_W;
  localparam ENTRY_W = 2 * NOW_W + NODE_W;
  localparam RTO_W = 1 + VDL_TICK_W + BACKOFF_W;
  localparam LINK_W = TIMER_W + 1 + NODE_W;
  localparam SHIFT_W = VDL_TICK_W + (1 << BACKOFF_W) - 1;
  localparam EXPIRY_DEPTH = 8;
  localparam EXPIRY_ADDR_W = 3;
  localparam OPK_W = 2;
  localparam [OPK_W-1:0] OPK_RTO = 2'd0;
  localparam [OPK_W-1:0] OPK_RNR = 2'd1;
  localparam [OPK_W-1:0] OPK_ACK = 2'd2;

  // Stale nodes are allowed only while the pool keeps one free node for every timer, less a
  // margin for the free FIFO's latency, so a timer that needs a node always finds one.
  localparam [NODE_W:0] STALE_LIMIT = NUM_NODE - NUM_TIMER - 8;
  localparam [NODE_W:0] FRESH_END = NUM_NODE;

  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_WALK0 = 3'd0;
  localparam [KIND_W-1:0] KIND_WALK1 = 3'd1;
  localparam [KIND_W-1:0] KIND_VISIT = 3'd2;
  localparam [KIND_W-1:0] KIND_LOSS = 3'd3;
  localparam [KIND_W-1:0] KIND_RXO = 3'd4;
  localparam [KIND_W-1:0] KIND_REARM = 3'd5;
  localparam [KIND_W-1:0] KIND_SQ = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire [NOW_W-1:0] now_tick;
  input wire [VDL_TICK_W-1:0] cfg_rto_max;
  input wire [VDL_TICK_W-1:0] cfg_rto_init;
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire upd_outstanding;
  input wire stop_valid;
  input wire [VDL_QPN_W-1:0] stop_qpn;
  input wire clear_valid;
  input wire [VDL_QPN_W-1:0] clear_qpn;
  input wire sq_arm_valid;
  input wire [VDL_QPN_W-1:0] sq_arm_qpn;
  input wire loss_valid;
  output wire loss_ready;
  input wire [NOW_W-1:0] loss_stamp;
  input wire [VDL_QPN_W-1:0] loss_qpn;
  input wire [VDL_TMR_CMD_W-1:0] loss_cmd;
  input wire [VDL_TICK_W-1:0] loss_ticks;
  input wire rxo_valid;
  output wire rxo_ready;
  input wire [NOW_W-1:0] rxo_stamp;
  input wire [VDL_QPN_W-1:0] rxo_qpn;
  input wire [VDL_TICK_W-1:0] rxo_ticks;
  input wire rearm_valid;
  output wire rearm_ready;
  input wire [NOW_W-1:0] rearm_stamp;
  input wire [VDL_QPN_W-1:0] rearm_qpn;
  input wire rearm_rnr;
  input wire [BACKOFF_W-1:0] rearm_backoff;
  output wire expiry_valid;
  input wire expiry_ready;
  output wire [VDL_QPN_W-1:0] expiry_qpn;
  output wire [OPK_W-1:0] expiry_op;

  // Queue flags that cannot drop in use, kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_out_valid;
  wire free_in_ready;
  wire [NODE_W:0] free_count;
  wire expiry_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXPIRY_ADDR_W:0] expiry_count;

  // Timer flags
  reg [NUM_TIMER-1:0] running;
  reg [NUM_TIMER-1:0] in_wheel;
  reg [VDL_NUM_QP-1:0] rnr_wait;
  reg [VDL_NUM_QP-1:0] rto_known;
  reg [VDL_NUM_QP-1:0] outstanding;
  reg [VDL_NUM_QP-1:0] sq_pending;
  reg [NUM_SLOT-1:0] head_valid;

  // Wheel position
  reg [NOW_W-1:0] vis_time;
  reg walk0_need;
  reg walk1_need;
  reg [SLOT_W-1:0] cascade_slot;

  // Pipeline stages
  reg valid_c1;
  reg [KIND_W-1:0] kind_c1;
  reg [TIMER_W-1:0] timer_c1;
  reg [VDL_TICK_W-1:0] ticks_c1;
  reg [NOW_W-1:0] stamp_c1;
  reg [VDL_TMR_CMD_W-1:0] cmd_c1;
  reg rnr_c1;
  reg [BACKOFF_W-1:0] backoff_c1;
  reg [NODE_W-1:0] node_c1;
  reg entry_hit_c1;
  reg [ENTRY_W-1:0] entry_hit_data_c1;
  reg rto_hit_c1;
  reg [RTO_W-1:0] rto_hit_data_c1;

  reg valid_c2;
  reg [KIND_W-1:0] kind_c2;
  reg [TIMER_W-1:0] timer_c2;
  reg [VDL_TICK_W-1:0] ticks_c2;
  reg [VDL_TMR_CMD_W-1:0] cmd_c2;
  reg rnr_c2;
  reg [BACKOFF_W-1:0] backoff_c2;
  reg [NODE_W-1:0] node_c2;
  reg [ENTRY_W-1:0] entry_c2;
  reg [RTO_W-1:0] rto_c2;
  reg [NOW_W-1:0] deadline_c2;

  reg valid_c3;
  reg [KIND_W-1:0] kind_c3;
  reg [TIMER_W-1:0] timer_c3;
  reg [SLOT_W-1:0] slot_c3;
  reg insert_c3;
  reg [NODE_W-1:0] insert_node_c3;
  reg table_write_c3;
  reg [ENTRY_W-1:0] table_data_c3;
  reg rto_write_c3;
  reg [RTO_W-1:0] rto_data_c3;
  reg free_c3;
  reg [NODE_W-1:0] free_node_c3;
  reg fire_c3;
  reg [OPK_W-1:0] fire_op_c3;
  reg start_c3;
  reg start_rnr_c3;
  reg halt_c3;
  reg leave_c3;
  reg enter_c3;
  reg stale_up_c3;
  reg stale_down_c3;
  reg kill_c3;

  // Immediate stops
  // An error or a reset of the QP stops both of its timers at once. A start already past its
  // decision for the same timer must not set it running again afterwards.
  wire stop_any = stop_valid || clear_valid;
  wire stop_hits_c2 = stop_valid && stop_qpn == timer_c2[VDL_QPN_W-1:0] ||
      clear_valid && clear_qpn == timer_c2[VDL_QPN_W-1:0];
  wire stop_hits_c3 = stop_valid && stop_qpn == timer_c3[VDL_QPN_W-1:0] ||
      clear_valid && clear_qpn == timer_c3[VDL_QPN_W-1:0];

  // Pool and queues
  wire visit_valid;
  wire [NODE_W+TIMER_W-1:0] visit_data;
  wire [NODE_W-1:0] free_out_node;
  reg [NODE_W:0] fresh_count;
  reg [NODE_W:0] stale_count;

  // Job selection
  wire sq_found;
  wire [VDL_QPN_W-1:0] sq_index;
  reg [VDL_QPN_W-1:0] sq_start;
  reg last_visit;
  wire issue = enable && !valid_c1;
  wire [2:0] visits_open = {2'b00, valid_c1 && kind_c1 == KIND_VISIT} +
      {2'b00, valid_c2 && kind_c2 == KIND_VISIT} + {2'b00, valid_c3 && kind_c3 == KIND_VISIT};
  wire expiry_room = {1'b0, expiry_count} + {{(EXPIRY_ADDR_W - 1) {1'b0}}, visits_open} <
      EXPIRY_DEPTH;
  wire command_ready = rearm_valid || loss_valid || rxo_valid || sq_found;
  wire visit_ready = visit_valid && expiry_room;
  wire pick_walk0 = issue && walk0_need;
  wire pick_walk1 = issue && !walk0_need && walk1_need;
  wire pick_other = issue && !walk0_need && !walk1_need;
  wire pick_visit = pick_other && visit_ready && (!command_ready || !last_visit);
  wire pick_command = pick_other && command_ready && !pick_visit;
  wire pick_rearm = pick_command && rearm_valid;
  wire pick_loss = pick_command && !rearm_valid && loss_valid;
  wire pick_rxo = pick_command && !rearm_valid && !loss_valid && rxo_valid;
  wire pick_sq = pick_command && !rearm_valid && !loss_valid && !rxo_valid;
  wire pick_any = pick_walk0 || pick_walk1 || pick_visit || pick_command;

  assign rearm_ready = pick_rearm;
  assign loss_ready  = pick_loss;
  assign rxo_ready   = pick_rxo;

  vdl_find_next #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_sq_next (
      .vec  (sq_pending),
      .start(sq_start),
      .found(sq_found),
      .index(sq_index)
  );

  reg [KIND_W-1:0] pick_kind;
  reg [TIMER_W-1:0] pick_timer;
  reg [VDL_TICK_W-1:0] pick_ticks;
  reg [VDL_TMR_CMD_W-1:0] pick_cmd;
  reg [NOW_W-1:0] pick_stamp;

  always @(*) begin
    pick_kind  = KIND_SQ;
    pick_timer = {1'b0, sq_index};
    pick_ticks = loss_ticks;
    pick_cmd   = loss_cmd;
    pick_stamp = now_tick;
    if (pick_walk0) begin
      pick_kind = KIND_WALK0;
    end else if (pick_walk1) begin
      pick_kind = KIND_WALK1;
    end else if (pick_visit) begin
      pick_kind  = KIND_VISIT;
      pick_timer = visit_data[TIMER_W-1:0];
    end else if (pick_rearm) begin
      pick_kind  = KIND_REARM;
      pick_timer = {1'b0, rearm_qpn};
      pick_stamp = rearm_stamp;
    end else if (pick_loss) begin
      pick_kind  = KIND_LOSS;
      pick_timer = {1'b0, loss_qpn};
      pick_stamp = loss_stamp;
    end else if (pick_rxo) begin
      pick_kind  = KIND_RXO;
      pick_timer = {1'b1, rxo_qpn};
      pick_ticks = rxo_ticks;
      pick_stamp = rxo_stamp;
    end
  end

  // Read the tables
  // A write in this cycle to the same timer is caught here and one in the next cycle in the
  // read data stage, so a job never decides on a stale entry.
  wire [ENTRY_W-1:0] ram_entry_c1;
  wire [  RTO_W-1:0] ram_rto_c1;

  vdl_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (NUM_TIMER),
      .ADDR_W(TIMER_W)
  ) u_deadline (
      .clk    (clk),
      .wr_en  (table_write_c3),
      .wr_addr(timer_c3),
      .wr_data(table_data_c3),
      .rd_en  (pick_any),
      .rd_addr(pick_timer),
      .rd_data(ram_entry_c1)
  );

  vdl_ram_1r1w #(
      .WIDTH (RTO_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_rto (
      .clk    (clk),
      .wr_en  (rto_write_c3),
      .wr_addr(timer_c3[VDL_QPN_W-1:0]),
      .wr_data(rto_data_c3),
      .rd_en  (pick_any),
      .rd_addr(pick_timer[VDL_QPN_W-1:0]),
      .rd_data(ram_rto_c1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1   <= 1'b0;
      last_visit <= 1'b0;
      sq_start   <= {VDL_QPN_W{1'b0}};
    end else begin
      valid_c1 <= pick_any;
      if (pick_visit || pick_command) begin
        last_visit <= pick_visit;
      end
      if (pick_sq) begin
        sq_start <= sq_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    kind_c1 <= pick_kind;
    timer_c1 <= pick_timer;
    ticks_c1 <= pick_ticks;
    stamp_c1 <= pick_stamp;
    cmd_c1 <= pick_cmd;
    rnr_c1 <= rearm_rnr;
    backoff_c1 <= rearm_backoff;
    node_c1 <= visit_data[NODE_W+TIMER_W-1:TIMER_W];
    entry_hit_c1 <= table_write_c3 && timer_c3 == pick_timer;
    entry_hit_data_c1 <= table_data_c3;
    rto_hit_c1 <= rto_write_c3 && timer_c3[VDL_QPN_W-1:0] == pick_timer[VDL_QPN_W-1:0];
    rto_hit_data_c1 <= rto_data_c3;
  end

  // Deadline
  wire [ENTRY_W-1:0] entry_c1 = table_write_c3 && timer_c3 == timer_c1 ? table_data_c3 :
      entry_hit_c1 ? entry_hit_data_c1 : ram_entry_c1;
  wire rto_now_hit_c1 = rto_write_c3 && timer_c3[VDL_QPN_W-1:0] == timer_c1[VDL_QPN_W-1:0];
  wire [RTO_W-1:0] rto_read_c1 = rto_now_hit_c1 ? rto_data_c3 :
      rto_hit_c1 ? rto_hit_data_c1 : ram_rto_c1;
  wire rto_entry_known_c1 = rto_known[timer_c1[VDL_QPN_W-1:0]] || rto_now_hit_c1 && rto_write_c3;
  wire [RTO_W-1:0] rto_entry_c1 = rto_entry_known_c1 ? rto_read_c1 : {RTO_W{1'b0}};
  wire rto_set_c1 = rto_entry_c1[RTO_W-1];
  wire [VDL_TICK_W-1:0] rto_value_c1 = rto_set_c1 ? rto_entry_c1[BACKOFF_W+:VDL_TICK_W] :
      cfg_rto_init;
  wire [BACKOFF_W-1:0] backoff_used_c1 = kind_c1 == KIND_REARM && !rnr_c1 ? backoff_c1 :
      rto_entry_c1[BACKOFF_W-1:0];
  wire [SHIFT_W-1:0] rto_shifted_c1 = {{(SHIFT_W - VDL_TICK_W) {1'b0}}, rto_value_c1} <<
      backoff_used_c1;
  wire [VDL_TICK_W-1:0] rto_ticks_c1 = rto_shifted_c1 >
      {{(SHIFT_W - VDL_TICK_W) {1'b0}}, cfg_rto_max} ? cfg_rto_max :
      rto_shifted_c1[VDL_TICK_W-1:0];
  wire use_rto_c1 = kind_c1 == KIND_SQ || kind_c1 == KIND_REARM;
  wire [VDL_TICK_W-1:0] ticks_used_c1 = use_rto_c1 ? rto_ticks_c1 : ticks_c1;

  // Queued commands count from the tick they arrived in, arms from vdl_sq from the tick they
  // are taken. That tick is already part gone, so the timer expires at the tick boundary after
  // the one N ticks on, which keeps it from expiring before N whole ticks have passed.
  wire [NOW_W-1:0] deadline_c1 = stamp_c1 + {{(NOW_W - VDL_TICK_W) {1'b0}}, ticks_used_c1} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= valid_c1;
    end
  end

  always @(posedge clk) begin
    kind_c2 <= kind_c1;
    timer_c2 <= timer_c1;
    ticks_c2 <= ticks_c1;
    cmd_c2 <= cmd_c1;
    rnr_c2 <= rnr_c1;
    backoff_c2 <= backoff_c1;
    node_c2 <= node_c1;
    entry_c2 <= entry_c1;
    rto_c2 <= rto_entry_c1;
    deadline_c2 <= deadline_c1;
  end

  // Decide
  wire [VDL_QPN_W-1:0] qpn_c2 = timer_c2[VDL_QPN_W-1:0];
  wire ack_timer_c2 = timer_c2[TIMER_W-1];
  wire [NOW_W-1:0] old_deadline_c2 = entry_c2[ENTRY_W-1-:NOW_W];
  wire [NOW_W-1:0] placed_c2 = entry_c2[NODE_W+:NOW_W];
  wire [NODE_W-1:0] primary_c2 = entry_c2[NODE_W-1:0];
  wire running_c2 = running[timer_c2];
  wire in_wheel_c2 = in_wheel[timer_c2];
  wire outstanding_c2 = outstanding[qpn_c2];
  wire [NOW_W-1:0] late_c2 = vis_time - old_deadline_c2;
  wire due_c2 = !late_c2[NOW_W-1];
  wire [NOW_W-1:0] ahead_c2 = deadline_c2 - placed_c2;
  wire node_in_time_c2 = in_wheel_c2 && !ahead_c2[NOW_W-1];
  wire stale_room_c2 = stale_count < STALE_LIMIT;

  // A command that waited past its own deadline goes to the next slot to be walked.
  wire [NOW_W-1:0] overdue_by_c2 = vis_time - deadline_c2;
  wire overdue_c2 = !overdue_by_c2[NOW_W-1];

  reg start;
  reg start_rnr;
  reg halt;
  reg rto_write;
  reg [RTO_W-1:0] rto_data;
  reg [NOW_W-1:0] place_time;

  always @(*) begin
    start = 1'b0;
    start_rnr = 1'b0;
    halt = 1'b0;
    rto_write = 1'b0;
    rto_data = rto_c2;
    place_time = overdue_c2 ? vis_time + 1'b1 : deadline_c2;

    case (kind_c2)
      KIND_SQ: begin
        start = !running_c2 && outstanding_c2;
      end

      // An ACK timer is armed only by the first unacknowledged in-order packet, so a deadline
      // left from packets that an ACK has since covered is replaced, not kept.
      KIND_RXO: begin
        start = 1'b1;
      end

      KIND_REARM: begin
        start = outstanding_c2;
        if (!rnr_c2) begin
          rto_write = 1'b1;
          rto_data[BACKOFF_W-1:0] = backoff_c2;
        end
      end

      // An RNR wait is kept through restarts, because the resend it ends with is what the
      // peer asked for.
      KIND_LOSS: begin
        rto_write = 1'b1;
        if (cmd_c2 != VDL_TMR_RNR) begin
          rto_data = {
            1'b1, ticks_c2, cmd_c2 == VDL_TMR_SET_RTO ? rto_c2[BACKOFF_W-1:0] : {BACKOFF_W{1'b0}}
          };
        end
        case (cmd_c2)
          VDL_TMR_RESTART: start = outstanding_c2 && !(running_c2 && rnr_wait[qpn_c2]);
          VDL_TMR_CANCEL:  halt = !outstanding_c2;
          VDL_TMR_RNR: begin
            start = 1'b1;
            start_rnr = 1'b1;
          end
          default: begin
          end
        endcase
      end

      KIND_VISIT: begin
        place_time = old_deadline_c2;
      end

      default: begin
      end
    endcase
  end

  // Visit outcome
  wire visit_c2 = kind_c2 == KIND_VISIT;
  wire primary_match_c2 = in_wheel_c2 && primary_c2 == node_c2;
  wire visit_stale = visit_c2 && !primary_match_c2;
  wire visit_idle = visit_c2 && primary_match_c2 && !running_c2;
  wire visit_fire = visit_c2 && primary_match_c2 && running_c2 && due_c2;
  wire visit_move = visit_c2 && primary_match_c2 && running_c2 && !due_c2;

  // Start outcome
  wire start_lazy = start && (node_in_time_c2 || in_wheel_c2 && !stale_room_c2);
  wire start_insert = start && !start_lazy;
  wire need_node = start_insert;
  wire take_fresh = need_node && fresh_count != FRESH_END;
  wire take_free = need_node && !take_fresh;
  wire [NODE_W-1:0] new_node = take_fresh ? fresh_count[NODE_W-1:0] : free_out_node;

  // Slot of a deadline
  // The current and the next block sit in level 0. Further blocks go to level 1, and a deadline
  // beyond the level 1 horizon waits in the last level 1 slot and is placed again from there.
  wire [NOW_W-9:0] block_gap = place_time[NOW_W-1:8] - vis_time[NOW_W-1:8];
  wire [SLOT_W-1:0] level0_slot = {1'b0, place_time[8:0]};
  wire [SLOT_W-1:0] level1_slot = {2'b10, block_gap > 10'd256 ? vis_time[15:8] : place_time[15:8]};
  wire [SLOT_W-1:0] place_slot = block_gap <= 10'd1 ? level0_slot : level1_slot;
  wire [SLOT_W-1:0] walk_slot = kind_c2 == KIND_WALK0 ? {1'b0, vis_time[8:0]} : cascade_slot;
  wire walk_c2 = kind_c2 == KIND_WALK0 || kind_c2 == KIND_WALK1;
  wire [SLOT_W-1:0] slot_c2 = walk_c2 ? walk_slot : place_slot;
  wire [NODE_W-1:0] head_c3;

  vdl_ram_1r1w #(
      .WIDTH (NODE_W),
      .DEPTH (NUM_SLOT),
      .ADDR_W(SLOT_W)
  ) u_head (
      .clk    (clk),
      .wr_en  (insert_c3),
      .wr_addr(slot_c3),
      .wr_data(insert_node_c3),
      .rd_en  (valid_c2),
      .rd_addr(slot_c2),
      .rd_data(head_c3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
      insert_c3 <= 1'b0;
      table_write_c3 <= 1'b0;
      rto_write_c3 <= 1'b0;
      free_c3 <= 1'b0;
      fire_c3 <= 1'b0;
      start_c3 <= 1'b0;
      halt_c3 <= 1'b0;
      leave_c3 <= 1'b0;
      enter_c3 <= 1'b0;
      stale_up_c3 <= 1'b0;
      stale_down_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
      insert_c3 <= valid_c2 && (start_insert || visit_move);
      table_write_c3 <= valid_c2 && (start || visit_move);
      rto_write_c3 <= valid_c2 && rto_write;
      free_c3 <= valid_c2 && (visit_stale || visit_idle || visit_fire);
      fire_c3 <= valid_c2 && visit_fire;
      start_c3 <= valid_c2 && start;
      halt_c3 <= valid_c2 && halt;
      leave_c3 <= valid_c2 && (visit_idle || visit_fire);
      enter_c3 <= valid_c2 && start_insert;
      stale_up_c3 <= valid_c2 && start_insert && in_wheel_c2;
      stale_down_c3 <= valid_c2 && visit_stale;
    end
  end

  always @(posedge clk) begin
    kind_c3 <= kind_c2;
    timer_c3 <= timer_c2;
    slot_c3 <= slot_c2;
    insert_node_c3 <= visit_move ? node_c2 : new_node;
    table_data_c3 <= visit_move ? {old_deadline_c2, old_deadline_c2, node_c2} :
        start_lazy ? {deadline_c2, placed_c2, primary_c2} : {deadline_c2, deadline_c2, new_node};
    rto_data_c3 <= rto_data;
    free_node_c3 <= node_c2;
    fire_op_c3 <= ack_timer_c2 ? OPK_ACK : rnr_wait[qpn_c2] ? OPK_RNR : OPK_RTO;
    start_rnr_c3 <= start_rnr;
    kill_c3 <= stop_hits_c2;
  end

  // Free nodes
  // Nodes are handed out from a counter until each has been used once, then from the FIFO of
  // returned nodes.

  vdl_fifo_ram #(
      .WIDTH (NODE_W),
      .DEPTH (NUM_NODE),
      .ADDR_W(NODE_W)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_c3),
      .in_ready (free_in_ready),
      .in_data  (free_node_c3),
      .out_valid(free_out_valid),
      .out_ready(valid_c2 && take_free),
      .out_data (free_out_node),
      .count    (free_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_count <= {(NODE_W + 1) {1'b0}};
      stale_count <= {(NODE_W + 1) {1'b0}};
    end else begin
      if (valid_c2 && take_fresh) begin
        fresh_count <= fresh_count + 1'b1;
      end
      if (stale_up_c3) begin
        stale_count <= stale_count + 1'b1;
      end else if (stale_down_c3) begin
        stale_count <= stale_count - 1'b1;
      end
    end
  end

  // Head flag of the stage 3 slot
  // Slot numbers run to 767 in ten bits, so we read the flag from its level's own vector to
  // keep every select in range. A level 1 slot never sets bit 8.
  wire [LEVEL0_SLOTS-1:0] level0_head_valid = head_valid[LEVEL0_SLOTS-1:0];
  wire [NUM_SLOT-LEVEL0_SLOTS-1:0] level1_head_valid = head_valid[NUM_SLOT-1:LEVEL0_SLOTS];
  wire head_valid_c3 = slot_c3[SLOT_W-1] ? level1_head_valid[slot_c3[7:0]] :
      level0_head_valid[slot_c3[8:0]];

  // Write
  wire [LINK_W-1:0] link_data = {timer_c3, head_valid_c3, head_valid_c3 ? head_c3 : {NODE_W{1'b0}}};
  // Slot walks
  wire walk0_active;
  wire walk1_active;
  wire walk0_busy = valid_c1 && kind_c1 == KIND_WALK0 || valid_c2 && kind_c2 == KIND_WALK0 ||
      valid_c3 && kind_c3 == KIND_WALK0;
  wire walk1_busy = valid_c1 && kind_c1 == KIND_WALK1 || valid_c2 && kind_c2 == KIND_WALK1 ||
      valid_c3 && kind_c3 == KIND_WALK1;
  wire walk0_done = !walk0_need && !walk0_busy && !walk0_active;
  wire walk1_done = !walk1_need && !walk1_busy && !walk1_active;
  wire [NOW_W-1:0] vis_next = vis_time + 1'b1;
  wire advance = enable && vis_time != now_tick && walk0_done &&
      (vis_next[7:0] != 8'd0 || walk1_done);

  // An empty slot needs no walk. A job past its decision may still be inserting into the
  // slot, so the walk is only skipped while no job is in the decide or write stage.
  wire [7:0] next_cascade_block = vis_next[15:8] + 1'b1;
  wire [SLOT_W-1:0] next_cascade_slot = {2'b10, next_cascade_block};
  wire inserts_settled = !valid_c2 && !insert_c3;
  wire skip_walk0 = inserts_settled && !level0_head_valid[vis_next[8:0]];
  wire skip_walk1 = inserts_settled && !level1_head_valid[next_cascade_block];
  wire walk0_start_c3 = valid_c3 && kind_c3 == KIND_WALK0;
  wire walk1_start_c3 = valid_c3 && kind_c3 == KIND_WALK1;

  vdl_tmr_walk #(
      .TIMER_W (TIMER_W),
      .NODE_W  (NODE_W),
      .NUM_NODE(NUM_NODE)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start0     (walk0_start_c3),
      .start1     (walk1_start_c3),
      .start_valid(head_valid_c3),
      .start_node (head_c3),
      .link_write (insert_c3),
      .link_node  (insert_node_c3),
      .link_data  (link_data),
      .active0    (walk0_active),
      .active1    (walk1_active),
      .visit_valid(visit_valid),
      .visit_ready(pick_visit),
      .visit_data (visit_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vis_time <= {NOW_W{1'b0}};
      walk0_need <= 1'b0;
      walk1_need <= 1'b0;
      cascade_slot <= {SLOT_W{1'b0}};
    end else begin
      if (!enable) begin
        vis_time <= now_tick;
      end else if (advance) begin
        vis_time   <= vis_next;
        walk0_need <= !skip_walk0;
        if (vis_next[7:0] == 8'd0) begin
          walk1_need   <= !skip_walk1;
          cascade_slot <= next_cascade_slot;
        end
      end
      if (pick_walk0) begin
        walk0_need <= 1'b0;
      end
      if (pick_walk1) begin
        walk1_need <= 1'b0;
      end
    end
  end

  // Flags
  // An arm that finds the timer running is dropped, unless a job on that timer is in flight and
  // may yet stop it.
  wire sq_arm_busy = valid_c1 && timer_c1 == {1'b0, sq_arm_qpn} ||
      valid_c2 && timer_c2 == {1'b0, sq_arm_qpn} || valid_c3 && timer_c3 == {1'b0, sq_arm_qpn};
  wire start_now_c3 = start_c3 && !kill_c3 && !stop_hits_c3;
  wire [VDL_QPN_W-1:0] qpn_c3 = timer_c3[VDL_QPN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= {NUM_TIMER{1'b0}};
      in_wheel <= {NUM_TIMER{1'b0}};
      rnr_wait <= {VDL_NUM_QP{1'b0}};
      rto_known <= {VDL_NUM_QP{1'b0}};
      outstanding <= {VDL_NUM_QP{1'b0}};
      sq_pending <= {VDL_NUM_QP{1'b0}};
      head_valid <= {NUM_SLOT{1'b0}};
    end else begin
      // Engine results
      if (start_now_c3) begin
        running[timer_c3] <= 1'b1;
        if (!timer_c3[TIMER_W-1]) begin
          rnr_wait[qpn_c3] <= start_rnr_c3;
        end
      end
      if (halt_c3 || fire_c3) begin
        running[timer_c3] <= 1'b0;
        if (!timer_c3[TIMER_W-1]) begin
          rnr_wait[qpn_c3] <= 1'b0;
        end
      end
      if (enter_c3) begin
        in_wheel[timer_c3] <= 1'b1;
      end
      if (leave_c3) begin
        in_wheel[timer_c3] <= 1'b0;
      end
      if (rto_write_c3) begin
        rto_known[qpn_c3] <= 1'b1;
      end
      if (insert_c3) begin
        head_valid[slot_c3] <= 1'b1;
      end
      if (walk0_start_c3 || walk1_start_c3) begin
        head_valid[slot_c3] <= 1'b0;
      end

      // Requester state
      if (upd_valid) begin
        outstanding[upd_qpn] <= upd_outstanding;
      end

      // Arms from vdl_sq
      if (pick_sq) begin
        sq_pending[sq_index] <= 1'b0;
      end
      if (enable && sq_arm_valid && (!running[{1'b0, sq_arm_qpn}] || sq_arm_busy)) begin
        sq_pending[sq_arm_qpn] <= 1'b1;
      end

      // Stops
      if (stop_any) begin
        if (stop_valid) begin
          running[{1'b0, stop_qpn}] <= 1'b0;
          running[{1'b1, stop_qpn}] <= 1'b0;
          rnr_wait[stop_qpn] <= 1'b0;
          sq_pending[stop_qpn] <= 1'b0;
        end
        if (clear_valid) begin
          running[{1'b0, clear_qpn}] <= 1'b0;
          running[{1'b1, clear_qpn}] <= 1'b0;
          rnr_wait[clear_qpn] <= 1'b0;
          rto_known[clear_qpn] <= 1'b0;
          sq_pending[clear_qpn] <= 1'b0;
        end
      end
    end
  end

  // Expiries

  vdl_fifo #(
      .WIDTH (VDL_QPN_W + OPK_W),
      .DEPTH (EXPIRY_DEPTH),
      .ADDR_W(EXPIRY_ADDR_W)
  ) u_expiry (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_c3),
      .in_ready (expiry_in_ready),
      .in_data  ({qpn_c3, fire_op_c3}),
      .out_valid(expiry_valid),
      .out_ready(expiry_ready),
      .out_data ({expiry_qpn, expiry_op}),
      .count    (expiry_count)
  );

endmodule
