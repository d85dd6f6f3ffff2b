// Checker for vdl_dma_rd quotas
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_rd_sva #(
    parameter [ 4*6-1:0] ID_BASE     = 24'd0,
    parameter [ 4*7-1:0] ID_COUNT    = 28'd0,
    parameter [ 4*7-1:0] ENTRY_BASE  = 28'd0,
    parameter [ 4*7-1:0] ENTRY_COUNT = 28'd0,
    parameter [     3:0] BY_TAG      = 4'd0,
    parameter [4*11-1:0] ROB_SIZE    = 44'd0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] grant,
    input logic [ 3:0] hold_valid,
    input logic        alloc_valid,
    input logic [ 5:0] alloc_id,
    input logic [ 6:0] alloc_entry,
    input logic [ 6:0] alloc_beats_m1,
    input logic [63:0] id_free,
    input logic        free_id_valid,
    input logic [ 5:0] free_id,
    input logic [27:0] free_entries,
    input logic [43:0] free_beats
);

  // ARIDs of each client in use, their peak and the cycles a request waited for one
  logic [3:0][ 6:0] ids_used;
  logic [3:0][ 6:0] ids_peak;
  logic [3:0][31:0] id_waits;

  function automatic logic [1:0] client_of(input logic [5:0] id);
    client_of = 2'd0;
    for (int client = 1; client < 4; client++) begin
      if (id >= ID_BASE[client*6+:6]) client_of = client[1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ids_used <= '0;
      ids_peak <= '0;
      id_waits <= '0;
    end else begin
      for (int client = 0; client < 4; client++) begin
        ids_used[client] <= ids_used[client] + 7'(alloc_valid && client_of(
            alloc_id
        ) == 2'(client)) - 7'(free_id_valid && client_of(
            free_id
        ) == 2'(client));
        if (ids_used[client] > ids_peak[client]) ids_peak[client] <= ids_used[client];
        if (hold_valid[client] && ids_used[client] == ID_COUNT[client*7+:7])
          id_waits[client] <= id_waits[client] + 1'b1;
      end
    end
  end

  // The peaks are printed at the end of a simulation, to size the ARID ranges.
  final
    $display(
        "%m: ARIDs used at peak %0d/%0d/%0d/%0d, cycles waiting for one %0d/%0d/%0d/%0d",
        ids_peak[0],
        ids_peak[1],
        ids_peak[2],
        ids_peak[3],
        id_waits[0],
        id_waits[1],
        id_waits[2],
        id_waits[3]
    );

  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_client
      localparam logic [6:0] FIRST_ID = {1'b0, ID_BASE[client*6+:6]};
      localparam logic [6:0] IDS = ID_COUNT[client*7+:7];
      localparam logic [6:0] FIRST_ENTRY = ENTRY_BASE[client*7+:7];
      localparam logic [6:0] ENTRIES = ENTRY_COUNT[client*7+:7];
      localparam logic [10:0] RING_SIZE = ROB_SIZE[client*11+:11];

      // ARID range and entries
      a_id_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[client] |-> {1'b0, alloc_id} - FIRST_ID < IDS && id_free[alloc_id]);

      a_ids_within_quota :
      assert property (@(posedge clk) disable iff (!rst_n) ids_used[client] <= IDS);

      a_entry_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[client] |-> alloc_entry - FIRST_ENTRY < ENTRIES);

      c_ids_full :
      cover property (@(posedge clk) disable iff (!rst_n) ids_used[client] == IDS);

      if (!BY_TAG[client]) begin : g_order
        // Quotas
        a_entries_within_quota :
        assert property (@(posedge clk) disable iff (!rst_n) free_entries[client*7+:7] <= ENTRIES);

        a_beats_within_quota :
        assert property (@(posedge clk) disable iff (!rst_n)
            free_beats[client*11+:11] <= RING_SIZE);

        a_grant_fits :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[client] |-> free_entries[client*7+:7] != 0 &&
            {4'd0, alloc_beats_m1} < free_beats[client*11+:11]);
      end else begin : g_by_tag
        a_grant_one_beat :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[client] |-> alloc_beats_m1 == 7'd0);
      end
    end
  endgenerate

  a_freed_id_used :
  assert property (@(posedge clk) disable iff (!rst_n) free_id_valid |-> !id_free[free_id]);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && alloc_valid == |grant);

  a_request_size :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_beats_m1 <= 7'd64);

endmodule

bind vdl_dma_rd vdl_dma_rd_sva #(
    .ID_BASE    (ID_BASE),
    .ID_COUNT   (ID_COUNT),
    .ENTRY_BASE (ENTRY_BASE),
    .ENTRY_COUNT(ENTRY_COUNT),
    .BY_TAG     (BY_TAG),
    .ROB_SIZE   (ROB_SIZE)
) u_vdl_dma_rd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .hold_valid(hold_valid),
    .alloc_valid(alloc_valid),
    .alloc_id(alloc_id),
    .alloc_entry(alloc_entry),
    .alloc_beats_m1(alloc_beats_m1),
    .id_free(id_free),
    .free_id_valid(free_id_valid),
    .free_id(free_id),
    // Only the WQE fetch and payload clients keep counts.
    .free_entries({7'd0, 7'd0, g_client[1].g_order.free_entries, g_client[0].g_order.free_entries}),
    .free_beats({11'd0, 11'd0, g_client[1].g_order.free_beats, g_client[0].g_order.free_beats})
);
