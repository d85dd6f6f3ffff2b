// Checker for vdl_txb_merge, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_txb_merge_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state,
    input logic [7:0] beat_index,
    input logic [7:0] end_beat,
    input logic [7:0] crc_beat,
    input logic [6:0] fill_end,
    input logic       start,
    input logic       data_fire,
    input logic       flush_fire,
    input logic       final_beat,
    input logic       hdr_valid,
    input logic       hdr_ready,
    input logic       beat_valid
);

  localparam logic [1:0] ST_IDLE = 2'd0;

  // One op per cycle, and no payload or flush outside a packet
  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({start, data_fire, flush_fire}));

  a_ops_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fire || flush_fire |-> state != ST_IDLE);

  a_start_takes_header :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_ready |-> hdr_valid);

  // The beat count never passes the frame end
  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_IDLE |-> beat_index <= end_beat);

  // The last payload byte must land in the beat that closes the CRC. A payload read that returns
  // the wrong number of beats for its descriptor shows up here.
  a_payload_ends_right :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fire && final_beat |->
      (fill_end > 7'd64 ? beat_index + 1'b1 : beat_index) == crc_beat);

  a_payload_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fire && !final_beat |-> beat_index <= crc_beat);

  // Merged beats come at most one per cycle and only after an op
  a_beat_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> $past(
      start || data_fire || flush_fire, 3
  ));

endmodule

bind vdl_txb_merge vdl_txb_merge_sva u_vdl_txb_merge_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state),
    .beat_index(beat_index),
    .end_beat  (end_beat),
    .crc_beat  (crc_beat),
    .fill_end  (fill_end),
    .start     (start),
    .data_fire (data_fire),
    .flush_fire(flush_fire),
    .final_beat(final_beat),
    .hdr_valid (hdr_valid),
    .hdr_ready (hdr_ready),
    .beat_valid(beat_valid)
);
