// Share of the receive slots and buffer for QPs that wait on their own translations or receive
// WQEs. Each cycle we count the waiting slots of the QP at the head of the descriptor queue, of
// the QP that owns the hold queue and of all QPs together. A QP past its own share, or a waiting
// QP once all waiting QPs are past theirs, has its later packets moved into the hold queue, in
// arrival order and with their payload left in the buffer, so the descriptor queue does not stop
// for it. Held packets go to the slots first once their QP is back under its share, and a packet
// of a QP in a long wait that cannot be held is passed on marked for a drop.
module vdl_rxo_hold (
    clk,
    rst_n,
    in_valid,
    in_qpn,
    in_pay_len,
    in_data,
    in_ready,
    out_valid,
    out_data,
    out_drop,
    out_ready,
    slot_busy,
    slot_wait,
    slot_long,
    slot_qpns,
    slot_chunks,
    upd_valid,
    upd_qpn,
    upd_to_error,
    reset_valid,
    reset_qpn
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter DATA_W = 64;

  input wire clk;
  input wire rst_n;

  // Descriptor queue head
  input wire in_valid;
  input wire [VDL_QPN_W-1:0] in_qpn;
  input wire [VDL_DMA_LEN_W-1:0] in_pay_len;
  input wire [DATA_W-1:0] in_data;
  output wire in_ready;

  // Next packet for the slots
  output wire out_valid;
  output wire [DATA_W-1:0] out_data;
  output wire out_drop;
  input wire out_ready;

  // Slot table
  input wire [RXO_NUM_SLOT-1:0] slot_busy;
  input wire [RXO_NUM_SLOT-1:0] slot_wait;
  input wire [RXO_NUM_SLOT-1:0] slot_long;
  input wire [RXO_NUM_SLOT*VDL_QPN_W-1:0] slot_qpns;
  input wire [RXO_NUM_SLOT*RXO_CHUNK_W-1:0] slot_chunks;

  // Moves to ERROR and RESET
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire upd_to_error;
  input wire reset_valid;
  input wire [VDL_QPN_W-1:0] reset_qpn;

  localparam COUNT_W = RXO_SLOT_W + 1;
  localparam [RXO_HOLD_ADDR_W:0] HOLD_FULL = RXO_HOLD_DEPTH;
  localparam [COUNT_W-1:0] WAIT_LIMIT = RXO_WAIT_SLOTS;
  localparam [RXO_CHUNK_SUM_W-1:0] CHUNK_LIMIT = RXO_WAIT_CHUNKS;

  integer slot;

  // Hold queue owner and fill
  reg [VDL_QPN_W-1:0] owner;
  wire owned;
  reg [RXO_HOLD_ADDR_W:0] held_count;
  reg [RXO_CHUNK_SUM_W-1:0] held_chunks;
  reg cut;

  // Waiting slots of the head's QP, of the owner and of every QP
  reg [COUNT_W-1:0] head_waits;
  reg [COUNT_W-1:0] owner_waits;
  reg [COUNT_W-1:0] all_waits;
  reg [COUNT_W-1:0] free_slots;
  reg [RXO_CHUNK_SUM_W-1:0] wait_chunks;
  reg head_long;

  always @(*) begin
    head_waits  = {COUNT_W{1'b0}};
    owner_waits = {COUNT_W{1'b0}};
    all_waits   = {COUNT_W{1'b0}};
    free_slots  = {COUNT_W{1'b0}};
    wait_chunks = {RXO_CHUNK_SUM_W{1'b0}};
    head_long   = 1'b0;
    for (slot = 0; slot < RXO_NUM_SLOT; slot = slot + 1) begin
      free_slots = free_slots + {{(COUNT_W - 1) {1'b0}}, !slot_busy[slot]};
      if (slot_busy[slot] && slot_wait[slot]) begin
        all_waits = all_waits + 1'b1;
        wait_chunks = wait_chunks +
            {{(RXO_CHUNK_SUM_W - RXO_CHUNK_W) {1'b0}}, slot_chunks[slot*RXO_CHUNK_W+:RXO_CHUNK_W]};
        if (slot_qpns[slot*VDL_QPN_W+:VDL_QPN_W] == in_qpn) begin
          head_waits = head_waits + 1'b1;
          if (slot_long[slot]) head_long = 1'b1;
        end
        if (slot_qpns[slot*VDL_QPN_W+:VDL_QPN_W] == owner) owner_waits = owner_waits + 1'b1;
      end
    end
  end

  // Share of one QP
  function under_share;
    input [COUNT_W-1:0] waits;
    input [COUNT_W-1:0] free;
    begin
      under_share = waits < RXO_QP_SLOTS || (waits < RXO_QP_SLOTS_MAX && free > RXO_SLOTS_SHARED);
    end
  endfunction

  // Hold queue
  wire hold_valid;
  wire hold_in_ready;
  wire [DATA_W-1:0] hold_data;
  wire [RXO_CHUNK_W-1:0] hold_head_chunks;
  wire [RXO_CHUNK_W-1:0] in_chunks;
  wire hold_push;
  wire hold_pop;

  // Decision
  wire take_held;
  wire owner_room;
  wire head_owned;
  wire head_waiting;
  wire shared_full;
  wire head_over;
  wire head_to_hold;
  wire head_shut_out;
  wire [RXO_CHUNK_SUM_W-1:0] chunks_after;
  wire room;
  wire head_drop;
  wire head_go;
  wire [VDL_QPN_W-1:0] cut_qpn;
  wire cut_set;

  assign owned = held_count != {(RXO_HOLD_ADDR_W + 1) {1'b0}};
  assign in_chunks = rxo_chunks(in_pay_len);

  // A QP with nothing waiting always takes a free slot, because many QPs that each wait for one
  // translation is the normal state under misses, and turning them away would drop them. Only a
  // QP that already waits is held to the share of all waiting QPs.
  assign owner_room = under_share(owner_waits, free_slots) &&
      (owner_waits == {COUNT_W{1'b0}} || all_waits < WAIT_LIMIT);
  assign take_held = hold_valid && (cut || owner_room);
  assign head_owned = owned && in_qpn == owner;
  assign head_waiting = head_waits != {COUNT_W{1'b0}};
  assign shared_full = all_waits >= WAIT_LIMIT || chunks_after > CHUNK_LIMIT;
  assign head_over = !under_share(head_waits, free_slots) || (head_waiting && shared_full);
  assign head_to_hold = in_valid && !cut && (head_owned || (head_over && !owned));
  assign head_shut_out = in_valid && head_over && owned && !head_owned;

  assign chunks_after = wait_chunks + held_chunks +
      {{(RXO_CHUNK_SUM_W - RXO_CHUNK_W) {1'b0}}, in_chunks};
  assign room = held_count != HOLD_FULL && chunks_after <= CHUNK_LIMIT;

  // Without room the head waits while its QP is under its share or its wait is short, because
  // then it is held up only briefly. In a long wait over its share it is dropped, because it
  // would otherwise wait on the QP's own reads with every other QP behind it. The packets of an
  // owner that went to ERROR or RESET are all dropped, so none of them outlives the connection.
  assign head_drop = (in_valid && head_owned && cut) ||
      (head_to_hold && !room && head_over && head_long) || (head_shut_out && head_long);
  assign head_go = in_valid && !head_owned && !head_over;

  assign hold_push = head_to_hold && room && hold_in_ready;
  assign hold_pop = take_held && out_ready;

  assign out_valid = take_held || head_go || head_drop;
  assign out_data = take_held ? hold_data : in_data;
  assign out_drop = take_held ? cut : head_drop;
  assign in_ready = hold_push || (!take_held && (head_go || head_drop) && out_ready);

  // Owner cut off
  assign cut_qpn = owned ? owner : in_qpn;
  assign cut_set = (owned || hold_push) &&
      ((upd_valid && upd_to_error && upd_qpn == cut_qpn) || (reset_valid && reset_qpn == cut_qpn));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner       <= {VDL_QPN_W{1'b0}};
      held_count  <= {(RXO_HOLD_ADDR_W + 1) {1'b0}};
      held_chunks <= {RXO_CHUNK_SUM_W{1'b0}};
      cut         <= 1'b0;
    end else begin
      if (hold_push) owner <= in_qpn;
      held_count <= held_count + {{RXO_HOLD_ADDR_W{1'b0}}, hold_push} -
          {{RXO_HOLD_ADDR_W{1'b0}}, hold_pop};
      held_chunks <= held_chunks +
          (hold_push ? {{(RXO_CHUNK_SUM_W - RXO_CHUNK_W) {1'b0}}, in_chunks} :
                       {RXO_CHUNK_SUM_W{1'b0}}) -
          (hold_pop ? {{(RXO_CHUNK_SUM_W - RXO_CHUNK_W) {1'b0}}, hold_head_chunks} :
                      {RXO_CHUNK_SUM_W{1'b0}});
      if (cut_set) cut <= 1'b1;
      else if (!owned) cut <= 1'b0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the fill is kept in held_count
  vdl_fifo_ram #(
      .WIDTH (DATA_W + RXO_CHUNK_W),
      .DEPTH (RXO_HOLD_DEPTH),
      .ADDR_W(RXO_HOLD_ADDR_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_push),
      .in_ready (hold_in_ready),
      .in_data  ({in_chunks, in_data}),
      .out_valid(hold_valid),
      .out_ready(hold_pop),
      .out_data ({hold_head_chunks, hold_data}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
