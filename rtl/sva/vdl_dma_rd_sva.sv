// Checker for vdl_dma_rd quotas
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_rd_sva #(
    parameter [ 4*6-1:0] TAG_BASE  = 24'd0,
    parameter [ 4*7-1:0] TAG_COUNT = 28'd0,
    parameter [4*11-1:0] ROB_SIZE  = 44'd0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] grant,
    input logic        alloc_valid,
    input logic [ 5:0] alloc_id,
    input logic [ 6:0] alloc_beats_m1,
    input logic [27:0] free_tags,
    input logic [43:0] free_beats
);

  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_client
      localparam logic [6:0] FIRST_ID = {1'b0, TAG_BASE[client*6+:6]};
      localparam logic [6:0] ID_COUNT = TAG_COUNT[client*7+:7];
      localparam logic [10:0] RING_SIZE = ROB_SIZE[client*11+:11];

      // Quotas
      a_tags_within_quota :
      assert property (@(posedge clk) disable iff (!rst_n) free_tags[client*7+:7] <= ID_COUNT);

      a_beats_within_quota :
      assert property (@(posedge clk) disable iff (!rst_n) free_beats[client*11+:11] <= RING_SIZE);

      a_grant_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[client] |-> free_tags[client*7+:7] != 0 &&
          {4'd0, alloc_beats_m1} < free_beats[client*11+:11]);

      // ARID range
      a_id_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[client] |-> {1'b0, alloc_id} - FIRST_ID < ID_COUNT);
    end
  endgenerate

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && alloc_valid == |grant);

  a_request_size :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_beats_m1 <= 7'd64);

endmodule

bind vdl_dma_rd vdl_dma_rd_sva #(
    .TAG_BASE (TAG_BASE),
    .TAG_COUNT(TAG_COUNT),
    .ROB_SIZE (ROB_SIZE)
) u_vdl_dma_rd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .alloc_valid(alloc_valid),
    .alloc_id(alloc_id),
    .alloc_beats_m1(alloc_beats_m1),
    .free_tags({
      g_client[3].free_tags, g_client[2].free_tags, g_client[1].free_tags, g_client[0].free_tags
    }),
    .free_beats({
      g_client[3].free_beats, g_client[2].free_beats, g_client[1].free_beats, g_client[0].free_beats
    })
);
