// Concurrent forms of the context pipeline properties, bound into ctx_check
module ctx_sva #(
    parameter CX_W = 776,
    parameter BLOCK_W = 128,
    parameter QPN_W = 10,
    parameter TAG_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               hold_s1,
    input logic               valid_s3,
    input logic [  QPN_W-1:0] qpn_s3,
    input logic               valid_s4,
    input logic [  QPN_W-1:0] qpn_s4,
    input logic [   CX_W-1:0] entry_s4,
    input logic [   CX_W-1:0] entry_expected,
    input logic               track_entry_read,
    input logic               track_block_read,
    input logic               track_bank,
    input logic [BLOCK_W-1:0] block_even_s4,
    input logic [BLOCK_W-1:0] block_odd_s4,
    input logic [BLOCK_W-1:0] block_expected,
    input logic               order_push,
    input logic               order_pop,
    input logic [        2:0] order_count,
    input logic [  TAG_W-1:0] order_head,
    input logic [        2:0] in_flight,
    input logic [  TAG_W-1:0] tag_s5,
    input logic [  QPN_W-1:0] qpn_s5,
    input logic               track_alloc,
    input logic               track_free,
    input logic               track_claim,
    input logic               owned,
    input logic [  QPN_W-1:0] owner
);

  // Hazards and forwarding
  a_entry_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_entry_read |-> entry_s4 == entry_expected);

  a_block_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_block_read |-> (track_bank ? block_odd_s4 : block_even_s4) == block_expected);

  a_one_per_modify :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && valid_s4 |-> qpn_s3 != qpn_s4);

  a_hold_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hold_s1 |=> !hold_s1);

  // Grant order of the tracked QP
  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_pop |-> order_count != 0 && tag_s5 == order_head);

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) order_count == in_flight);

  a_order_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push && order_count == 0 |-> ##[5:6] order_pop);

  // Pool block ownership
  a_alloc_free_block :
  assert property (@(posedge clk) disable iff (!rst_n) track_alloc |-> !owned);

  a_alloc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) track_alloc |=> owned);

  a_free_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) track_free |-> owned && qpn_s5 == owner);

  a_claim_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) track_claim |-> owned && qpn_s5 == owner);

endmodule

bind ctx_check ctx_sva #(
    .CX_W   (VDL_CX_W),
    .BLOCK_W(VDL_POOL_BITS),
    .QPN_W  (VDL_QPN_W),
    .TAG_W  (VDL_TAG_W)
) u_ctx_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .hold_s1         (hold_s1),
    .valid_s3        (valid_s3),
    .qpn_s3          (qpn_s3),
    .valid_s4        (valid_s4),
    .qpn_s4          (qpn_s4),
    .entry_s4        (entry_s4),
    .entry_expected  (entry_expected),
    .track_entry_read(track_entry_read),
    .track_block_read(track_block_read),
    .track_bank      (track_bank),
    .block_even_s4   (block_even_s4),
    .block_odd_s4    (block_odd_s4),
    .block_expected  (block_expected),
    .order_push      (order_push),
    .order_pop       (order_pop),
    .order_count     (order_count),
    .order_head      (order_tag[0]),
    .in_flight       (in_flight),
    .tag_s5          (tag_s5),
    .qpn_s5          (qpn_s5),
    .track_alloc     (track_alloc),
    .track_free      (track_free),
    .track_claim     (track_claim),
    .owned           (owned),
    .owner           (owner)
);
