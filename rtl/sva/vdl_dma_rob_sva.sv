// Checker for the vdl_dma_rob ARID and entry tables and queues
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_rob_sva #(
    parameter [4*7-1:0] ENTRY_BASE  = 28'd0,
    parameter [4*7-1:0] ENTRY_COUNT = 28'd0,
    parameter [    3:0] BY_TAG      = 4'd0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         alloc_valid,
    input logic [  5:0] alloc_id,
    input logic [  6:0] alloc_entry,
    input logic         r_valid_s0,
    input logic [  5:0] r_id_s0,
    input logic [  6:0] write_entry,
    input logic         free_id_valid,
    input logic [  5:0] free_id,
    input logic         ret_valid,
    input logic         ret_last,
    input logic [  6:0] ret_entry,
    input logic [127:0] entry_done,
    input logic [127:0] entry_err,
    input logic         err_valid,
    input logic         err_ready,
    input logic         err_pop,
    input logic [  6:0] err_entry,
    input logic         err_push,
    input logic         err_in_ready,
    input logic [  3:0] ret_grant,
    input logic [  3:0] out_push,
    input logic [  3:0] out_in_ready
);

  // ARIDs in use, from grant to their last beat
  logic [63:0] id_in_use;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_in_use <= 64'd0;
    end else begin
      if (alloc_valid) id_in_use[alloc_id] <= 1'b1;
      if (free_id_valid) id_in_use[free_id] <= 1'b0;
    end
  end

  a_alloc_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !id_in_use[alloc_id]);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_s0 |-> id_in_use[r_id_s0]);

  // Entries in use, from grant to the read of their last beat
  logic [127:0] entry_in_use;
  logic [127:0] entry_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_in_use  <= 128'd0;
      entry_written <= 128'd0;
    end else begin
      if (alloc_valid) begin
        entry_in_use[alloc_entry]  <= 1'b1;
        entry_written[alloc_entry] <= 1'b0;
      end
      if (free_id_valid) entry_written[write_entry] <= 1'b1;
      if (ret_valid && ret_last) entry_in_use[ret_entry] <= 1'b0;
    end
  end

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !entry_in_use[alloc_entry]);

  a_entry_written_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_s0 |-> entry_in_use[write_entry] && !entry_written[write_entry] &&
      !entry_done[write_entry]);

  a_return_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> entry_in_use[ret_entry] && entry_written[ret_entry] && entry_done[ret_entry]);

  a_one_return :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_grant));

  // A returned entry belongs to the client it goes to
  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_client
      localparam logic [6:0] FIRST_ENTRY = ENTRY_BASE[client*7+:7];
      localparam logic [6:0] ENTRIES = ENTRY_COUNT[client*7+:7];

      a_entry_of_client :
      assert property (@(posedge clk) disable iff (!rst_n)
          ret_grant[client] |-> ret_entry - FIRST_ENTRY < ENTRIES);

      if (BY_TAG[client]) begin : g_by_tag
        c_passed :
        cover property (@(posedge clk) disable iff (!rst_n)
            ret_grant[client] && (entry_in_use[FIRST_ENTRY+:ENTRIES] &
            ~entry_done[FIRST_ENTRY+:ENTRIES]) != 0);
      end
    end
  endgenerate

  // A failed request goes back to its client only after its error request has left, or was
  // dropped because its QP was reset
  logic [127:0] reported;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported <= 128'd0;
    end else begin
      if (alloc_valid) reported[alloc_entry] <= 1'b0;
      if (err_pop) reported[err_entry] <= 1'b1;
    end
  end

  a_error_before_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid && entry_err[ret_entry] |-> reported[ret_entry]);

  // Queues never overflow
  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_in_ready) == 4'd0);

endmodule

bind vdl_dma_rob vdl_dma_rob_sva #(
    .ENTRY_BASE (ENTRY_BASE),
    .ENTRY_COUNT(ENTRY_COUNT),
    .BY_TAG     (BY_TAG)
) u_vdl_dma_rob_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_id(alloc_id),
    .alloc_entry(alloc_entry),
    .r_valid_s0(r_valid_s0),
    .r_id_s0(r_id_s0),
    .write_entry(write_entry),
    .free_id_valid(free_id_valid),
    .free_id(free_id),
    .ret_valid(ret_valid),
    .ret_last(ret_last),
    .ret_entry(ret_entry),
    .entry_done(entry_done),
    .entry_err(entry_err),
    .err_valid(err_valid),
    .err_ready(err_ready),
    .err_pop(err_pop),
    .err_entry(err_entry),
    .err_push(err_push),
    .err_in_ready(err_in_ready),
    .ret_grant(ret_grant),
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
