// Checker for vdl_fifo_mark, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_fifo_mark_sva #(
    parameter WIDTH  = 32,
    parameter QPN_W  = 10,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [QPN_W-1:0] out_qpn,
    input logic             out_stale,
    input logic [ ADDR_W:0] count,
    input logic             mark_valid,
    input logic [QPN_W-1:0] mark_qpn
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  initial a_depth_power_of_two : assert (DEPTH == (1 << ADDR_W));

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !in_ready && !out_valid && count == 0);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}));

  a_stale_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_stale));

  // Occupancy
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == DEPTH |-> !in_ready);

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ));

  // Output held under backpressure, and a mark is never lost
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_qpn
  ));

  a_stale_sticks :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && out_stale |=> out_stale);

  a_mark_reaches_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && mark_valid && out_qpn == mark_qpn |=> out_stale);

endmodule

bind vdl_fifo_mark vdl_fifo_mark_sva #(
    .WIDTH (WIDTH),
    .QPN_W (QPN_W),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_vdl_fifo_mark_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .out_qpn   (out_qpn),
    .out_stale (out_stale),
    .count     (count),
    .mark_valid(mark_valid),
    .mark_qpn  (mark_qpn)
);
