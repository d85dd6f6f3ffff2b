// Concurrent forms of the receive buffer properties, bound into rxp_buf_check
module rxp_buf_sva #(
    parameter CHUNK_W = 8,
    parameter COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pop,
    input logic [CHUNK_W-1:0] popped,
    input logic [CHUNK_W-1:0] track_chunk,
    input logic               tracked_popped,
    input logic [  CHUNK_W:0] free_count,
    input logic [  CHUNK_W:0] taken,
    input logic [  CHUNK_W:0] returned,
    input logic               keep_valid,
    input logic               handle_live,
    input logic               tracked_kept_first,
    input logic [CHUNK_W-1:0] verdict_head,
    input logic               free_issue,
    input logic               free_s2
);

  a_pop_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> (popped == track_chunk) == tracked_popped);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == (CHUNK_W + 1)'((1 << CHUNK_W) - taken + returned));

  a_handle_unique :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid |-> !handle_live);

  a_handle_is_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_kept_first |-> verdict_head == track_chunk);

  a_free_splices :
  assert property (@(posedge clk) disable iff (!rst_n) free_issue |-> ##2 free_s2);

endmodule

bind rxp_buf_check rxp_buf_sva #(
    .CHUNK_W(RXP_CHUNK_W),
    .COUNT_W(RXP_CHUNK_COUNT_W)
) u_rxp_buf_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .pop               (pop),
    .popped            (popped),
    .track_chunk       (track_chunk),
    .tracked_popped    (tracked_popped),
    .free_count        (free_count),
    .taken             (taken),
    .returned          (returned),
    .keep_valid        (keep_valid),
    .handle_live       (handle_live),
    .tracked_kept_first(keep_valid && place == AT_VERDICT && frames_ahead == 0 && index == 0),
    .verdict_head      (verdict_head),
    .free_issue        (free_issue),
    .free_s2           (dut.splice_valid)
);
