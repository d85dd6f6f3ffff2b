// Concurrent forms of the register slice properties, bound into skid_check
module skid_sva #(
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             push,
    input logic             pop,
    input logic [      1:0] held,
    input logic             settled,
    input logic             tracking,
    input logic [WIDTH-1:0] tracked_data,
    input logic [      1:0] ahead,
    input logic             stream
);

  a_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && ahead == 0 && out_valid |-> out_data == tracked_data);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < held);

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2'd2);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != 0));

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> in_ready == (held != 2'd2));

  a_ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) settled && out_ready |=> in_ready);

  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream && in_valid && out_ready |-> push && pop);

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule

bind skid_check skid_sva #(
    .WIDTH(WIDTH)
) u_skid_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .push        (push),
    .pop         (pop),
    .held        (held),
    .settled     (settled),
    .tracking    (tracking),
    .tracked_data(tracked_data),
    .ahead       (ahead),
    .stream      (stream)
);
