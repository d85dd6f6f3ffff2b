// Payload mover: receive-buffer beats to placement-write beats, split into two segments.
// The first segment is passed through beat for beat. The second starts len0 bytes into the
// packed payload, so each of its beats is funnel-shifted from the held beat and the next one.
// A job whose writes were cut short by a QP error drains the beats it has no write for.
module vdl_rxo_data (
    clk,
    rst_n,
    idle,
    job_valid,
    job_data,
    job_ready,
    in_valid,
    in_data,
    in_last,
    in_ready,
    out_valid,
    out_data,
    out_last,
    out_ready,
    free_valid,
    free_handle
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_W = VDL_BUF_HANDLE_W + 2 * VDL_DMA_LEN_W + 3;
  localparam BEAT_CNT_W = VDL_DMA_LEN_W - 5;
  localparam SHIFT_W = 6;

  input wire clk;
  input wire rst_n;
  output wire idle;

  // Jobs from placement
  input wire job_valid;
  input wire [JOB_W-1:0] job_data;
  output wire job_ready;

  // Receive buffer data
  input wire in_valid;
  input wire [VDL_DATA_W-1:0] in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Beats are counted from the payload length, and the bound checker compares the mark.
  input wire in_last;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire in_ready;

  // Placement write data
  output reg out_valid;
  output reg [VDL_DATA_W-1:0] out_data;
  output reg out_last;
  input wire out_ready;

  // Handle return
  output wire free_valid;
  output wire [VDL_BUF_HANDLE_W-1:0] free_handle;

  reg busy;
  reg second;
  reg two;
  reg emit_second;
  reg drain;
  reg [SHIFT_W-1:0] shift;
  reg [BEAT_CNT_W-1:0] in_left;
  reg [BEAT_CNT_W-1:0] out_left;
  reg [BEAT_CNT_W-1:0] second_beats;
  reg [VDL_BUF_HANDLE_W-1:0] handle;
  reg [VDL_DATA_W-1:0] hold;

  wire [VDL_BUF_HANDLE_W-1:0] job_handle;
  wire [VDL_DMA_LEN_W-1:0] job_pay_len;
  wire [VDL_DMA_LEN_W-1:0] job_len0;
  wire job_two;
  wire job_emit_first;
  wire job_emit_second;
  wire drain_step;
  wire [VDL_DMA_LEN_W-1:0] job_len1;
  // Only the beat counts of these sums and the low half of the funnel are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_DMA_LEN_W:0] job_in_sum;
  wire [VDL_DMA_LEN_W:0] job_first_sum;
  wire [VDL_DMA_LEN_W:0] job_second_sum;
  wire [2*VDL_DATA_W-1:0] funnel_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire start;
  wire can_out;
  wire merge;
  wire need_in;
  wire step;
  wire take_in;
  wire [2*VDL_DATA_W-1:0] funnel_in;
  wire [VDL_DATA_W-1:0] beat;
  wire seg_end;

  assign job_handle = job_data[0+:VDL_BUF_HANDLE_W];
  assign job_pay_len = job_data[VDL_BUF_HANDLE_W+:VDL_DMA_LEN_W];
  assign job_len0 = job_data[VDL_BUF_HANDLE_W+VDL_DMA_LEN_W+:VDL_DMA_LEN_W];
  assign job_two = job_data[JOB_W-3];
  assign job_emit_first = job_data[JOB_W-2];
  assign job_emit_second = job_data[JOB_W-1];
  assign job_len1 = job_pay_len - job_len0;

  // Beat counts, rounded up to whole beats
  assign job_in_sum = {1'b0, job_pay_len} + 14'd63;
  assign job_first_sum = {1'b0, job_len0} + 14'd63;
  assign job_second_sum = {1'b0, job_len1} + 14'd63;

  assign start = !busy && job_valid;
  assign job_ready = start;

  // Step control
  // The second segment merges two input beats only when it starts inside a beat. Once the
  // input is used up, the held beat alone makes the last output beat.
  assign can_out = !out_valid || out_ready;
  assign merge = second && shift != 0;
  assign need_in = !second || shift == 0 || in_left != 0;
  assign step = busy && !drain && can_out && (!need_in || in_valid);
  assign drain_step = busy && drain && in_valid;
  assign take_in = step && need_in || drain_step;
  assign in_ready = busy && (drain || can_out && need_in);

  assign funnel_in = {(in_left != 0 ? in_data : {VDL_DATA_W{1'b0}}), hold};
  assign funnel_out = funnel_in >> {shift, 3'b000};
  assign beat = merge ? funnel_out[VDL_DATA_W-1:0] : in_data;
  assign seg_end = out_left == 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      second <= 1'b0;
      two <= 1'b0;
      emit_second <= 1'b0;
      drain <= 1'b0;
      shift <= {SHIFT_W{1'b0}};
      in_left <= {BEAT_CNT_W{1'b0}};
      out_left <= {BEAT_CNT_W{1'b0}};
      second_beats <= {BEAT_CNT_W{1'b0}};
      handle <= {VDL_BUF_HANDLE_W{1'b0}};
      out_valid <= 1'b0;
      out_last <= 1'b0;
    end else begin
      if (out_valid && out_ready) out_valid <= 1'b0;

      if (start) begin
        busy <= 1'b1;
        second <= 1'b0;
        two <= job_two;
        emit_second <= job_emit_second;
        drain <= !job_emit_first;
        shift <= job_len0[SHIFT_W-1:0];
        in_left <= job_in_sum[VDL_DMA_LEN_W:6];
        out_left <= job_two ? job_first_sum[VDL_DMA_LEN_W:6] : job_in_sum[VDL_DMA_LEN_W:6];
        second_beats <= job_second_sum[VDL_DMA_LEN_W:6];
        handle <= job_handle;
      end

      if (step) begin
        out_valid <= 1'b1;
        out_last  <= seg_end;
        if (take_in) in_left <= in_left - 1'b1;
        if (seg_end) begin
          if (two && !second && emit_second) begin
            second   <= 1'b1;
            out_left <= second_beats;
          end else if (in_left > 1) drain <= 1'b1;
          else busy <= 1'b0;
        end else out_left <= out_left - 1'b1;
      end

      if (drain_step) begin
        in_left <= in_left - 1'b1;
        if (in_left == 1) begin
          busy  <= 1'b0;
          drain <= 1'b0;
        end
      end
    end
  end

  // The last beat of the first segment is held, because the second segment starts in it.
  always @(posedge clk) begin
    if (step) out_data <= beat;
    if (take_in) hold <= in_data;
  end

  assign free_valid = take_in && in_left == 1;
  assign free_handle = handle;
  assign idle = !busy && !out_valid;

endmodule
