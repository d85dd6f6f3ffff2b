// Checker for the op order of vdl_rxo_ingress
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxo_ingress_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        accept_i0,
    input logic [ 3:0] slot_next,
    input logic [ 9:0] pkt_qpn,
    input logic [ 7:0] pkt_opcode,
    input logic        pkt_drop,
    input logic        opq_valid,
    input logic        opq_ready,
    input logic [ 3:0] opq_slot,
    input logic        slot_free_valid,
    input logic [ 3:0] slot_free,
    input logic [15:0] slot_stale,
    input logic        restart_valid,
    input logic [ 9:0] restart_qpn,
    input logic        mpt_req_valid,
    input logic [ 7:0] mpt_req_tag,
    input logic [ 9:0] mpt_req_qpn
);

  // Our own record of each slot: its QPN, its arrival number and whether it has gone to its op.
  // READ responses (opcodes 0x0D to 0x10) and packets dropped for their QP's share take no op
  // and are left out of the order.
  localparam int NUM_SLOT = 16;

  logic [NUM_SLOT-1:0] live;
  logic [NUM_SLOT-1:0] ordered;
  logic [NUM_SLOT-1:0] gone;
  logic [9:0] qpn[NUM_SLOT];
  logic [31:0] arrival[NUM_SLOT];
  logic [31:0] count;

  wire take = opq_valid && opq_ready;
  wire response = pkt_opcode >= 8'h0D && pkt_opcode <= 8'h10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      ordered <= '0;
      gone <= '0;
      count <= '0;
    end else begin
      if (slot_free_valid) live[slot_free] <= 1'b0;
      if (take) gone[opq_slot] <= 1'b1;
      if (accept_i0) begin
        live[slot_next] <= 1'b1;
        ordered[slot_next] <= !response && !pkt_drop;
        gone[slot_next] <= 1'b0;
        qpn[slot_next] <= pkt_qpn;
        arrival[slot_next] <= count;
        count <= count + 1;
      end
    end
  end

  // Slots that arrived before the taken one and have not gone yet, and those of its QP. A slot
  // of a reset connection may be overtaken by the new connection's packets.
  logic [NUM_SLOT-1:0] passed;
  logic [NUM_SLOT-1:0] overtaken;
  logic [NUM_SLOT-1:0] qpn_match;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      passed[slot] = live[slot] && ordered[slot] && !gone[slot] && ordered[opq_slot] &&
          arrival[slot] < arrival[opq_slot];
      overtaken[slot] = passed[slot] && !slot_stale[slot] && qpn[slot] == qpn[opq_slot];
      qpn_match[slot] = qpn[slot] == restart_qpn;
    end
  end

  a_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> overtaken == '0);

  a_take_live :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> live[opq_slot] && !gone[opq_slot]);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_i0 |-> !live[slot_next]);

  a_free_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid |-> gone[slot_free] || (take && opq_slot == slot_free));

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      opq_valid && !opq_ready |=> opq_valid && $stable(
      opq_slot
  ));

  // Every slot of a QP that was busy at its reset is stale from the next cycle on
  a_reset_marks :
  assert property (@(posedge clk) disable iff (!rst_n) restart_valid |=> (slot_stale | ~$past(
      live & ~gone & qpn_match
  )) == '1);

  // Translations carry their own slot's QPN
  a_mpt_req_own_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_req_valid |-> live[mpt_req_tag[3:0]] && qpn[mpt_req_tag[3:0]] == mpt_req_qpn);

  // A request that passes an earlier one of another QP
  c_pass_other_qp :
  cover property (@(posedge clk) take && passed != '0);

endmodule

bind vdl_rxo_ingress vdl_rxo_ingress_sva u_vdl_rxo_ingress_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .accept_i0      (accept_i0),
    .slot_next      (slot_next),
    .pkt_qpn        (pkt_qpn),
    .pkt_opcode     (pkt_opcode),
    .pkt_drop       (pkt_drop),
    .opq_valid      (opq_valid),
    .opq_ready      (opq_ready),
    .opq_slot       (opq_slot),
    .slot_free_valid(slot_free_valid),
    .slot_free      (slot_free),
    .slot_stale     (slot_stale),
    .restart_valid  (restart_valid),
    .restart_qpn    (restart_qpn),
    .mpt_req_valid  (mpt_req_valid),
    .mpt_req_tag    (mpt_req_tag),
    .mpt_req_qpn    (mpt_req_qpn)
);
