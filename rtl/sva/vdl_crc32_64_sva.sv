// Checker for vdl_crc32_64, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_crc32_64_sva #(
    parameter LATENCY = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_first,
    input logic       in_last,
    input logic [6:0] in_bytes,
    input logic [5:0] in_start,
    input logic       out_valid
);

  logic               frame_open;
  logic [LATENCY-1:0] last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      last_seen  <= '0;
    end else begin
      if (in_valid) frame_open <= !in_last;
      last_seen <= {last_seen[LATENCY-2:0], in_valid && in_last};
    end
  end

  // Beat rules
  a_bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_bytes >= 1 && in_bytes <= 64);

  a_only_last_partial :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |-> in_bytes == 64);

  a_start_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> {1'b0, in_start} < in_bytes);

  a_frame_begins_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !frame_open |-> in_first);

  // One result per last beat, at the fixed latency
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == last_seen[LATENCY-1]);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

endmodule

bind vdl_crc32_64 vdl_crc32_64_sva #(
    .LATENCY(LATENCY)
) u_vdl_crc32_64_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .in_last  (in_last),
    .in_bytes (in_bytes),
    .in_start (in_start),
    .out_valid(out_valid)
);
