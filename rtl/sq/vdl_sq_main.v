// Per-QP send queue state and the event loop that advances it.
// Every event for a QP (configuration, doorbell, fetched WQEs, finished translation, issued
// packet, freed message slot, end of a flush, error kick) makes one read-modify-write pass over
// the QP's state word. In the same pass we decide whether to fetch more WQEs and whether to
// prepare the next packet, and an errored QP that has nothing left in flight asks the
// completion side to flush. The QP is reported drained when a flush ends at its producer index.
module vdl_sq_main (
    clk,
    rst_n,
    sweep_active,
    sweep_qpn,
    cfg_valid,
    cfg_qpn,
    cfg_sq,
    cfg_basic,
    cfg_restart,
    cfg_log,
    cfg_mtu,
    issued_valid,
    issued_ready,
    issued_qpn,
    issued_ok,
    issued_last,
    issued_count,
    issued_stale,
    applied_valid,
    applied_qpn,
    prepared_valid,
    prepared_ready,
    prepared_qpn,
    prepared_ok,
    prepared_slot,
    prepared_past,
    prepared_stale,
    fetched_valid,
    fetched_ready,
    fetched_qpn,
    fetched_count,
    fetched_err,
    fetched_stale,
    credit_valid,
    credit_ready,
    credit_qpn,
    credit_index,
    flushed_valid,
    flushed_ready,
    flushed_qpn,
    flushed_index,
    db_valid,
    db_ready,
    db_qpn,
    db_pi,
    kick_set_valid,
    kick_set_qpn,
    error_vec,
    reset_vec,
    busy_vec,
    probe_qpn,
    probe_busy,
    fetch_room,
    prep_room,
    flush_room,
    fetch_valid,
    fetch_qpn,
    fetch_index,
    fetch_count,
    prep_valid,
    prep_qpn,
    prep_index,
    prep_offset,
    prep_mtu,
    prep_flush,
    prep_slot,
    prep_ahead,
    flush_valid,
    flush_qpn,
    flush_pi,
    offer_valid,
    offer_qpn,
    offer_slot,
    drained_valid,
    drained_qpn,
    setup_valid,
    setup_qpn
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam FETCH_COUNT_W = 3;

  // State word fields
  localparam ST_VALID = 0;
  localparam ST_LOG_LSB = 1;
  localparam ST_MTU_LSB = ST_LOG_LSB + VDL_RING_LOG_W;
  localparam ST_PI_LSB = ST_MTU_LSB + VDL_MTU_W;
  localparam ST_FETCH_LSB = ST_PI_LSB + IDX_W;
  localparam ST_FETCHED_LSB = ST_FETCH_LSB + IDX_W;
  localparam ST_SEG_LSB = ST_FETCHED_LSB + IDX_W;
  localparam ST_CMPL_LSB = ST_SEG_LSB + IDX_W;
  localparam ST_OFFSET_LSB = ST_CMPL_LSB + IDX_W;
  localparam ST_PREP_LSB = ST_OFFSET_LSB + VDL_LEN_W;
  localparam PREP_W = 3;
  localparam ST_AHEAD_LSB = ST_PREP_LSB + PREP_W;
  localparam ST_SLOT = ST_AHEAD_LSB + PREP_W;
  localparam ST_PAST = ST_SLOT + 1;
  localparam ST_W = ST_PAST + 1;

  // Preparation states
  localparam [PREP_W-1:0] PREP_IDLE = 3'd0;
  localparam [PREP_W-1:0] PREP_XLATE = 3'd1;
  localparam [PREP_W-1:0] PREP_READY = 3'd2;
  localparam [PREP_W-1:0] PREP_FAILED = 3'd3;
  localparam [PREP_W-1:0] PREP_FLUSH = 3'd4;

  // Events
  localparam EV_W = 4;
  localparam [EV_W-1:0] EV_CFG = 4'd0;
  localparam [EV_W-1:0] EV_ISSUED = 4'd1;
  localparam [EV_W-1:0] EV_PREPARED = 4'd2;
  localparam [EV_W-1:0] EV_FETCHED = 4'd3;
  localparam [EV_W-1:0] EV_CREDIT = 4'd4;
  localparam [EV_W-1:0] EV_DOORBELL = 4'd5;
  localparam [EV_W-1:0] EV_KICK = 4'd6;
  localparam [EV_W-1:0] EV_SWEEP = 4'd7;
  localparam [EV_W-1:0] EV_FLUSHED = 4'd8;

  localparam ARG_W = IDX_W;
  localparam ARG_MTU_LSB = 8;
  localparam [IDX_W:0] STORE_DEPTH = 4;
  localparam [IDX_W:0] MSG_SLOTS = 16;

  input wire clk;
  input wire rst_n;

  // Init sweep
  input wire sweep_active;
  input wire [VDL_QPN_W-1:0] sweep_qpn;

  // Configuration
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire cfg_sq;
  input wire cfg_basic;
  input wire cfg_restart;
  input wire [VDL_RING_LOG_W-1:0] cfg_log;
  input wire [VDL_MTU_W-1:0] cfg_mtu;

  // Issued packets
  input wire issued_valid;
  output wire issued_ready;
  input wire [VDL_QPN_W-1:0] issued_qpn;
  input wire issued_ok;
  input wire issued_last;
  input wire [VDL_COUNT_W-1:0] issued_count;
  input wire issued_stale;
  output wire applied_valid;
  output wire [VDL_QPN_W-1:0] applied_qpn;

  // Finished translations
  input wire prepared_valid;
  output wire prepared_ready;
  input wire [VDL_QPN_W-1:0] prepared_qpn;
  input wire prepared_ok;
  input wire prepared_slot;
  input wire prepared_past;
  input wire prepared_stale;

  // Fetched WQEs
  input wire fetched_valid;
  output wire fetched_ready;
  input wire [VDL_QPN_W-1:0] fetched_qpn;
  input wire [FETCH_COUNT_W-1:0] fetched_count;
  input wire fetched_err;
  input wire fetched_stale;

  // Freed message slots
  input wire credit_valid;
  output wire credit_ready;
  input wire [VDL_QPN_W-1:0] credit_qpn;
  input wire [IDX_W-1:0] credit_index;

  // Flush ends
  input wire flushed_valid;
  output wire flushed_ready;
  input wire [VDL_QPN_W-1:0] flushed_qpn;
  input wire [IDX_W-1:0] flushed_index;

  // Doorbells
  input wire db_valid;
  output wire db_ready;
  input wire [VDL_QPN_W-1:0] db_qpn;
  input wire [IDX_W-1:0] db_pi;

  // Error kicks, and kicks of QPs leaving RESET
  input wire kick_set_valid;
  input wire [VDL_QPN_W-1:0] kick_set_qpn;
  input wire [VDL_NUM_QP-1:0] error_vec;
  input wire [VDL_NUM_QP-1:0] reset_vec;
  input wire [VDL_NUM_QP-1:0] busy_vec;

  // Packets of the QP in the pass before this one still on their way to the wire
  output wire [VDL_QPN_W-1:0] probe_qpn;
  input wire probe_busy;

  // Room in the output queues
  input wire fetch_room;
  input wire prep_room;
  input wire flush_room;

  // Fetch requests
  output reg fetch_valid;
  output reg [VDL_QPN_W-1:0] fetch_qpn;
  output reg [IDX_W-1:0] fetch_index;
  output reg [FETCH_COUNT_W-1:0] fetch_count;

  // Preparation requests
  output reg prep_valid;
  output reg [VDL_QPN_W-1:0] prep_qpn;
  output reg [IDX_W-1:0] prep_index;
  output reg [VDL_LEN_W-1:0] prep_offset;
  output reg [VDL_MTU_W-1:0] prep_mtu;
  output reg prep_flush;
  output reg prep_slot;
  output reg prep_ahead;

  // Flush requests
  output reg flush_valid;
  output reg [VDL_QPN_W-1:0] flush_qpn;
  output reg [IDX_W-1:0] flush_pi;

  // Packets ready to offer
  output reg offer_valid;
  output reg [VDL_QPN_W-1:0] offer_qpn;
  output reg offer_slot;

  // Drain reports
  output reg drained_valid;
  output reg [VDL_QPN_W-1:0] drained_qpn;

  // SQ set-ups and restarts, which make the QP's fetches and preparations in flight stale
  output wire setup_valid;
  output wire [VDL_QPN_W-1:0] setup_qpn;

  // Kick vector
  // The next kick is picked one cycle ahead, round robin from the QP after the current pick,
  // so the search stays off the path from the pick to the state RAM. The current pick is
  // masked out of that search, so a pick that was taken never comes back stale.
  reg [VDL_NUM_QP-1:0] kick_vec;
  reg kick_found;
  reg [VDL_QPN_W-1:0] kick_qpn;
  reg [VDL_NUM_QP-1:0] kick_mask;
  wire next_kick_found;
  wire [VDL_QPN_W-1:0] next_kick_qpn;

  always @(*) begin
    kick_mask = {VDL_NUM_QP{1'b0}};
    kick_mask[kick_qpn] = kick_found;
  end

  vdl_find_next #(
      .N    (VDL_NUM_QP),
      .IDX_W(VDL_QPN_W)
  ) u_kick_find (
      .vec  (kick_vec & ~kick_mask),
      .start(kick_qpn + 1'b1),
      .found(next_kick_found),
      .index(next_kick_qpn)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_found <= 1'b0;
      kick_qpn   <= {VDL_QPN_W{1'b0}};
    end else begin
      kick_found <= next_kick_found;
      if (next_kick_found) kick_qpn <= next_kick_qpn;
    end
  end

  // Event selection
  reg event_valid_s0;
  reg [EV_W-1:0] event_kind_s0;
  reg [VDL_QPN_W-1:0] event_qpn_s0;
  reg [ARG_W-1:0] event_arg_s0;
  reg [3:0] event_flags_s0;
  wire take_issued;
  wire take_prepared;
  wire take_fetched;
  wire take_credit;
  wire take_flushed;
  wire take_db;
  wire take_kick;
  wire work_open;
  wire retry;

  // No event is taken while an SQ set-up is on its way through the pass, so every fetch and
  // preparation result taken after it is also seen by the stale marks it sets.
  reg setup_s1;
  reg setup_s2;

  assign work_open = !sweep_active && !cfg_valid && !setup_s1 && !setup_s2;
  assign take_issued = work_open && issued_valid;
  assign take_prepared = work_open && !issued_valid && prepared_valid;
  assign take_fetched = work_open && !issued_valid && !prepared_valid && fetched_valid;
  assign take_credit = work_open && !issued_valid && !prepared_valid && !fetched_valid &&
      credit_valid;
  assign take_flushed = work_open && !issued_valid && !prepared_valid && !fetched_valid &&
      !credit_valid && flushed_valid;
  assign take_db = work_open && !issued_valid && !prepared_valid && !fetched_valid &&
      !credit_valid && !flushed_valid && db_valid;
  assign take_kick = work_open && !issued_valid && !prepared_valid && !fetched_valid &&
      !credit_valid && !flushed_valid && !db_valid && kick_found && fetch_room && prep_room &&
      flush_room;

  assign issued_ready = take_issued;
  assign prepared_ready = take_prepared;
  assign fetched_ready = take_fetched;
  assign credit_ready = take_credit;
  assign flushed_ready = take_flushed;
  assign db_ready = take_db;

  always @(*) begin
    event_valid_s0 = 1'b1;
    event_kind_s0  = EV_KICK;
    event_qpn_s0   = kick_qpn;
    event_arg_s0   = {ARG_W{1'b0}};
    event_flags_s0 = 4'b0000;
    if (sweep_active) begin
      event_kind_s0 = EV_SWEEP;
      event_qpn_s0  = sweep_qpn;
    end else if (cfg_valid) begin
      event_kind_s0 = EV_CFG;
      event_qpn_s0 = cfg_qpn;
      event_arg_s0[VDL_RING_LOG_W-1:0] = cfg_log;
      event_arg_s0[ARG_MTU_LSB+:VDL_MTU_W] = cfg_mtu;
      event_flags_s0 = {1'b0, cfg_restart, cfg_basic, cfg_sq};
    end else if (take_issued) begin
      event_kind_s0 = EV_ISSUED;
      event_qpn_s0 = issued_qpn;
      event_arg_s0[VDL_COUNT_W-1:0] = issued_count;
      event_flags_s0 = {1'b0, issued_stale, issued_last, issued_ok};
    end else if (take_prepared) begin
      event_kind_s0  = EV_PREPARED;
      event_qpn_s0   = prepared_qpn;
      event_flags_s0 = {prepared_stale, prepared_past, prepared_slot, prepared_ok};
    end else if (take_fetched) begin
      event_kind_s0 = EV_FETCHED;
      event_qpn_s0 = fetched_qpn;
      event_arg_s0[FETCH_COUNT_W-1:0] = fetched_count;
      event_flags_s0 = {2'b00, fetched_stale, fetched_err};
    end else if (take_credit) begin
      event_kind_s0 = EV_CREDIT;
      event_qpn_s0 = credit_qpn;
      event_arg_s0[IDX_W-1:0] = credit_index;
    end else if (take_flushed) begin
      event_kind_s0 = EV_FLUSHED;
      event_qpn_s0 = flushed_qpn;
      event_arg_s0[IDX_W-1:0] = flushed_index;
    end else if (take_db) begin
      event_kind_s0 = EV_DOORBELL;
      event_qpn_s0 = db_qpn;
      event_arg_s0[IDX_W-1:0] = db_pi;
    end else begin
      event_valid_s0 = take_kick;
    end
  end

  // State RAM
  wire [ST_W-1:0] state_rd_data;
  reg state_wr_en;
  reg [VDL_QPN_W-1:0] state_wr_addr;
  reg [ST_W-1:0] state_wr_data;

  vdl_ram_1r1w #(
      .WIDTH (ST_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_state (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data),
      .rd_en  (event_valid_s0),
      .rd_addr(event_qpn_s0),
      .rd_data(state_rd_data)
  );

  // Pipeline registers
  reg event_valid_s1;
  reg [EV_W-1:0] event_kind_s1;
  reg [VDL_QPN_W-1:0] event_qpn_s1;
  reg [ARG_W-1:0] event_arg_s1;
  reg [3:0] event_flags_s1;
  reg event_valid_s2;
  reg [EV_W-1:0] event_kind_s2;
  reg [VDL_QPN_W-1:0] event_qpn_s2;
  reg [ARG_W-1:0] event_arg_s2;
  reg [3:0] event_flags_s2;
  reg [ST_W-1:0] state_s2;
  reg written_valid_s3;
  reg [VDL_QPN_W-1:0] written_qpn_s3;
  reg [ST_W-1:0] written_state_s3;
  reg [ST_W-1:0] next_state_s2;
  reg [ST_W-1:0] state_fwd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= 1'b0;
      event_kind_s1 <= EV_KICK;
      event_qpn_s1 <= {VDL_QPN_W{1'b0}};
      event_arg_s1 <= {ARG_W{1'b0}};
      event_flags_s1 <= 4'b0000;
      event_valid_s2 <= 1'b0;
      event_kind_s2 <= EV_KICK;
      event_qpn_s2 <= {VDL_QPN_W{1'b0}};
      event_arg_s2 <= {ARG_W{1'b0}};
      event_flags_s2 <= 4'b0000;
      state_s2 <= {ST_W{1'b0}};
      written_valid_s3 <= 1'b0;
      written_qpn_s3 <= {VDL_QPN_W{1'b0}};
      written_state_s3 <= {ST_W{1'b0}};
    end else begin
      event_valid_s1 <= event_valid_s0;
      event_kind_s1 <= event_kind_s0;
      event_qpn_s1 <= event_qpn_s0;
      event_arg_s1 <= event_arg_s0;
      event_flags_s1 <= event_flags_s0;
      event_valid_s2 <= event_valid_s1;
      event_kind_s2 <= event_kind_s1;
      event_qpn_s2 <= event_qpn_s1;
      event_arg_s2 <= event_arg_s1;
      event_flags_s2 <= event_flags_s1;
      state_s2 <= state_fwd_s1;
      written_valid_s3 <= state_wr_en;
      written_qpn_s3 <= state_wr_addr;
      written_state_s3 <= state_wr_data;
    end
  end

  // Set-up passes, kept in their own flops for the wide compares they drive
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_s1 <= 1'b0;
      setup_s2 <= 1'b0;
    end else begin
      setup_s1 <= !sweep_active && cfg_valid && (cfg_sq || cfg_restart);
      setup_s2 <= setup_s1;
    end
  end

  assign setup_valid = setup_s2;
  assign setup_qpn = event_qpn_s2;

  // Forwarding
  // The RAM returns the old word when it is written in the cycle it is read, so a pass reading
  // the QP that the previous pass wrote takes the written copy instead.
  always @(*) begin
    if (event_valid_s2 && event_qpn_s2 == event_qpn_s1) state_fwd_s1 = next_state_s2;
    else if (written_valid_s3 && written_qpn_s3 == event_qpn_s1) state_fwd_s1 = written_state_s3;
    else state_fwd_s1 = state_rd_data;
  end

  assign probe_qpn = event_qpn_s1;

  // Issued event applied, which ends the QP's hold in the issue stage
  assign applied_valid = event_valid_s2 && event_kind_s2 == EV_ISSUED;
  assign applied_qpn = event_qpn_s2;

  // Fields of the pass
  wire entry_valid = state_s2[ST_VALID];
  wire [VDL_RING_LOG_W-1:0] entry_log = state_s2[ST_LOG_LSB+:VDL_RING_LOG_W];
  wire [VDL_MTU_W-1:0] entry_mtu = state_s2[ST_MTU_LSB+:VDL_MTU_W];
  wire [IDX_W-1:0] entry_pi = state_s2[ST_PI_LSB+:IDX_W];
  wire [IDX_W-1:0] entry_fetch = state_s2[ST_FETCH_LSB+:IDX_W];
  wire [IDX_W-1:0] entry_fetched = state_s2[ST_FETCHED_LSB+:IDX_W];
  wire [IDX_W-1:0] entry_seg = state_s2[ST_SEG_LSB+:IDX_W];
  wire [IDX_W-1:0] entry_cmpl = state_s2[ST_CMPL_LSB+:IDX_W];
  wire [VDL_LEN_W-1:0] entry_offset = state_s2[ST_OFFSET_LSB+:VDL_LEN_W];
  wire [PREP_W-1:0] entry_prep = state_s2[ST_PREP_LSB+:PREP_W];
  wire [PREP_W-1:0] entry_ahead = state_s2[ST_AHEAD_LSB+:PREP_W];
  wire entry_slot = state_s2[ST_SLOT];
  wire entry_past = state_s2[ST_PAST];
  wire prepared_head = event_flags_s2[1] == entry_slot;

  // A READ request that is not the last one covers as many packets as it asked responses for.
  wire [3:0] mtu_shift = 4'd8 + {1'b0, entry_mtu};
  wire [VDL_LEN_W-1:0] advance = {{(VDL_LEN_W - VDL_COUNT_W) {1'b0}}, event_arg_s2[VDL_COUNT_W-1:0]} <<
      mtu_shift;

  // Apply the event
  reg new_valid;
  reg [VDL_RING_LOG_W-1:0] new_log;
  reg [VDL_MTU_W-1:0] new_mtu;
  reg [IDX_W-1:0] new_pi;
  reg [IDX_W-1:0] new_fetched;
  reg [IDX_W-1:0] new_seg;
  reg [IDX_W-1:0] new_cmpl;
  reg [VDL_LEN_W-1:0] new_offset;
  reg [PREP_W-1:0] new_prep;
  reg [PREP_W-1:0] new_ahead;
  reg new_slot;
  reg new_past;
  reg base_fetch_reset;

  always @(*) begin
    new_valid = entry_valid;
    new_log = entry_log;
    new_mtu = entry_mtu;
    new_pi = entry_pi;
    new_fetched = entry_fetched;
    new_seg = entry_seg;
    new_cmpl = entry_cmpl;
    new_offset = entry_offset;
    new_prep = entry_prep;
    new_ahead = entry_ahead;
    new_slot = entry_slot;
    new_past = entry_past;
    base_fetch_reset = 1'b0;
    case (event_kind_s2)
      EV_SWEEP: begin
        new_valid = 1'b0;
        base_fetch_reset = 1'b1;
        new_log = {VDL_RING_LOG_W{1'b0}};
        new_mtu = VDL_MTU_256;
      end
      EV_CFG: begin
        if (event_flags_s2[0]) begin
          new_valid = 1'b1;
          new_log = event_arg_s2[VDL_RING_LOG_W-1:0];
          base_fetch_reset = 1'b1;
        end
        if (event_flags_s2[1]) new_mtu = event_arg_s2[ARG_MTU_LSB+:VDL_MTU_W];
        // A move to RESET restarts the ring at index zero and keeps its base and size.
        if (event_flags_s2[2]) base_fetch_reset = 1'b1;
      end
      EV_ISSUED: begin
        // A stale row was not sent, so the same packet is prepared again.
        if (event_flags_s2[2] && entry_prep == PREP_READY) new_prep = PREP_IDLE;
        // The row prepared ahead, if any, becomes the head.
        if (event_flags_s2[0]) begin
          new_prep  = entry_ahead;
          new_ahead = PREP_IDLE;
          new_slot  = !entry_slot;
          new_past  = 1'b0;
          if (event_flags_s2[1]) begin
            new_seg = entry_seg + 1'b1;
            new_offset = {VDL_LEN_W{1'b0}};
          end else begin
            new_offset = entry_offset + advance;
          end
        end
      end
      EV_PREPARED: begin
        // A packet asked for ahead whose head has left since comes back as the head. If it
        // was past the end, the head is prepared again from the new position. A result of the
        // ring before an SQ set-up changes nothing.
        if (!event_flags_s2[3]) begin
          if (prepared_head) begin
            if (entry_prep == PREP_XLATE)
              new_prep = event_flags_s2[2] ? PREP_IDLE : event_flags_s2[0] ? PREP_READY : PREP_FAILED;
            if (entry_prep == PREP_FLUSH) begin
              new_prep = PREP_IDLE;
              new_seg = entry_seg + 1'b1;
              new_offset = {VDL_LEN_W{1'b0}};
            end
          end else if (entry_ahead == PREP_XLATE) begin
            // A packet ahead of a READ request or past the end of the message is not made.
            new_ahead = event_flags_s2[2] ? PREP_IDLE : event_flags_s2[0] ? PREP_READY : PREP_FAILED;
            new_past = event_flags_s2[2];
          end
        end
      end
      // Likewise a fetch of the old ring
      EV_FETCHED: begin
        if (!event_flags_s2[1]) begin
          new_fetched = entry_fetched + {{(IDX_W - FETCH_COUNT_W) {1'b0}}, event_arg_s2[FETCH_COUNT_W-1:0]};
          if (event_flags_s2[0]) new_prep = PREP_FAILED;
        end
      end
      EV_CREDIT: new_cmpl = event_arg_s2[IDX_W-1:0];
      EV_DOORBELL: if (entry_valid) new_pi = event_arg_s2[IDX_W-1:0];
      default: ;
    endcase
    if (base_fetch_reset) begin
      new_pi = {IDX_W{1'b0}};
      new_fetched = {IDX_W{1'b0}};
      new_seg = {IDX_W{1'b0}};
      new_cmpl = {IDX_W{1'b0}};
      new_offset = {VDL_LEN_W{1'b0}};
      new_prep = PREP_IDLE;
      new_ahead = PREP_IDLE;
      new_slot = 1'b0;
      new_past = 1'b0;
    end
  end

  // Fetch decision
  // The count is the smallest of the posted WQEs, the free store entries and the entries left
  // before the ring end, because one read never wraps the ring.
  wire [IDX_W-1:0] fetch_base = base_fetch_reset ? {IDX_W{1'b0}} : entry_fetch;
  wire [IDX_W-1:0] posted = new_pi - fetch_base;
  wire [IDX_W-1:0] held = fetch_base - new_seg;
  wire [IDX_W:0] ring_size = {{IDX_W{1'b0}}, 1'b1} << new_log;
  wire [IDX_W:0] ring_mask = ring_size - 1'b1;
  wire [IDX_W:0] ring_left = ring_size - ({1'b0, fetch_base} & ring_mask);
  wire [IDX_W:0] store_free = STORE_DEPTH - {1'b0, held};
  wire error_now = error_vec[event_qpn_s2];
  // A QP in RESET fetches and prepares nothing. The context drops every report of a QP in
  // RESET, so a failure found then would leave the WQE failed with the QP never in ERROR.
  wire reset_now = reset_vec[event_qpn_s2];
  reg [FETCH_COUNT_W-1:0] fetch_amount;
  wire fetch_go;

  always @(*) begin
    fetch_amount = 3'd4;
    if (store_free < {{(IDX_W - 2) {1'b0}}, 3'd4}) fetch_amount = store_free[FETCH_COUNT_W-1:0];
    if ({1'b0, posted} < {{(IDX_W - 2) {1'b0}}, fetch_amount})
      fetch_amount = posted[FETCH_COUNT_W-1:0];
    if (ring_left < {{(IDX_W - 2) {1'b0}}, fetch_amount})
      fetch_amount = ring_left[FETCH_COUNT_W-1:0];
  end

  // An errored QP keeps fetching, because its flush completions carry the opcode and length of
  // every WQE, including those never read before the error.
  wire fetch_want = event_valid_s2 && new_valid && !reset_now &&
      (error_now || new_prep != PREP_FAILED) && posted != {IDX_W{1'b0}} &&
      held < STORE_DEPTH[IDX_W-1:0];

  assign fetch_go = fetch_want && fetch_room;

  // Preparation decision
  wire [IDX_W-1:0] open_messages = new_seg - new_cmpl;
  wire message_slot = new_offset != {VDL_LEN_W{1'b0}} || open_messages < MSG_SLOTS[IDX_W-1:0];
  wire prep_want = event_valid_s2 && new_valid && !error_now && !reset_now &&
      new_prep == PREP_IDLE && new_seg != new_fetched && message_slot;
  wire prep_go = prep_want && prep_room;

  // Preparation ahead
  // The packet after the head is prepared while the head waits for its grant and op, at the
  // next MTU of the same message, so a QP's packet rate is not bound by a whole preparation
  // per packet. Preparation finds out whether that packet exists and reports it as past the end
  // otherwise. Head and ahead requests share the output, so a pass that sends the head request
  // kicks the QP to send the ahead request in a later pass.
  wire [VDL_LEN_W-1:0] mtu_bytes = {{(VDL_LEN_W - 1) {1'b0}}, 1'b1} << mtu_shift;
  wire ahead_open = event_valid_s2 && new_valid && !error_now && !reset_now &&
      new_ahead == PREP_IDLE && !new_past;
  // The WQE is checked too, because the head in translation may still be an earlier request
  // for the message before, which will come back past the end.
  wire ahead_want = ahead_open && (new_prep == PREP_XLATE || new_prep == PREP_READY) &&
      new_seg != new_fetched && !prep_go;
  wire ahead_go = ahead_want && prep_room;
  wire ahead_later = ahead_open && prep_go;

  // Flush walk
  // In ERROR each WQE that never sent a packet is passed through the preparation queue once,
  // which copies its opcode and length into the message table for its flush completion. A WQE
  // that has sent packets already has its entry there and is only stepped over.
  wire walk_open = event_valid_s2 && new_valid && error_now && !busy_vec[event_qpn_s2] &&
      new_prep != PREP_XLATE && new_prep != PREP_FLUSH && new_ahead != PREP_XLATE &&
      new_seg != new_fetched;
  wire walk_skip = walk_open && new_offset != {VDL_LEN_W{1'b0}};
  wire walk_want = walk_open && new_offset == {VDL_LEN_W{1'b0}} &&
      open_messages < MSG_SLOTS[IDX_W-1:0];
  wire walk_go = walk_want && prep_room;

  // Flush once nothing is in flight. A QP without a configured SQ flushes too, so that it
  // still reports drained. Granted packets must also have read their payload and left, and
  // since their leaving sends no event here, a QP that waits only for them keeps kicking itself.
  wire idle = fetch_base == new_fetched && new_prep != PREP_XLATE && new_ahead != PREP_XLATE &&
      !busy_vec[event_qpn_s2];
  wire quiet = idle && !probe_busy;
  wire pipe_wait = event_valid_s2 && error_now && idle && probe_busy;
  wire flush_want = event_valid_s2 && event_kind_s2 != EV_FLUSHED && error_now && quiet;
  wire flush_go = flush_want && flush_room;

  // Drained once a flush has ended at the producer index. A flush that ended short of it met a
  // later doorbell, whose own flush request is already on its way. The reported flags fall with
  // the error flags, so each stay in ERROR is reported once.
  reg [VDL_NUM_QP-1:0] reported_vec;
  wire drained_now = event_valid_s2 && event_kind_s2 == EV_FLUSHED && error_now &&
      event_arg_s2[IDX_W-1:0] == entry_pi && !reported_vec[event_qpn_s2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_vec <= {VDL_NUM_QP{1'b0}};
    end else begin
      reported_vec <= reported_vec & error_vec;
      if (drained_now) reported_vec[event_qpn_s2] <= 1'b1;
    end
  end

  // A full output queue must not stall the loop, because the events that drain it pass
  // through here. The QP is kicked instead and tries again once there is room.
  assign retry = fetch_want && !fetch_room || prep_want && !prep_room || flush_want && !flush_room ||
      walk_want && !prep_room || walk_skip || ahead_want && !prep_room || ahead_later || pipe_wait;

  // An errored QP flushes only once its grants and retransmission steps have ended. Their ends
  // send no event into this loop, so the fall of the QP's busy bit kicks it instead.
  reg  [VDL_NUM_QP-1:0] busy_seen;
  wire [VDL_NUM_QP-1:0] released = busy_seen & ~busy_vec & error_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seen <= {VDL_NUM_QP{1'b0}};
    end else begin
      busy_seen <= busy_vec;
    end
  end

  // Kicks taken and retried
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_vec <= {VDL_NUM_QP{1'b0}};
    end else begin
      kick_vec <= kick_vec | released;
      if (take_kick) kick_vec[kick_qpn] <= 1'b0;
      if (retry) kick_vec[event_qpn_s2] <= 1'b1;
      if (kick_set_valid) kick_vec[kick_set_qpn] <= 1'b1;
    end
  end

  always @(*) begin
    next_state_s2 = {ST_W{1'b0}};
    next_state_s2[ST_VALID] = new_valid;
    next_state_s2[ST_LOG_LSB+:VDL_RING_LOG_W] = new_log;
    next_state_s2[ST_MTU_LSB+:VDL_MTU_W] = new_mtu;
    next_state_s2[ST_PI_LSB+:IDX_W] = new_pi;
    next_state_s2[ST_FETCH_LSB+:IDX_W] = fetch_go ?
        fetch_base + {{(IDX_W - FETCH_COUNT_W) {1'b0}}, fetch_amount} : fetch_base;
    next_state_s2[ST_FETCHED_LSB+:IDX_W] = new_fetched;
    next_state_s2[ST_SEG_LSB+:IDX_W] = walk_skip ? new_seg + 1'b1 : new_seg;
    next_state_s2[ST_CMPL_LSB+:IDX_W] = new_cmpl;
    next_state_s2[ST_OFFSET_LSB+:VDL_LEN_W] = walk_skip ? {VDL_LEN_W{1'b0}} : new_offset;
    next_state_s2[ST_PREP_LSB+:PREP_W] = prep_go ? PREP_XLATE : walk_go ? PREP_FLUSH : new_prep;
    // In ERROR a row prepared ahead is given up, because the flush walk starts at the head.
    next_state_s2[ST_AHEAD_LSB+:PREP_W] = ahead_go ? PREP_XLATE :
        error_now && new_ahead != PREP_XLATE ? PREP_IDLE : new_ahead;
    next_state_s2[ST_SLOT] = new_slot;
    next_state_s2[ST_PAST] = new_past;
  end

  always @(*) begin
    state_wr_en   = event_valid_s2;
    state_wr_addr = event_qpn_s2;
    state_wr_data = next_state_s2;
  end

  // Outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_qpn <= {VDL_QPN_W{1'b0}};
      fetch_index <= {IDX_W{1'b0}};
      fetch_count <= {FETCH_COUNT_W{1'b0}};
      prep_valid <= 1'b0;
      prep_qpn <= {VDL_QPN_W{1'b0}};
      prep_index <= {IDX_W{1'b0}};
      prep_offset <= {VDL_LEN_W{1'b0}};
      prep_mtu <= {VDL_MTU_W{1'b0}};
      prep_flush <= 1'b0;
      prep_slot <= 1'b0;
      prep_ahead <= 1'b0;
      flush_valid <= 1'b0;
      flush_qpn <= {VDL_QPN_W{1'b0}};
      flush_pi <= {IDX_W{1'b0}};
      offer_valid <= 1'b0;
      offer_qpn <= {VDL_QPN_W{1'b0}};
      offer_slot <= 1'b0;
      drained_valid <= 1'b0;
      drained_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      fetch_valid <= fetch_go;
      fetch_qpn <= event_qpn_s2;
      fetch_index <= fetch_base;
      fetch_count <= fetch_amount;
      prep_valid <= prep_go || walk_go || ahead_go;
      prep_qpn <= event_qpn_s2;
      prep_index <= new_seg;
      prep_offset <= ahead_go ? new_offset + mtu_bytes : new_offset;
      prep_mtu <= new_mtu;
      prep_flush <= walk_go;
      prep_slot <= ahead_go ? !new_slot : new_slot;
      prep_ahead <= ahead_go;
      flush_valid <= flush_go;
      flush_qpn <= event_qpn_s2;
      flush_pi <= new_pi;
      offer_valid <= event_valid_s2 && event_kind_s2 == EV_PREPARED && event_flags_s2[0] &&
          !event_flags_s2[2] && !event_flags_s2[3] && (prepared_head ? entry_prep == PREP_XLATE : entry_ahead == PREP_XLATE);
      offer_qpn <= event_qpn_s2;
      offer_slot <= event_flags_s2[1];
      drained_valid <= drained_now;
      drained_qpn <= event_qpn_s2;
    end
  end

endmodule
