// Tick length and its reciprocal for the RTT conversion.
// We do not see the TICK register, so the length is taken as the cycle count between two tick
// pulses. Whenever it changes, a shift-subtract sequence of 27 cycles computes
// floor(2^26 / length), and the pair is replaced at once so a conversion never mixes the two.
module vdl_loss_tick (
    clk,
    rst_n,
    now_ts,
    tick,
    known,
    period,
    recip
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RECIP_W = 27;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] LAST_STEP = RECIP_W - 1;
  localparam [VDL_TS_W-1:0] PERIOD_MAX = {{(VDL_TS_W - VDL_TICK_W) {1'b0}}, {VDL_TICK_W{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire [VDL_TS_W-1:0] now_ts;
  input wire tick;
  output reg known;
  output reg [VDL_TICK_W-1:0] period;
  output reg [RECIP_W-1:0] recip;

  // Tick interval
  reg seen_tick;
  reg measured_valid;
  reg [VDL_TS_W-1:0] last_tick_ts;
  reg [VDL_TICK_W-1:0] measured;
  wire [VDL_TS_W-1:0] interval = now_ts - last_tick_ts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_tick <= 1'b0;
      measured_valid <= 1'b0;
      last_tick_ts <= {VDL_TS_W{1'b0}};
      measured <= {VDL_TICK_W{1'b0}};
    end else if (tick) begin
      seen_tick <= 1'b1;
      last_tick_ts <= now_ts;
      if (seen_tick) begin
        measured_valid <= 1'b1;
        measured <= interval > PERIOD_MAX ? {VDL_TICK_W{1'b1}} : interval[VDL_TICK_W-1:0];
      end
    end
  end

  // Reciprocal sequence
  reg busy;
  reg [STEP_W-1:0] step;
  reg [VDL_TICK_W-1:0] divisor;
  reg [VDL_TICK_W-1:0] remainder;
  reg [RECIP_W-2:0] quotient;
  wire [VDL_TICK_W:0] shifted = {remainder, step == {STEP_W{1'b0}}};
  wire subtract = shifted >= {1'b0, divisor};
  wire [RECIP_W-1:0] quotient_next = {quotient, subtract};
  wire start = !busy && measured_valid && (!known || measured != period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= {STEP_W{1'b0}};
      divisor <= {VDL_TICK_W{1'b0}};
      remainder <= {VDL_TICK_W{1'b0}};
      quotient <= {(RECIP_W - 1) {1'b0}};
      known <= 1'b0;
      period <= {VDL_TICK_W{1'b0}};
      recip <= {RECIP_W{1'b0}};
    end else if (start) begin
      busy <= 1'b1;
      step <= {STEP_W{1'b0}};
      divisor <= measured;
      remainder <= {VDL_TICK_W{1'b0}};
      quotient <= {(RECIP_W - 1) {1'b0}};
    end else if (busy) begin
      step <= step + 1'b1;
      remainder <= subtract ? shifted[VDL_TICK_W-1:0] - divisor : shifted[VDL_TICK_W-1:0];
      quotient <= quotient_next[RECIP_W-2:0];
      if (step == LAST_STEP) begin
        busy   <= 1'b0;
        known  <= 1'b1;
        period <= divisor;
        recip  <= quotient_next;
      end
    end
  end

endmodule
