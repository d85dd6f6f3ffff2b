// IEEE 1149.1 TAP with IDCODE, BYPASS and the two snapshot instructions. An Update-DR of
// SNAP_QPN asks the core for a snapshot through a four-phase level handshake, and a Capture-DR
// of SNAP_DATA loads the held result if that snapshot finished. Everything here runs on tck,
// and tdo changes on its falling edge.
module vdl_obs_tap #(
    parameter [31:0] IDCODE = 32'h0564C001
) (
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    req,
    qpn,
    ack_core,
    held_core,
    ready_core,
    data_core
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output reg tdo;
  output reg tdo_en;

  // Snapshot handshake
  output reg req;
  output reg [VDL_QPN_W-1:0] qpn;
  input wire ack_core;
  input wire held_core;
  input wire ready_core;
  input wire [VDL_SNAP_W-1:0] data_core;

  // Instructions
  localparam IR_W = 4;
  localparam [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam [IR_W-1:0] IR_SNAP_QPN = 4'b1000;
  localparam [IR_W-1:0] IR_SNAP_DATA = 4'b1001;
  localparam [VDL_SNAP_W-1:0] NOT_READY = {{(VDL_SNAP_W - 32) {1'b0}}, 32'hFFFFFFFF};

  // Controller states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_RESET = 4'd0;
  localparam [STATE_W-1:0] ST_IDLE = 4'd1;
  localparam [STATE_W-1:0] ST_SELECT_DR = 4'd2;
  localparam [STATE_W-1:0] ST_CAPTURE_DR = 4'd3;
  localparam [STATE_W-1:0] ST_SHIFT_DR = 4'd4;
  localparam [STATE_W-1:0] ST_EXIT1_DR = 4'd5;
  localparam [STATE_W-1:0] ST_PAUSE_DR = 4'd6;
  localparam [STATE_W-1:0] ST_EXIT2_DR = 4'd7;
  localparam [STATE_W-1:0] ST_UPDATE_DR = 4'd8;
  localparam [STATE_W-1:0] ST_SELECT_IR = 4'd9;
  localparam [STATE_W-1:0] ST_CAPTURE_IR = 4'd10;
  localparam [STATE_W-1:0] ST_SHIFT_IR = 4'd11;
  localparam [STATE_W-1:0] ST_EXIT1_IR = 4'd12;
  localparam [STATE_W-1:0] ST_PAUSE_IR = 4'd13;
  localparam [STATE_W-1:0] ST_EXIT2_IR = 4'd14;
  localparam [STATE_W-1:0] ST_UPDATE_IR = 4'd15;

  reg [STATE_W-1:0] state;
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    case (state)
      ST_RESET: state_next = tms ? ST_RESET : ST_IDLE;
      ST_IDLE: state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR: state_next = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR: state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR: state_next = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR: state_next = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR: state_next = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR: state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR: state_next = tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR: state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR: state_next = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR: state_next = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR: state_next = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default: state_next = tms ? ST_SELECT_DR : ST_IDLE;
    endcase
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) state <= ST_RESET;
    else state <= state_next;
  end

  // Instruction register
  reg [IR_W-1:0] ir;
  reg [IR_W-1:0] ir_shift;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir <= IR_IDCODE;
      ir_shift <= {IR_W{1'b0}};
    end else begin
      case (state)
        ST_RESET: ir <= IR_IDCODE;
        ST_CAPTURE_IR: ir_shift <= 4'b0001;
        ST_SHIFT_IR: ir_shift <= {tdi, ir_shift[IR_W-1:1]};
        ST_UPDATE_IR: ir <= ir_shift;
        default: ;
      endcase
    end
  end

  // Handshake inputs from the core
  wire ack;
  wire held;

  vdl_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_ack_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    ({ack_core, held_core}),
      .q    ({ack, held})
  );

  wire ready;

  vdl_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ready_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (ready_core),
      .q    (ready)
  );

  // Snapshot request
  // A new request waits for the acknowledge of the last one to fall, so each phase of the
  // handshake is seen by the other side. The request stays low for many tck cycles after a TAP
  // reset, far longer than the core needs to see it fall. A core reset drops ready, and an
  // open request is then withdrawn and raised again once the core is back.
  // The withdrawn request stays low for four tck cycles before it may rise again. An acknowledge
  // that the core raised before it saw the fall is gone by then, as long as tck runs at no more
  // than half the core clock.
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WITHDRAW_WAIT = 3'd4;

  reg [WAIT_W-1:0] withdraw_wait;
  reg [VDL_QPN_W-1:0] qpn_reg;
  wire qpn_loaded = qpn == qpn_reg;
  reg pending;
  reg done;
  wire snap_update = state == ST_UPDATE_DR && ir == IR_SNAP_QPN;
  reg [VDL_QPN_W-1:0] qpn_shift;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      req <= 1'b0;
      qpn <= {VDL_QPN_W{1'b0}};
      qpn_reg <= {VDL_QPN_W{1'b0}};
      pending <= 1'b0;
      done <= 1'b0;
      withdraw_wait <= {WAIT_W{1'b0}};
    end else if (state == ST_RESET) begin
      req <= 1'b0;
      pending <= 1'b0;
      done <= 1'b0;
      withdraw_wait <= {WAIT_W{1'b0}};
    end else begin
      if (withdraw_wait != {WAIT_W{1'b0}}) withdraw_wait <= withdraw_wait - 1'b1;

      // The core samples qpn without a synchronizer. It follows qpn_reg only while no request
      // is open, and a request rises only once it matches, so the bus is settled a whole tck
      // cycle before the request.
      if (!req) qpn <= qpn_reg;

      if (pending && !req && !ack && ready && withdraw_wait == {WAIT_W{1'b0}} && qpn_loaded) begin
        req <= 1'b1;
        pending <= 1'b0;
        done <= 1'b0;
      end else if (req && ack) begin
        req  <= 1'b0;
        done <= 1'b1;
      end else if (req && !ready) begin
        req <= 1'b0;
        pending <= 1'b1;
        withdraw_wait <= WITHDRAW_WAIT;
      end

      if (snap_update) begin
        qpn_reg <= qpn_shift;
        pending <= 1'b1;
      end
    end
  end

  // Data registers
  // Every other instruction, BYPASS (1111) among them, selects the one-bit bypass register.
  reg [31:0] id_shift;
  reg bypass;
  reg [VDL_SNAP_W-1:0] snap_shift;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      id_shift <= 32'd0;
      bypass <= 1'b0;
      qpn_shift <= {VDL_QPN_W{1'b0}};
      snap_shift <= {VDL_SNAP_W{1'b0}};
    end else if (state == ST_CAPTURE_DR) begin
      case (ir)
        IR_IDCODE: id_shift <= IDCODE;
        IR_SNAP_QPN: qpn_shift <= qpn_reg;
        // The core holds the data from its acknowledge until the next request, which only this
        // side raises, so the capture needs no synchronizer.
        IR_SNAP_DATA: snap_shift <= done && held ? data_core : NOT_READY;
        default: bypass <= 1'b0;
      endcase
    end else if (state == ST_SHIFT_DR) begin
      case (ir)
        IR_IDCODE: id_shift <= {tdi, id_shift[31:1]};
        IR_SNAP_QPN: qpn_shift <= {tdi, qpn_shift[VDL_QPN_W-1:1]};
        IR_SNAP_DATA: snap_shift <= {tdi, snap_shift[VDL_SNAP_W-1:1]};
        default: bypass <= tdi;
      endcase
    end
  end

  // Output on the falling edge
  reg dr_out;

  always @(*) begin
    case (ir)
      IR_IDCODE: dr_out = id_shift[0];
      IR_SNAP_QPN: dr_out = qpn_shift[0];
      IR_SNAP_DATA: dr_out = snap_shift[0];
      default: dr_out = bypass;
    endcase
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_en <= 1'b0;
    end else begin
      tdo <= state == ST_SHIFT_IR ? ir_shift[0] : state == ST_SHIFT_DR ? dr_out : 1'b0;
      tdo_en <= state == ST_SHIFT_IR || state == ST_SHIFT_DR;
    end
  end

endmodule
