// Concurrent forms of the DMA properties, bound into dma_read_check and dma_write_check
module dma_read_sva #(
    parameter ORDER_HELD = 4,
    parameter TAG_HELD = 6,
    parameter RING = 8,
    parameter IDS = 8,
    parameter LINE_W = 16,
    parameter TAG_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ar_valid,
    input logic                   ar_fire,
    input logic [            5:0] ar_id,
    input logic                   ar_renews,
    input logic                   ar_second,
    input logic [3:0][        3:0] requests_out,
    input logic [3:0][        4:0] beats_out,
    input logic                   tracked_beat,
    input logic                   tracked_seen,
    input logic [     LINE_W-1:0] track_rd_line,
    input logic [     LINE_W-1:0] tracked_line,
    input logic [            6:0] beat_index,
    input logic [            6:0] tracked_beats,
    input logic                   track_first,
    input logic                   track_last,
    input logic [      TAG_W-1:0] track_rd_tag,
    input logic [      TAG_W-1:0] tracked_tag,
    input logic [            1:0] tracked_returns
);

  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_id < IDS);

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_renews || ar_second);

  generate
    for (genvar client = 0; client < 4; client++) begin : g_quota
      if (client < 2) begin : g_order
        a_quota :
        assert property (@(posedge clk) disable iff (!rst_n)
            requests_out[client] <= ORDER_HELD && beats_out[client] <= RING);
      end else begin : g_by_tag
        a_quota :
        assert property (@(posedge clk) disable iff (!rst_n)
            requests_out[client] <= TAG_HELD && beats_out[client] <= TAG_HELD);
      end
    end
  endgenerate

  a_tracked_issued :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_beat |-> tracked_seen);

  a_tracked_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_beat |-> track_rd_line == tracked_line + LINE_W'(beat_index));

  a_tracked_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_beat |-> track_first == (beat_index == 0));

  a_tracked_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_beat |-> track_last == (beat_index == tracked_beats - 1'b1));

  a_tracked_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_beat |-> track_rd_tag == tracked_tag);

  a_tracked_once :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_returns <= 2'd1);

endmodule

module dma_write_sva #(
    parameter SEQ_W = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             settled,
    input logic [SEQ_W-1:0] seq,
    input logic [SEQ_W-1:0] accepted,
    input logic [SEQ_W-1:0] answered,
    input logic [SEQ_W-1:0] done_seq,
    input logic             write_done,
    input logic             err_valid,
    input logic [      5:0] waiting
);

  a_write_number :
  assert property (@(posedge clk) disable iff (!rst_n) seq == accepted);

  a_fence_step :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !err_valid |=>
      done_seq == $past(done_seq) || done_seq == $past(done_seq) + 1'b1);

  a_fence_behind :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid || SEQ_W'(answered - done_seq) <= 1);

  a_fence_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done |=> ##1 (err_valid || $past(err_valid) || done_seq == $past(answered, 1)));

  a_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n) waiting < 32);

endmodule

bind dma_read_check dma_read_sva #(
    .ORDER_HELD(ORDER_HELD),
    .TAG_HELD  (TAG_HELD),
    .RING  (RING),
    .IDS   (IDS),
    .LINE_W(LINE_W),
    .TAG_W (VDL_TAG_W)
) u_dma_read_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_valid     (ar_valid),
    .ar_fire      (ar_fire),
    .ar_id        (ar_id),
    .ar_renews    (ar_renews),
    .ar_second    (ar_second),
    .requests_out (requests_out),
    .beats_out    (beats_out),
    .tracked_beat (tracked_beat),
    .tracked_seen (tracked_seen),
    .track_rd_line(track_rd_line),
    .tracked_line (tracked_line),
    .beat_index   (beat_index),
    .tracked_beats(tracked_beats),
    .track_first  (rd_first[track_client]),
    .track_last   (rd_last[track_client]),
    .track_rd_tag (track_rd_tag),
    .tracked_tag  (tracked_tag),
    .tracked_returns(tracked_returns)
);

bind dma_write_check dma_write_sva #(
    .SEQ_W(VDL_WSEQ_W)
) u_dma_write_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .settled   (settled),
    .seq       (seq),
    .accepted  (accepted),
    .answered  (answered),
    .done_seq  (done_seq),
    .write_done(write_done),
    .err_valid (err_valid),
    .waiting   (waiting)
);
