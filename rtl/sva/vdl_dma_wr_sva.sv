// Checker for the vdl_dma_wr numbering and response tracking
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_wr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        accept,
    input logic [15:0] seq,
    input logic [15:0] done_seq,
    input logic        bq_push,
    input logic        bq_in_ready,
    input logic        b_valid_s1,
    input logic        bq_out_valid,
    input logic        err_push,
    input logic        err_in_ready,
    input logic        err_valid,
    input logic        pack_emit,
    input logic        pack_last_out,
    input logic [ 6:0] pack_in_left
);

  // Numbering
  a_seq_steps :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> seq == $past(
      seq
  ) + {15'd0, $past(
      accept
  )});

  // Writes not yet complete sit in the command queue, the response queue or the response stage.
  // A failed write whose error request is still queued holds the count back further, up to the
  // open limit and the one write accepted while the limit flag settles.
  a_done_behind_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !err_valid |-> seq - done_seq <= 16'd69);

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq - done_seq <= 16'd1025);

  // Response tracking
  a_bq_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> bq_in_ready);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_s1 |-> bq_out_valid);

  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready);

  // Every input beat is used by the last output beat of a write.
  a_pack_consumed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_emit && pack_last_out |-> pack_in_left <= 7'd1);

endmodule

bind vdl_dma_wr vdl_dma_wr_sva u_vdl_dma_wr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept       (accept),
    .seq          (seq),
    .done_seq     (done_seq),
    .bq_push      (bq_push),
    .bq_in_ready  (bq_in_ready),
    .b_valid_s1   (b_valid_s1),
    .bq_out_valid (bq_out_valid),
    .err_push     (err_push),
    .err_in_ready (err_in_ready),
    .err_valid    (err_head_valid),
    .pack_emit    (u_pack.emit),
    .pack_last_out(u_pack.last_out),
    .pack_in_left (u_pack.in_left)
);
