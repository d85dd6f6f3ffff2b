// Checker for vdl_rxp_buf, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxp_buf_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] free_count,
    input logic       pop,
    input logic       alloc_request,
    input logic       beat_valid,
    input logic       beat_first,
    input logic       more_wanted,
    input logic       drop_valid,
    input logic [4:0] drop_count,
    input logic       splice_valid,
    input logic [4:0] splice_count,
    input logic       read_pending,
    input logic       out_in_ready,
    input logic       wr_en,
    input logic [9:0] wr_addr,
    input logic       read_issue,
    input logic [9:0] read_addr
);

  // Chunk accounting
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= 9'd256);

  a_pop_has_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> free_count != '0);

  a_one_allocator :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_request |-> beat_valid && beat_first);

  a_frame_chunks_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_first |-> !more_wanted || !pop || alloc_request);

  a_returns_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drop_valid |-> drop_count != '0 && drop_count <= 5'd16) and
      (splice_valid |-> splice_count != '0 && splice_count <= 5'd16));

  // Reads never overrun the output queue, and never meet a write to the same beat
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_in_ready);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && read_issue |-> wr_addr != read_addr);

endmodule

bind vdl_rxp_buf vdl_rxp_buf_sva u_vdl_rxp_buf_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_count   (free_count),
    .pop          (pop),
    .alloc_request(alloc_request),
    .beat_valid   (beat_valid),
    .beat_first   (beat_first),
    .more_wanted  (more_wanted),
    .drop_valid   (drop_valid),
    .drop_count   (drop_count),
    .splice_valid (splice_valid),
    .splice_count (splice_count),
    .read_pending (read_pending),
    .out_in_ready (out_in_ready),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .read_issue   (read_issue),
    .read_addr    ({read_chunk, read_sub})
);
