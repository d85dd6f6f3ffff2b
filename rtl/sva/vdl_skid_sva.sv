// Checker for vdl_skid, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_skid_sva #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid
);

  // Reset
  // A reset held from time zero has no falling edge in simulation, so the flops only clear at
  // the first clock. The reset check starts once a falling edge or a clock in reset was seen.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !in_ready && !out_valid);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}));

  // Occupancy
  a_skid_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !in_ready);

  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);

  a_skid_catches :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && out_valid && !out_ready |=> skid_valid);

  a_ready_when_draining :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready && !skid_valid |=> in_ready);

  // Output held under backpressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind vdl_skid vdl_skid_sva #(
    .WIDTH(WIDTH)
) u_vdl_skid_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .skid_valid(skid_valid)
);
