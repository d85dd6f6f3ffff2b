// RTT estimate and timer commands from the results of ACK, NAK and READ response ops.
// Every result passes the same fixed pipeline, so the commands for one QP leave in result order.
// A sample (now - echo timestamp) is turned into whole ticks by multiplying with the tick
// reciprocal and correcting by one, then SRTT and RTTVAR are updated in the per-QP table in
// the RFC 6298 integer form (8 SRTT and 4 RTTVAR kept, gains 1/8 and 1/4 as shifts).
module vdl_loss_rtt (
    clk,
    rst_n,
    now_ts,
    tick_known,
    tick_period,
    tick_recip,
    cfg_rto_min,
    cfg_rto_max,
    cfg_rto_init,
    clear_valid,
    clear_qpn,
    rsp_valid,
    rsp_qpn,
    rsp_res,
    rsp_echo_ts,
    tmr_valid,
    tmr_qpn,
    tmr_cmd,
    tmr_ticks
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RECIP_W = 27;
  localparam CYCLES_W = 26;
  localparam RECIP_LOW_W = 14;
  localparam RECIP_HIGH_W = RECIP_W - RECIP_LOW_W;
  localparam CHECK_W = 18;
  localparam SRTT_W = VDL_TICK_W + 3;
  localparam RTTVAR_W = VDL_TICK_W + 2;
  localparam ENTRY_W = SRTT_W + RTTVAR_W;
  localparam [VDL_TS_W-1:0] CYCLES_MAX = {{(VDL_TS_W - CYCLES_W) {1'b0}}, {CYCLES_W{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire [VDL_TS_W-1:0] now_ts;
  input wire tick_known;
  input wire [VDL_TICK_W-1:0] tick_period;
  input wire [RECIP_W-1:0] tick_recip;
  input wire [VDL_TICK_W-1:0] cfg_rto_min;
  input wire [VDL_TICK_W-1:0] cfg_rto_max;
  input wire [VDL_TICK_W-1:0] cfg_rto_init;
  input wire clear_valid;
  input wire [VDL_QPN_W-1:0] clear_qpn;
  input wire rsp_valid;
  input wire [VDL_QPN_W-1:0] rsp_qpn;
  /* verilator lint_off UNUSEDSIGNAL */  // only the flags and the RNR delay are used here
  input wire [VDL_CTX_RES_W-1:0] rsp_res;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_TS_W-1:0] rsp_echo_ts;
  output reg tmr_valid;
  output reg [VDL_QPN_W-1:0] tmr_qpn;
  output reg [VDL_TMR_CMD_W-1:0] tmr_cmd;
  output reg [VDL_TICK_W-1:0] tmr_ticks;

  // Result decode
  wire to_error = rsp_res[VDL_R_ACK_TO_ERROR];
  wire rnr = rsp_res[VDL_R_ACK_RNR] && !to_error;
  wire progress = rsp_res[VDL_R_ACK_PROGRESS] && !to_error;
  wire [VDL_TS_W-1:0] rtt_cycles = now_ts - rsp_echo_ts;

  reg [6:1] valid_s;
  reg [VDL_QPN_W-1:0] qpn_s[1:6];
  reg has_cmd_s[1:6];
  reg [VDL_TMR_CMD_W-1:0] cmd_s[1:6];
  reg [VDL_TICK_W-1:0] rnr_delay_s[1:6];
  reg sample_s[1:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= 6'd0;
    end else begin
      valid_s <= {valid_s[5:1], rsp_valid};
    end
  end

  integer stage;
  always @(posedge clk) begin
    qpn_s[1] <= rsp_qpn;
    has_cmd_s[1] <= rnr || progress;
    cmd_s[1] <= rnr ? VDL_TMR_RNR : rsp_res[VDL_R_ACK_ALL_ACKED] ? VDL_TMR_CANCEL : VDL_TMR_RESTART;
    rnr_delay_s[1] <= rsp_res[VDL_R_ACK_RNR_DELAY_LSB+:VDL_TICK_W];
    sample_s[1] <= rsp_res[VDL_R_ACK_RTT_VALID] && !to_error && tick_known;
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      qpn_s[stage] <= qpn_s[stage-1];
      has_cmd_s[stage] <= has_cmd_s[stage-1];
      cmd_s[stage] <= cmd_s[stage-1];
      rnr_delay_s[stage] <= rnr_delay_s[stage-1];
    end
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      sample_s[stage] <= sample_s[stage-1];
    end
  end

  // Cycles to ticks
  // The quotient from the truncated reciprocal is exact or one short, and the remainder check
  // finds which. Samples of 2^26 cycles and more are taken as 2^26 - 1.
  reg [CYCLES_W-1:0] cycles_s1;
  reg [RECIP_W-1:0] recip_s1;
  reg [VDL_TICK_W-1:0] period_s[1:4];
  reg [CYCLES_W+RECIP_LOW_W-1:0] product_low_s2;
  reg [CYCLES_W+RECIP_HIGH_W-1:0] product_high_s2;
  reg [CYCLES_W-1:0] cycles_s[2:4];
  reg [CYCLES_W-1:0] quotient_s3;
  reg [CYCLES_W-1:0] quotient_s4;
  reg [CHECK_W-1:0] check_s4;
  reg [VDL_TICK_W-1:0] sample_ticks_s5;

  // The product stays below 2^52 because the reciprocal is at most 2^26.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CYCLES_W+RECIP_W-1:0] product_s2 = {{RECIP_HIGH_W{1'b0}}, product_low_s2} +
      {product_high_s2, {RECIP_LOW_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHECK_W-1:0] remainder_s4 = cycles_s[4][CHECK_W-1:0] - check_s4;
  wire [CYCLES_W:0] quotient_fixed_s4 = {1'b0, quotient_s4} +
      {{CYCLES_W{1'b0}}, remainder_s4 >= {{(CHECK_W - VDL_TICK_W) {1'b0}}, period_s[4]}};

  always @(posedge clk) begin
    cycles_s1 <= rtt_cycles > CYCLES_MAX ? {CYCLES_W{1'b1}} : rtt_cycles[CYCLES_W-1:0];
    recip_s1 <= tick_recip;
    period_s[1] <= tick_period;

    product_low_s2 <= {{RECIP_LOW_W{1'b0}}, cycles_s1} *
        {{CYCLES_W{1'b0}}, recip_s1[RECIP_LOW_W-1:0]};
    product_high_s2 <= {{RECIP_HIGH_W{1'b0}}, cycles_s1} *
        {{CYCLES_W{1'b0}}, recip_s1[RECIP_W-1:RECIP_LOW_W]};
    cycles_s[2] <= cycles_s1;
    period_s[2] <= period_s[1];

    quotient_s3 <= product_s2[CYCLES_W+RECIP_W-2:CYCLES_W];
    cycles_s[3] <= cycles_s[2];
    period_s[3] <= period_s[2];

    quotient_s4 <= quotient_s3;
    check_s4 <= quotient_s3[CHECK_W-1:0] * {{(CHECK_W - VDL_TICK_W) {1'b0}}, period_s[3]};
    cycles_s[4] <= cycles_s[3];
    period_s[4] <= period_s[3];

    sample_ticks_s5 <= quotient_fixed_s4 > {{(CYCLES_W + 1 - VDL_TICK_W) {1'b0}},
                                            {VDL_TICK_W{1'b1}}} ?
        {VDL_TICK_W{1'b1}} : quotient_fixed_s4[VDL_TICK_W-1:0];
  end

  // Estimate table
  // A QP's entry is read in stage 4 and written from stage 6. Results of one QP can be two
  // cycles apart, so the entry is forwarded from the write in progress and from the one before.
  reg [VDL_NUM_QP-1:0] has_sample;
  wire [ENTRY_W-1:0] ram_entry_s5;
  reg write_s6;
  reg [ENTRY_W-1:0] entry_s6;
  reg write_s7;
  reg [VDL_QPN_W-1:0] qpn_s7;
  reg [ENTRY_W-1:0] entry_s7;
  reg has_s6;

  vdl_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_estimate (
      .clk    (clk),
      .wr_en  (write_s6),
      .wr_addr(qpn_s[6]),
      .wr_data(entry_s6),
      .rd_en  (valid_s[4]),
      .rd_addr(qpn_s[4]),
      .rd_data(ram_entry_s5)
  );

  wire [ENTRY_W-1:0] entry_s5 = write_s6 && qpn_s[6] == qpn_s[5] ? entry_s6 :
      write_s7 && qpn_s7 == qpn_s[5] ? entry_s7 : ram_entry_s5;
  wire has_s5 = has_sample[qpn_s[5]];
  wire [SRTT_W-1:0] srtt8 = entry_s5[ENTRY_W-1:RTTVAR_W];
  wire [RTTVAR_W-1:0] rttvar4 = entry_s5[RTTVAR_W-1:0];
  wire [SRTT_W-1:0] sample8 = {sample_ticks_s5, 3'b000};
  wire [RTTVAR_W-1:0] sample2 = {1'b0, sample_ticks_s5, 1'b0};
  wire [VDL_TICK_W-1:0] srtt = srtt8[SRTT_W-1:3];
  wire [VDL_TICK_W-1:0] deviation = sample_ticks_s5 >= srtt ? sample_ticks_s5 - srtt :
      srtt - sample_ticks_s5;
  wire [SRTT_W-1:0] srtt8_next = srtt8 - {3'b000, srtt} + {3'b000, sample_ticks_s5};
  wire [RTTVAR_W-1:0] rttvar4_next = rttvar4 - {2'b00, rttvar4[RTTVAR_W-1:2]} + {2'b00, deviation};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_sample <= {VDL_NUM_QP{1'b0}};
    end else begin
      if (valid_s[5] && sample_s[5]) begin
        has_sample[qpn_s[5]] <= 1'b1;
      end
      if (clear_valid) begin
        has_sample[clear_qpn] <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s6 <= 1'b0;
      write_s7 <= 1'b0;
    end else begin
      write_s6 <= valid_s[5] && sample_s[5];
      write_s7 <= write_s6;
    end
  end

  always @(posedge clk) begin
    has_s6 <= has_s5 || sample_s[5];
    if (!sample_s[5]) begin
      entry_s6 <= entry_s5;
    end else if (!has_s5) begin
      entry_s6 <= {sample8, sample2};
    end else begin
      entry_s6 <= {srtt8_next, rttvar4_next};
    end
    qpn_s7   <= qpn_s[6];
    entry_s7 <= entry_s6;
  end

  // Timeout and command
  wire [SRTT_W-1:0] rto_sum = {3'b000, entry_s6[ENTRY_W-1:RTTVAR_W+3]} +
      {1'b0, entry_s6[RTTVAR_W-1:0]};
  wire [VDL_TICK_W-1:0] rto = !has_s6 ? cfg_rto_init :
      rto_sum < {3'b000, cfg_rto_min} ? cfg_rto_min :
      rto_sum > {3'b000, cfg_rto_max} ? cfg_rto_max : rto_sum[VDL_TICK_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_valid <= 1'b0;
      tmr_qpn   <= {VDL_QPN_W{1'b0}};
      tmr_cmd   <= {VDL_TMR_CMD_W{1'b0}};
      tmr_ticks <= {VDL_TICK_W{1'b0}};
    end else begin
      tmr_valid <= valid_s[6] && has_cmd_s[6];
      if (valid_s[6] && has_cmd_s[6]) begin
        tmr_qpn   <= qpn_s[6];
        tmr_cmd   <= cmd_s[6];
        tmr_ticks <= cmd_s[6] == VDL_TMR_RNR ? rnr_delay_s[6] : rto;
      end
    end
  end

endmodule
