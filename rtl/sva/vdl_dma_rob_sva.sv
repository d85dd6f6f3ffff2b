// Checker for the vdl_dma_rob ARID table and queues
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_rob_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        alloc_valid,
    input logic [ 5:0] alloc_id,
    input logic        r_valid_s0,
    input logic [ 5:0] r_id_s0,
    input logic        ret_valid,
    input logic        ret_last,
    input logic [ 5:0] ret_id,
    input logic [63:0] id_done,
    input logic [63:0] id_err,
    input logic        err_valid,
    input logic        err_ready,
    input logic [ 5:0] err_id,
    input logic        err_push,
    input logic        err_in_ready,
    input logic [ 3:0] out_push,
    input logic [ 3:0] out_in_ready
);

  // ARIDs in use, from grant to the read of their last beat
  logic [63:0] in_use;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= 64'd0;
    end else begin
      if (alloc_valid) in_use[alloc_id] <= 1'b1;
      if (ret_valid && ret_last) in_use[ret_id] <= 1'b0;
    end
  end

  a_alloc_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !in_use[alloc_id]);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_s0 |-> in_use[r_id_s0] && !id_done[r_id_s0]);

  a_return_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> in_use[ret_id] && id_done[ret_id]);

  // A failed request goes back to its client only after its error request has left
  logic [63:0] reported;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported <= 64'd0;
    end else begin
      if (alloc_valid) reported[alloc_id] <= 1'b0;
      if (err_valid && err_ready) reported[err_id] <= 1'b1;
    end
  end

  a_error_before_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && id_err[ret_id] |-> reported[ret_id]);

  // Queues never overflow
  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_in_ready) == 4'd0);

endmodule

bind vdl_dma_rob vdl_dma_rob_sva u_vdl_dma_rob_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_id(alloc_id),
    .r_valid_s0(r_valid_s0),
    .r_id_s0(r_id_s0),
    .ret_valid(ret_valid),
    .ret_last(ret_last),
    .ret_id(ret_id),
    .id_done(id_done),
    .id_err(id_err),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .err_id(err_id),
    .err_push(err_push),
    .err_in_ready(err_in_ready),
    .out_push({
      g_client[3].out_push, g_client[2].out_push, g_client[1].out_push, g_client[0].out_push
    }),
    .out_in_ready({
      g_client[3].out_in_ready,
      g_client[2].out_in_ready,
      g_client[1].out_in_ready,
      g_client[0].out_in_ready
    })
);
