// Checker for vdl_fifo_ram, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_fifo_ram_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ WIDTH-1:0] out_data,
    input logic [  ADDR_W:0] count,
    input logic [  ADDR_W:0] ram_count,
    input logic              read_pending,
    input logic              ram_read,
    input logic              ram_write,
    input logic [ADDR_W-1:0] read_ptr,
    input logic [ADDR_W-1:0] write_ptr,
    input logic              prefetch_in_ready,
    input logic [       2:0] prefetch_count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  initial a_depth_power_of_two : assert (DEPTH == (1 << ADDR_W));

  // Reset
  // A reset held from time zero has no falling edge in simulation, so the flops only clear at
  // the first clock. The reset check starts once a falling edge or a clock in reset was seen.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !in_ready && !out_valid && count == 0);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}));

  // Occupancy
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == DEPTH |-> !in_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> !out_valid);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ));

  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == ram_count + (ADDR_W + 1)'(read_pending) + (ADDR_W + 1)'(prefetch_count));

  // Prefetch
  a_landing_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> prefetch_in_ready);

  a_prefetch_credit :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count + 3'(read_pending) <= 3'd4);

  a_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != 0);

  // The RAM returns old data on a same-address read and write, so that must never happen
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> read_ptr != write_ptr);

  // Output held under backpressure
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind vdl_fifo_ram vdl_fifo_ram_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_vdl_fifo_ram_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_data         (out_data),
    .count            (count),
    .ram_count        (ram_count),
    .read_pending     (read_pending),
    .ram_read         (ram_read),
    .ram_write        (ram_write),
    .read_ptr         (read_ptr),
    .write_ptr        (write_ptr),
    .prefetch_in_ready(prefetch_in_ready),
    .prefetch_count   (prefetch_count)
);
