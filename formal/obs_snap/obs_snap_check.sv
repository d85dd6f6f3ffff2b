// Snapshot handshake check across tck and clk, around vdl_obs_tap and vdl_obs_snap
module obs_snap_check (
    clk,
    tck,
    rst_n,
    trst_n,
    tms,
    tdi,
    snap_ready,
    done_delay,
    snap_value
);

  `include "vdl_params.vh"

  input logic clk;
  input logic tck;
  input logic rst_n;
  input logic trst_n;
  input logic tms;
  input logic tdi;
  input logic snap_ready;
  input logic [1:0] done_delay;
  input logic [7:0] snap_value;

  logic                  req;
  logic [ VDL_QPN_W-1:0] qpn;
  logic                  ack;
  logic                  held;
  logic                  core_ready;
  logic [VDL_SNAP_W-1:0] data;
  logic                  snap_valid;
  logic                  snap_done;
  logic [VDL_SNAP_W-1:0] snap_data;

  // Every snapshot bit takes the same path, so eight free bits tell one snapshot from another
  // and keep the model small.
  assign snap_data = VDL_SNAP_W'(snap_value);

  // Connected as in vdl_obs
  /* verilator lint_off PINCONNECTEMPTY */
  vdl_obs_tap u_tap (
      .tck      (tck),
      .trst_n   (trst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (),
      .tdo_en   (),
      .req      (req),
      .qpn      (qpn),
      .ack_core (ack),
      .held_core(held),
      .ready_core(core_ready),
      .data_core(data)
  );

  vdl_obs_snap u_snap (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_tck   (req),
      .qpn_tck   (qpn),
      .ack       (ack),
      .held      (held),
      .ready     (core_ready),
      .data      (data),
      .snap_valid(snap_valid),
      .snap_qpn  (),
      .snap_ready(snap_ready),
      .snap_done (snap_done),
      .snap_data (snap_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Context op
  // An accepted snapshot op finishes one to four cycles later, and a core reset drops it.
  logic       op_busy;
  logic [1:0] op_wait;

  assign snap_done = op_busy && op_wait == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_busy <= 1'b0;
      op_wait <= '0;
    end else if (snap_valid && snap_ready && !op_busy) begin
      op_busy <= 1'b1;
      op_wait <= done_delay;
    end else if (op_busy) begin
      if (op_wait == 0) op_busy <= 1'b0;
      else op_wait <= op_wait - 1'b1;
    end
  end

  // Acknowledged snapshot
  // The core side must hand over the data of the op it acknowledged, and keep it.
  logic                  core_acked;
  logic [VDL_SNAP_W-1:0] acked_data;
  logic                  req_seen;

  assign req_seen = u_snap.req;
  assign core_acked = u_snap.state == 2'd2 && snap_done && req_seen && !u_snap.dropped;

  always_ff @(posedge clk) begin
    if (core_acked) acked_data <= snap_data;
  end

  // TAP view of the finished snapshot
  logic tap_done;
  logic tap_held;

  assign tap_done = u_tap.done;
  assign tap_held = u_tap.held;

  // Data and handshake levels as the last clk edge left them
  logic [VDL_SNAP_W-1:0] data_before;
  logic                  ack_last;
  logic                  req_seen_last;

  always_ff @(posedge clk) data_before <= data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_last      <= 1'b0;
      req_seen_last <= 1'b0;
    end else begin
      ack_last      <= ack;
      req_seen_last <= req_seen;
    end
  end

`ifdef FORMAL
  logic       started;
  logic [5:0] last_step;
  logic [2:0] tck_steps;
  logic       tck_before;
  logic       clk_before;
  logic       rst_n_before;
  logic       req_step_before;
  logic       ack_step_before;
  logic       req_seen_step_before;

  step_history u_history (
      .now       ({req_seen, ack, req, rst_n, clk, tck}),
      .started   (started),
      .last      (last_step),
      .held_steps(tck_steps)
  );

  assign {req_seen_step_before, ack_step_before, req_step_before, rst_n_before, clk_before,
          tck_before} = last_step;

  // Clocks: clk toggles every step, so its period is two steps, and tck holds each level
  // for two to four steps. The core starts in reset. The TAP starts out of reset in any
  // controller state and instruction, with no snapshot open, so a request can start within
  // a few tck cycles instead of after a full instruction scan.
  always_comb begin
    if (!started) begin
      assume (!rst_n && trst_n);
      assume (!u_tap.req && !u_tap.pending && !u_tap.done);
      assume (u_tap.u_ack_sync.g_stage[0].value == 2'b00);
      assume (u_tap.u_ack_sync.g_stage[1].value == 2'b00);
    end else begin
      assume (clk != clk_before);
      if (tck != tck_before) assume (tck_steps >= 3'd2);
      else assume (tck_steps < 3'd4);
    end
  end

  // The core reset is released off the rising clk edge, as its synchronizer does.
  always_comb begin
    if (started && rst_n && !rst_n_before) assume (!(clk && !clk_before));
`ifdef OBS_CORE_RESET_AT_START
    if (started && rst_n_before) assume (rst_n);
`endif
  end

  // Four phases: the request rises only while the acknowledge is low, and the acknowledge
  // rises only for a request that the core has seen.
  always_comb begin
    if (started && req && !req_step_before) a_req_rise : assert (!ack);
    if (started && ack && !ack_step_before) a_ack_rise : assert (req_seen_step_before);
  end

  a_ack_falls :
  assert property (@(posedge clk) !rst_n || !(ack_last && !req_seen_last) || !ack);

  a_ack_ready :
  assert property (@(posedge clk) !rst_n || !ack || core_ready);

  a_capture_finished :
  assert property (@(posedge tck) !trst_n || !(tap_done && tap_held) || data == acked_data);

  a_data_stable :
  assert property (@(posedge clk) !rst_n || !(tap_done && tap_held) || data == data_before);
`endif

endmodule
