// Concurrent forms of the FIFO properties, bound into fifo_check
module fifo_sva #(
    parameter RAM    = 0,
    parameter WIDTH  = 4,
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
    input logic [ ADDR_W:0] count,
    input logic             push,
    input logic             pop,
    input logic [ ADDR_W:0] held,
    input logic             settled,
    input logic             tracking,
    input logic [WIDTH-1:0] tracked_data,
    input logic [ ADDR_W:0] ahead,
    input logic [      1:0] stream_cycles
);

  a_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && ahead == 0 && out_valid |-> out_data == tracked_data);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < held);

  a_tracked_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && ahead != 0 && pop |=> tracking && ahead == $past(ahead) - 1'b1);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) settled |=>
      count == $past(count) + $past(push) - $past(pop));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> in_ready == (count != DEPTH));

  a_out_valid_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != 0);

  generate
    if (RAM) begin : g_ram_wait
      a_out_wait :
      assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> ##[0:2] out_valid);
    end else begin : g_flop_wait
      a_out_wait :
      assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> out_valid);
    end
  endgenerate

  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && count == 0 && in_valid && out_ready ##1 in_valid && out_ready |-> push && pop);

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_cycles != 0 && in_valid && out_ready |-> push && pop);

endmodule

bind fifo_check fifo_sva #(
    .RAM   (RAM),
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .count        (count),
    .push         (push),
    .pop          (pop),
    .held         (held),
    .settled      (settled),
    .tracking     (tracking),
    .tracked_data (tracked_data),
    .ahead        (ahead),
    .stream_cycles(stream_cycles)
);
