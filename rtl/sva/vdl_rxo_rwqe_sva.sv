// Checker for vdl_rxo_rwqe
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxo_rwqe_sva #(
    parameter NUM_PARK = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                send_valid,
    input logic                send_ready,
    input logic [         3:0] send_slot,
    input logic                rwqe_valid,
    input logic                rwqe_ready,
    input logic [        63:0] rwqe_addr,
    input logic [         7:0] rwqe_tag,
    input logic                rwqe_rd_valid,
    input logic [         7:0] rwqe_rd_tag,
    input logic [NUM_PARK-1:0] park_valid,
    input logic [NUM_PARK-1:0] ready_vec,
    input logic                from_park,
    input logic [NUM_PARK-1:0] park_gone,
    input logic                cache_fill,
    input logic [NUM_PARK-1:0] need_vec,
    input logic                need_advance,
    input logic [         3:0] need_index,
    input logic [         3:0] ready_index
);

  // Handshakes
  a_send_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && !send_ready |=> send_valid && $stable(send_slot));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_valid && !rwqe_ready |=> rwqe_valid && $stable(rwqe_addr));

  // Reads in flight
  // Every read belongs to a parked entry, so no more than one per entry is ever open and none is
  // answered without a request.
  logic [4:0] reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_open <= '0;
    else reads_open <= reads_open + (rwqe_valid && rwqe_ready) - rwqe_rd_valid;
  end

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rwqe_rd_valid |-> reads_open != 0);

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= NUM_PARK);

  a_read_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open != 0 |-> park_valid != 0);

  // Reads come back in any order, so each return must name an entry whose read is open.
  logic [NUM_PARK-1:0] tag_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open <= '0;
    end else begin
      if (rwqe_rd_valid) tag_open[rwqe_rd_tag[3:0]] <= 1'b0;
      if (rwqe_valid && rwqe_ready) tag_open[rwqe_tag[3:0]] <= 1'b1;
    end
  end

  a_read_tag_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_rd_valid |-> rwqe_rd_tag < NUM_PARK && tag_open[rwqe_rd_tag[3:0]]);

  a_read_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_valid && rwqe_ready |-> !tag_open[rwqe_tag[3:0]] ||
      (rwqe_rd_valid && rwqe_rd_tag == rwqe_tag));

  // A read of a SEND of a reset connection never fills the cache
  a_stale_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_rd_valid && park_gone[rwqe_rd_tag[3:0]] |-> !cache_fill);

  // An entry leaves only when it is finished and the oldest of its QP
  a_leave_ready :
  assert property (@(posedge clk) disable iff (!rst_n) from_park |-> ready_vec != 0);

  // Turns. An entry that waits to read its WQE, or to leave, sees at most 15 others go first.
  logic [4:0] passed_need [NUM_PARK];
  logic [4:0] passed_ready[NUM_PARK];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_PARK; entry++) begin
        passed_need[entry]  <= '0;
        passed_ready[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_PARK; entry++) begin
        if (!need_vec[entry]) passed_need[entry] <= '0;
        else if (need_advance && need_index != entry)
          passed_need[entry] <= passed_need[entry] + 1'b1;
        if (!ready_vec[entry]) passed_ready[entry] <= '0;
        else if (from_park && ready_index != entry)
          passed_ready[entry] <= passed_ready[entry] + 1'b1;
      end
    end
  end

  generate
    for (genvar entry = 0; entry < NUM_PARK; entry++) begin : g_turns
      a_need_turn :
      assert property (@(posedge clk) disable iff (!rst_n) passed_need[entry] < NUM_PARK);

      a_ready_turn :
      assert property (@(posedge clk) disable iff (!rst_n) passed_ready[entry] < NUM_PARK);
    end
  endgenerate

endmodule

bind vdl_rxo_rwqe vdl_rxo_rwqe_sva #(
    .NUM_PARK(NUM_PARK)
) u_vdl_rxo_rwqe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .send_valid(send_valid),
    .send_ready(send_ready),
    .send_slot(send_slot),
    .rwqe_valid(rwqe_valid),
    .rwqe_ready(rwqe_ready),
    .rwqe_addr(rwqe_addr),
    .rwqe_tag(rwqe_tag),
    .rwqe_rd_valid(rwqe_rd_valid),
    .rwqe_rd_tag(rwqe_rd_tag),
    .park_valid(park_valid),
    .ready_vec(ready_vec),
    .from_park(from_park),
    .park_gone(park_gone),
    .cache_fill(cache_fill),
    .need_vec(need_vec),
    .need_advance(need_advance),
    .need_index(need_index),
    .ready_index(ready_index)
);
