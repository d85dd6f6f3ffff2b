// Per-QP token-bucket pacer, kept as a theoretical arrival time (TAT).
// A charge moves the QP's TAT by bytes x rate, one multiply and no divide. When the TAT runs
// more than the burst ahead of now, the QP's pacer bit drops and the QP goes on a calendar
// wheel of 64 slots of 32 cycles, where the walk of its slot checks it again. Every
// charge leaves here as a release once the QP's pacer bit is final, so the scheduler cannot
// grant the QP again on a stale bit.
module vdl_sched_pacer (
    clk,
    rst_n,
    tmr_now_ts,
    cfg_valid,
    cfg_qpn,
    cfg_rate,
    cfg_burst,
    charge_valid,
    charge_qpn,
    charge_bytes,
    release_valid,
    release_qpn,
    pacer_vec
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Times are in 1/256 cycle, because the rate is cycles per 64 bytes in 8.8 fixed point.
  localparam TIME_W = VDL_TS_W + 8;
  localparam BURST_W = 16;
  localparam PRODUCT_W = VDL_RATE_W + BURST_W;
  localparam ENTRY_W = VDL_RATE_W + 2 * TIME_W;
  localparam SLOTS = 64;
  localparam SLOT_W = 6;
  localparam SLOT_SHIFT = 5;
  localparam [SLOT_W-1:0] SLOT_REACH = 6'd60;

  // Events
  localparam EV_W = 2;
  localparam [EV_W-1:0] EV_CHARGE = 2'd0;
  localparam [EV_W-1:0] EV_CFG = 2'd1;
  localparam [EV_W-1:0] EV_WAKE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [VDL_TS_W-1:0] tmr_now_ts;

  // Pacer command
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire [VDL_RATE_W-1:0] cfg_rate;
  input wire [VDL_RATE_W-1:0] cfg_burst;

  // Charges
  input wire charge_valid;
  input wire [VDL_QPN_W-1:0] charge_qpn;
  input wire [VDL_CHARGE_W-1:0] charge_bytes;

  // Releases
  output reg release_valid;
  output reg [VDL_QPN_W-1:0] release_qpn;

  // Pacer bits
  output reg [VDL_NUM_QP-1:0] pacer_vec;

  wire [TIME_W-1:0] now_fine = {tmr_now_ts, 8'd0};
  wire [SLOT_W-1:0] now_slot = tmr_now_ts[SLOT_SHIFT+:SLOT_W];

  // Command queue
  // Commands wait for a cycle without a charge, since charges cannot wait.
  wire cfg_out_valid;
  wire cfg_pop;
  wire [VDL_QPN_W+VDL_RATE_W+BURST_W-1:0] cfg_out_data;
  /* verilator lint_off UNUSEDSIGNAL */  // commands come far apart and charges leave them a cycle
  wire cfg_in_ready;
  wire [2:0] cfg_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BURST_W-1:0] burst_clamped = |cfg_burst[VDL_RATE_W-1:BURST_W] ? {BURST_W{1'b1}} :
      cfg_burst[BURST_W-1:0];

  vdl_fifo #(
      .WIDTH (VDL_QPN_W + VDL_RATE_W + BURST_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cfg_valid),
      .in_ready (cfg_in_ready),
      .in_data  ({cfg_qpn, cfg_rate, burst_clamped}),
      .out_valid(cfg_out_valid),
      .out_ready(cfg_pop),
      .out_data (cfg_out_data),
      .count    (cfg_fill)
  );

  // Wheel walk
  reg walk_valid;
  reg [VDL_QPN_W-1:0] walk_qpn;
  reg [VDL_QPN_W-1:0] walk_tail;
  wire wake_take;

  // Event selection
  wire take_charge = charge_valid;
  wire take_cfg = !charge_valid && cfg_out_valid;
  assign wake_take = !charge_valid && !cfg_out_valid && walk_valid;
  assign cfg_pop   = take_cfg;

  reg event_valid_s0;
  reg [EV_W-1:0] event_kind_s0;
  reg [VDL_QPN_W-1:0] event_qpn_s0;

  always @(*) begin
    event_valid_s0 = take_charge || take_cfg || wake_take;
    event_kind_s0  = EV_WAKE;
    event_qpn_s0   = walk_qpn;
    if (take_charge) begin
      event_kind_s0 = EV_CHARGE;
      event_qpn_s0  = charge_qpn;
    end else if (take_cfg) begin
      event_kind_s0 = EV_CFG;
      event_qpn_s0  = cfg_out_data[VDL_RATE_W+BURST_W+:VDL_QPN_W];
    end
  end

  // Pacer table
  wire [ENTRY_W-1:0] entry_rd_data;
  reg entry_wr_en;
  reg [VDL_QPN_W-1:0] entry_wr_addr;
  reg [ENTRY_W-1:0] entry_wr_data;

  vdl_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (entry_wr_en),
      .wr_addr(entry_wr_addr),
      .wr_data(entry_wr_data),
      .rd_en  (event_valid_s0),
      .rd_addr(event_qpn_s0),
      .rd_data(entry_rd_data)
  );

  // Multiply stage
  reg event_valid_s1;
  reg [EV_W-1:0] event_kind_s1;
  reg [VDL_QPN_W-1:0] event_qpn_s1;
  reg [VDL_RATE_W-1:0] cfg_rate_s1;
  reg [BURST_W-1:0] factor_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= 1'b0;
      event_kind_s1 <= EV_WAKE;
      event_qpn_s1 <= {VDL_QPN_W{1'b0}};
      cfg_rate_s1 <= {VDL_RATE_W{1'b0}};
      factor_s1 <= {BURST_W{1'b0}};
    end else begin
      event_valid_s1 <= event_valid_s0;
      event_kind_s1 <= event_kind_s0;
      event_qpn_s1 <= event_qpn_s0;
      cfg_rate_s1 <= cfg_out_data[BURST_W+:VDL_RATE_W];
      factor_s1 <= take_charge ? charge_bytes : cfg_out_data[BURST_W-1:0];
    end
  end

  wire [VDL_RATE_W-1:0] entry_rate = entry_rd_data[VDL_RATE_W-1:0];
  wire [TIME_W-1:0] entry_span = entry_rd_data[VDL_RATE_W+:TIME_W];
  wire [TIME_W-1:0] entry_tat = entry_rd_data[VDL_RATE_W+TIME_W+:TIME_W];
  wire [VDL_RATE_W-1:0] rate_s1 = event_kind_s1 == EV_CFG ? cfg_rate_s1 : entry_rate;
  wire [PRODUCT_W-1:0] product_s1 = factor_s1 * rate_s1;

  reg event_valid_s2;
  reg [EV_W-1:0] event_kind_s2;
  reg [VDL_QPN_W-1:0] event_qpn_s2;
  reg [VDL_RATE_W-1:0] rate_s2;
  reg [TIME_W-1:0] span_s2;
  reg [TIME_W-1:0] tat_s2;
  /* verilator lint_off UNUSEDSIGNAL */  // below 1/256 cycle is dropped
  reg [PRODUCT_W-1:0] product_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s2 <= 1'b0;
      event_kind_s2 <= EV_WAKE;
      event_qpn_s2 <= {VDL_QPN_W{1'b0}};
      rate_s2 <= {VDL_RATE_W{1'b0}};
      span_s2 <= {TIME_W{1'b0}};
      tat_s2 <= {TIME_W{1'b0}};
      product_s2 <= {PRODUCT_W{1'b0}};
    end else begin
      event_valid_s2 <= event_valid_s1;
      event_kind_s2 <= event_kind_s1;
      event_qpn_s2 <= event_qpn_s1;
      rate_s2 <= rate_s1;
      span_s2 <= entry_span;
      tat_s2 <= entry_tat;
      product_s2 <= product_s1;
    end
  end

  // Bucket update
  // The product is in bytes x (cycles/64 B x 256), so a shift by 6 gives 1/256 cycles.
  // A step past the time range saturates, which only a rate near the register limit reaches.
  wire [TIME_W-1:0] step = |product_s2[PRODUCT_W-1:TIME_W+6] ? {TIME_W{1'b1}} :
      product_s2[6+:TIME_W];
  wire [TIME_W-1:0] ahead_old = tat_s2 - now_fine;
  wire tat_future = !ahead_old[TIME_W-1] && ahead_old != {TIME_W{1'b0}};
  wire [TIME_W-1:0] tat_base = tat_future ? tat_s2 : now_fine;
  wire [TIME_W-1:0] tat_new = tat_base + step;
  wire [TIME_W-1:0] ahead_new = tat_new - now_fine;
  // Table entries are not reset, so only QPs given a rate since reset are paced.
  reg [VDL_NUM_QP-1:0] paced_vec;
  wire paced = paced_vec[event_qpn_s2] && rate_s2 != {VDL_RATE_W{1'b0}};
  wire is_charge = event_valid_s2 && event_kind_s2 == EV_CHARGE;
  wire is_cfg = event_valid_s2 && event_kind_s2 == EV_CFG;
  wire is_wake = event_valid_s2 && event_kind_s2 == EV_WAKE;
  wire charge_late = !ahead_new[TIME_W-1] && ahead_new > span_s2;
  wire wake_late = tat_future && ahead_old > span_s2;
  wire hold = paced && (is_charge ? charge_late : is_wake && wake_late);
  /* verilator lint_off UNUSEDSIGNAL */  // the wheel works in whole cycles
  wire [TIME_W-1:0] due = (is_charge ? tat_new : tat_s2) - span_s2;
  /* verilator lint_on UNUSEDSIGNAL */


  always @(*) begin
    entry_wr_en   = is_cfg || (is_charge && paced);
    entry_wr_addr = event_qpn_s2;
    entry_wr_data = is_cfg ? {now_fine, step, rate_s2} : {tat_new, span_s2, rate_s2};
  end

  // Wheel slot for the due time
  // A slot at or behind now is walked at the end of the current slot, and a time beyond the
  // wheel's reach goes to its farthest slot and is checked again there.
  wire [VDL_TS_W-1:0] due_cycle = due[8+:VDL_TS_W];
  wire [VDL_TS_W-1:0] due_delta = due_cycle - tmr_now_ts;
  wire due_past = due_delta[VDL_TS_W-1];
  wire [VDL_TS_W-SLOT_SHIFT-1:0] delta_slots = due_delta[VDL_TS_W-1:SLOT_SHIFT];
  wire due_far = !due_past && delta_slots >= {{(VDL_TS_W - SLOT_SHIFT - SLOT_W) {1'b0}}, SLOT_REACH};
  wire [SLOT_W-1:0] target_slot = due_past ? now_slot :
      due_far ? now_slot + SLOT_REACH : due_cycle[SLOT_SHIFT+:SLOT_W];

  // Wheel lists
  reg [SLOTS-1:0] slot_busy;
  reg [VDL_QPN_W-1:0] slot_head[0:SLOTS-1];
  reg [VDL_QPN_W-1:0] slot_tail[0:SLOTS-1];
  reg [VDL_NUM_QP-1:0] on_wheel;
  reg [SLOT_W-1:0] walk_slot;
  wire insert = hold && (is_wake || !on_wheel[event_qpn_s2]);
  wire [VDL_QPN_W-1:0] link_rd_data;

  // Detach the oldest slot that has ended, unless an insert lands in it this cycle.
  wire slot_ended = walk_slot != now_slot;
  wire detach = slot_ended && !walk_valid && !(insert && target_slot == walk_slot);
  wire walk_step = walk_valid && wake_take;

  vdl_ram_1r1w #(
      .WIDTH (VDL_QPN_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_link (
      .clk    (clk),
      .wr_en  (insert && slot_busy[target_slot]),
      .wr_addr(slot_tail[target_slot]),
      .wr_data(event_qpn_s2),
      .rd_en  (walk_step),
      .rd_addr(walk_qpn),
      .rd_data(link_rd_data)
  );

  reg link_pending;

  integer slot_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= {SLOTS{1'b0}};
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        slot_head[slot_index] <= {VDL_QPN_W{1'b0}};
        slot_tail[slot_index] <= {VDL_QPN_W{1'b0}};
      end
      walk_slot <= {SLOT_W{1'b0}};
      walk_valid <= 1'b0;
      walk_qpn <= {VDL_QPN_W{1'b0}};
      walk_tail <= {VDL_QPN_W{1'b0}};
      link_pending <= 1'b0;
    end else begin
      if (detach) begin
        walk_slot <= walk_slot + 1'b1;
        slot_busy[walk_slot] <= 1'b0;
        if (slot_busy[walk_slot]) begin
          walk_valid <= 1'b1;
          walk_qpn   <= slot_head[walk_slot];
          walk_tail  <= slot_tail[walk_slot];
        end
      end
      if (insert) begin
        slot_busy[target_slot] <= 1'b1;
        slot_tail[target_slot] <= event_qpn_s2;
        if (!slot_busy[target_slot]) slot_head[target_slot] <= event_qpn_s2;
      end

      // The next node is read one cycle after its predecessor leaves.
      link_pending <= walk_step && walk_qpn != walk_tail;
      if (walk_step) walk_valid <= 1'b0;
      if (link_pending) begin
        walk_valid <= 1'b1;
        walk_qpn   <= link_rd_data;
      end
    end
  end

  // Pacer bits and releases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pacer_vec <= {VDL_NUM_QP{1'b1}};
      paced_vec <= {VDL_NUM_QP{1'b0}};
      on_wheel <= {VDL_NUM_QP{1'b0}};
      release_valid <= 1'b0;
      release_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      if (is_cfg) paced_vec[event_qpn_s2] <= rate_s2 != {VDL_RATE_W{1'b0}};
      if (is_wake) on_wheel[event_qpn_s2] <= 1'b0;
      if (insert) on_wheel[event_qpn_s2] <= 1'b1;
      if (is_cfg || (is_wake && !hold)) pacer_vec[event_qpn_s2] <= 1'b1;
      if (is_charge && hold) pacer_vec[event_qpn_s2] <= 1'b0;
      release_valid <= is_charge;
      release_qpn   <= event_qpn_s2;
    end
  end

endmodule
