// Concurrent forms of the snapshot handshake properties, bound into obs_snap_check
module obs_snap_sva #(
    parameter SNAP_W = 1040
) (
    input logic              clk,
    input logic              tck,
    input logic              rst_n,
    input logic              trst_n,
    input logic              req,
    input logic              ack,
    input logic              core_ready,
    input logic              req_seen,
    input logic              tap_done,
    input logic              tap_held,
    input logic [SNAP_W-1:0] data,
    input logic [SNAP_W-1:0] acked_data
);

  // Both request edges are seen at the fast clock before the core can react to them.
  a_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !trst_n) $rose(req) |-> !ack);

  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ack) |-> $past(req_seen));

  a_ack_falls :
  assert property (@(posedge clk) disable iff (!rst_n) ack && !req_seen |=> !ack);

  a_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> core_ready);

  a_capture_finished :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_done && tap_held |-> data == acked_data);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tap_done && tap_held |=> $stable(data));

endmodule

bind obs_snap_check obs_snap_sva #(
    .SNAP_W(VDL_SNAP_W)
) u_obs_snap_sva (
    .clk       (clk),
    .tck       (tck),
    .rst_n     (rst_n),
    .trst_n    (trst_n),
    .req       (req),
    .ack       (ack),
    .core_ready(core_ready),
    .req_seen  (req_seen),
    .tap_done  (tap_done),
    .tap_held  (tap_held),
    .data      (data),
    .acked_data(acked_data)
);
