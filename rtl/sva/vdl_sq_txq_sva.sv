// Checker for the descriptor queue of vdl_sq and its payload verdicts
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_txq_sva (
    input logic clk,
    input logic rst_n,
    input logic [5:0] write_ptr,
    input logic [5:0] read_ptr,
    input logic [6:0] count,
    input logic in_valid,
    input logic in_retx,
    input logic queue_pop,
    input logic head_drop,
    input logic head_retx,
    input logic handed,
    input logic frame_done,
    input logic [1:0] frames_open,
    input logic verdict_push,
    input logic verdict_room,
    input logic verdict_valid,
    input logic verdict_drop,
    input logic beat_valid,
    input logic beat_taken,
    input logic beat_passed,
    input logic txb_valid,
    input logic [63:0] entry_live,
    input logic [7:0] verdict_live,
    input logic [3:0] verdict_fill,
    input logic [1:0] frame_live
);

  // The entry tags follow the store
  a_tags_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) count[5:0] == write_ptr - read_ptr);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> count < 7'd64);

  // Only retransmissions are dropped, and a dropped one never reaches the header builder
  a_drop_retx_only :
  assert property (@(posedge clk) disable iff (!rst_n) head_drop |-> head_retx);

  a_drop_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) head_drop |-> !handed);

  a_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !(head_drop && handed));

  // Frames in the header builder
  a_frames_bound :
  assert property (@(posedge clk) disable iff (!rst_n) frames_open <= 2'd2);

  a_frames_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> frames_open != 2'd0);

  a_frames_limit :
  assert property (@(posedge clk) disable iff (!rst_n) handed |-> frames_open < 2'd2);

  // The probe sees exactly the packets still held here
  a_entries_live :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(entry_live) == count);

  a_verdicts_live :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(verdict_live) == verdict_fill);

  a_frames_live :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(frame_live) == frames_open);

  // Verdicts and payload beats
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_push |-> verdict_room);

  a_beat_needs_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> verdict_valid);

  a_discarded_beat_held_back :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid && verdict_drop |-> !txb_valid);

  a_passed_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) beat_passed |-> beat_taken && beat_valid);

  // A new retransmission in the queue, a drop and a discarded read are all reached
  c_retx_queued :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_retx);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) head_drop && queue_pop);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) beat_taken && verdict_drop);

endmodule

bind vdl_sq_txq vdl_sq_txq_sva u_vdl_sq_txq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .write_ptr(write_ptr),
    .read_ptr(read_ptr),
    .count(count),
    .in_valid(in_valid),
    .in_retx(in_retx),
    .queue_pop(queue_pop),
    .head_drop(head_drop),
    .head_retx(entry_retx[read_ptr]),
    .handed(handed),
    .frame_done(frame_done),
    .frames_open(frames_open),
    .verdict_push(queue_pop && head_segs != 2'd0),
    .verdict_room(verdict_in_ready),
    .verdict_valid(verdict_valid),
    .verdict_drop(verdict_drop),
    .beat_valid(dma_sq_pl_rd_valid),
    .beat_taken(beat_take),
    .beat_passed(sq_txb_pl_rd_valid && txb_sq_pl_rd_ready),
    .txb_valid(sq_txb_pl_rd_valid),
    .entry_live(entry_live),
    .verdict_live(verdict_live),
    .verdict_fill(verdict_fill),
    .frame_live(frame_live)
);
