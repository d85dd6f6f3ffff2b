// Checker for the share of a waiting QP in vdl_rxo_hold
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxo_hold_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic [  9:0] in_qpn,
    input logic         in_ready,
    input logic         out_valid,
    input logic         out_ready,
    input logic         out_drop,
    input logic         take_held,
    input logic         hold_push,
    input logic         cut,
    input logic         head_drop,
    input logic         head_go,
    input logic [  4:0] head_waits,
    input logic [  4:0] owner_waits,
    input logic [  4:0] all_waits,
    input logic [  8:0] chunks_after,
    input logic         owned,
    input logic [  9:0] owner,
    input logic [  5:0] held_count,
    input logic [  8:0] held_chunks,
    input logic [ 15:0] slot_busy,
    input logic [ 15:0] slot_wait,
    input logic [159:0] slot_qpns
);

  localparam int NUM_SLOT = 16;
  localparam int SLOTS_MAX = 8;
  localparam int WAIT_LIMIT = 12;
  localparam int CHUNK_LIMIT = 176;
  localparam int HOLD_DEPTH = 32;

  // Waiting slots of each slot's QP
  int waits_of[NUM_SLOT];

  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      waits_of[slot] = 0;
      for (int other = 0; other < NUM_SLOT; other++)
      if (slot_busy[other] && slot_wait[other] && slot_qpns[other*10+:10] == slot_qpns[slot*10+:10])
        waits_of[slot]++;
    end
  end

  generate
    for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_share
      a_share :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_busy[slot] && slot_wait[slot] |-> waits_of[slot] <= SLOTS_MAX);
    end
  endgenerate

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> int'(chunks_after) <= CHUNK_LIMIT);

  // A QP that already waits joins the waiting slots only within the share of all waiting QPs
  a_shared_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_go && out_ready && !take_held && head_waits != 0 |-> int'(all_waits) < WAIT_LIMIT &&
      int'(chunks_after) <= CHUNK_LIMIT);

  a_shared_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_held && !cut && owner_waits != 0 |-> int'(all_waits) < WAIT_LIMIT);

  a_held_chunks :
  assert property (@(posedge clk) disable iff (!rst_n) !owned |-> held_chunks == '0);

  a_hold_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held_count) <= HOLD_DEPTH);

  a_owned_count :
  assert property (@(posedge clk) disable iff (!rst_n) owned == (held_count != 0));

  // A packet of the owner never passes the ones it holds
  a_owner_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && owned && in_qpn == owner |-> hold_push || out_drop);

  // Held packets are passed on as drops only once their owner was cut off
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) take_held && out_drop |-> cut);

  a_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_drop && !take_held |-> head_drop);

  c_hold_push :
  cover property (@(posedge clk) hold_push);

  c_take_held :
  cover property (@(posedge clk) take_held && out_ready);

  c_shared_full :
  cover property (@(posedge clk) in_valid && head_waits != 0 && int'(head_waits) < 4 &&
                  int'(all_waits) >= WAIT_LIMIT);

  c_drop :
  cover property (@(posedge clk) out_valid && out_ready && out_drop);

endmodule

bind vdl_rxo_hold vdl_rxo_hold_sva u_vdl_rxo_hold_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_qpn      (in_qpn),
    .in_ready    (in_ready),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_drop    (out_drop),
    .take_held   (take_held),
    .hold_push   (hold_push),
    .cut         (cut),
    .head_drop   (head_drop),
    .head_go     (head_go),
    .head_waits  (head_waits),
    .owner_waits (owner_waits),
    .all_waits   (all_waits),
    .chunks_after(chunks_after),
    .owned       (owned),
    .owner       (owner),
    .held_count  (held_count),
    .held_chunks (held_chunks),
    .slot_busy   (slot_busy),
    .slot_wait   (slot_wait),
    .slot_qpns   (slot_qpns)
);
