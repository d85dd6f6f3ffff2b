// Write data alignment for the host memory port.
// Client data arrives packed, byte 0 of the transfer in lane 0. We rotate each beat left by
// the address offset and take the lanes below the offset from the previous beat, so output
// beat k needs input beats k and k-1 and one extra beat can follow the last input beat.
// Strobes cover exactly the bytes of the transfer, and wlast closes each burst.
module vdl_dma_pack (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_client,
    cmd_offset,
    cmd_end,
    cmd_in_m1,
    cmd_beats_m1,
    cmd_first_m1,
    pw_data_valid,
    pw_data,
    pw_data_ready,
    cw_data_valid,
    cw_data,
    cw_data_ready,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    w_last
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_W = 6;
  localparam BEATS_W = 7;
  localparam BURST_W = 6;
  localparam W_W = VDL_DATA_W + VDL_KEEP_W + 1;

  input wire clk;
  input wire rst_n;

  input wire cmd_valid;
  output wire cmd_ready;
  input wire cmd_client;
  input wire [LANE_W-1:0] cmd_offset;
  input wire [LANE_W-1:0] cmd_end;
  input wire [BURST_W-1:0] cmd_in_m1;
  input wire [BEATS_W-1:0] cmd_beats_m1;
  input wire [BURST_W-1:0] cmd_first_m1;

  input wire pw_data_valid;
  input wire [VDL_DATA_W-1:0] pw_data;
  output wire pw_data_ready;
  input wire cw_data_valid;
  input wire [VDL_DATA_W-1:0] cw_data;
  output wire cw_data_ready;

  output wire w_valid;
  input wire w_ready;
  output wire [VDL_DATA_W-1:0] w_data;
  output wire [VDL_KEEP_W-1:0] w_strb;
  output wire w_last;

  reg                     active;
  reg                     client;
  reg  [      LANE_W-1:0] offset;
  reg  [     BEATS_W-1:0] in_left;
  reg  [     BEATS_W-1:0] out_left_m1;
  reg  [     BURST_W-1:0] burst_left_m1;
  reg  [     BURST_W-1:0] second_m1;
  reg                     first_beat;
  reg  [  VDL_KEEP_W-1:0] low_lanes;
  reg  [  VDL_KEEP_W-1:0] end_lanes;
  reg  [  VDL_DATA_W-1:0] hold;

  wire                    need_input;
  wire                    in_valid;
  wire [  VDL_DATA_W-1:0] in_data;
  wire [2*VDL_DATA_W-1:0] doubled;
  wire [  VDL_DATA_W-1:0] rotated;
  wire [  VDL_DATA_W-1:0] low_bits;
  wire [  VDL_DATA_W-1:0] beat_data;
  wire [  VDL_KEEP_W-1:0] beat_strb;
  wire                    last_out;
  wire                    emit;
  wire                    load;
  wire                    skid_in_ready;
  wire                    skid_out_valid;
  wire [         W_W-1:0] skid_out_data;
  // The top bit is zero whenever a second burst exists.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     BEATS_W-1:0] cmd_second_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  VDL_KEEP_W-1:0] cmd_low_lanes;
  wire [  VDL_KEEP_W-1:0] cmd_end_lanes;

  // Input select
  assign need_input = in_left != {BEATS_W{1'b0}};
  assign in_valid = client ? cw_data_valid : pw_data_valid;
  assign in_data = client ? cw_data : pw_data;
  assign pw_data_ready = active && !client && need_input && skid_in_ready;
  assign cw_data_ready = active && client && need_input && skid_in_ready;

  // Lane rotation
  assign doubled = {in_data, in_data};
  assign rotated = doubled[{(7'd64-{1'b0, offset}), 3'd0}+:VDL_DATA_W];

  genvar byte_lane;
  generate
    for (byte_lane = 0; byte_lane < VDL_KEEP_W; byte_lane = byte_lane + 1) begin : g_lane
      assign low_bits[byte_lane*8+:8] = {8{low_lanes[byte_lane]}};
    end
  endgenerate

  assign beat_data = (hold & low_bits) | (rotated & ~low_bits);
  assign last_out = out_left_m1 == {BEATS_W{1'b0}};
  assign beat_strb = (first_beat ? ~low_lanes : {VDL_KEEP_W{1'b1}}) &
      (last_out ? end_lanes : {VDL_KEEP_W{1'b1}});

  // Beat and command handshakes
  assign emit = active && skid_in_ready && (!need_input || in_valid);
  assign cmd_ready = !active || (emit && last_out);
  assign load = cmd_valid && cmd_ready;

  // Command decode
  assign cmd_low_lanes = ~({VDL_KEEP_W{1'b1}} << cmd_offset);
  assign cmd_end_lanes = {VDL_KEEP_W{1'b1}} >> ~cmd_end;
  assign cmd_second_m1 = cmd_beats_m1 - {1'b0, cmd_first_m1} - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= 1'b0;
      client        <= 1'b0;
      offset        <= {LANE_W{1'b0}};
      in_left       <= {BEATS_W{1'b0}};
      out_left_m1   <= {BEATS_W{1'b0}};
      burst_left_m1 <= {BURST_W{1'b0}};
      second_m1     <= {BURST_W{1'b0}};
      first_beat    <= 1'b0;
      low_lanes     <= {VDL_KEEP_W{1'b0}};
      end_lanes     <= {VDL_KEEP_W{1'b0}};
    end else if (load) begin
      active        <= 1'b1;
      client        <= cmd_client;
      offset        <= cmd_offset;
      in_left       <= {1'b0, cmd_in_m1} + 1'b1;
      out_left_m1   <= cmd_beats_m1;
      burst_left_m1 <= cmd_first_m1;
      second_m1     <= cmd_second_m1[BURST_W-1:0];
      first_beat    <= 1'b1;
      low_lanes     <= cmd_low_lanes;
      end_lanes     <= cmd_end_lanes;
    end else if (emit) begin
      if (last_out) active <= 1'b0;
      if (need_input) in_left <= in_left - 1'b1;
      out_left_m1   <= out_left_m1 - 1'b1;
      burst_left_m1 <= burst_left_m1 == {BURST_W{1'b0}} ? second_m1 : burst_left_m1 - 1'b1;
      first_beat    <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (emit && need_input) hold <= rotated;
  end

  // Output slice
  vdl_skid #(
      .WIDTH(W_W)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (skid_in_ready),
      .in_data  ({beat_data, beat_strb, burst_left_m1 == {BURST_W{1'b0}}}),
      .out_valid(skid_out_valid),
      .out_ready(w_ready),
      .out_data (skid_out_data)
  );

  assign w_valid = skid_out_valid;
  assign w_data  = skid_out_data[W_W-1-:VDL_DATA_W] & {VDL_DATA_W{skid_out_valid}};
  assign w_strb  = skid_out_data[VDL_KEEP_W:1] & {VDL_KEEP_W{skid_out_valid}};
  assign w_last  = skid_out_data[0] && skid_out_valid;

endmodule
