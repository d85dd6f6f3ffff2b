// Checker for vdl_sched
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sched_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          enable,
    input logic          sched_sq_grant_valid,
    input logic          sched_loss_ack_grant,
    input logic          loss_sched_ack_req,
    input logic          grant_any,
    input logic [   9:0] grant_qpn,
    input logic [1023:0] held_vec,
    input logic [1023:0] pacer_vec,
    input logic [   3:0] outstanding,
    input logic          charge_valid,
    input logic          release_valid,
    input logic [   9:0] release_qpn,
    input logic          grant_read,
    input logic [1023:0] positive_vec,
    input logic [1023:0] usable_vec,
    input logic [1023:0] round_start_vec,
    input logic          decide,
    input logic [   7:0] stalled,
    input logic [   7:0] round_start,
    input logic          sq_sched_room,
    input logic          room,
    input logic          grant_data,
    input logic [   2:0] data_class,
    input logic [   7:0] share_zero,
    input logic [   7:0] guaranteed_set,
    input logic [   7:0] best_set,
    input logic [   7:0] spare_set,
    input logic          use_spare,
    input logic [  63:0] class_share,
    input logic [ 159:0] deficit,
    input logic [ 111:0] reach,
    input logic          refill,
    input logic [   7:0] coming,
    input logic [   7:0] group_kind,
    input logic [   7:0] data_candidates,
    input logic          refill_q,
    input logic [  13:0] refill_multiple,
    input logic [   7:0] refill_set,
    input logic [ 215:0] refill_amount,
    input logic [1023:0] rts_vec,
    input logic [1023:0] busy_vec
);

  // Reset
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !sched_sq_grant_valid &&
      !sched_loss_ack_grant);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sched_sq_grant_valid, sched_loss_ack_grant}
  ));

  // Cadence and gating
  a_one_decision_per_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_sq_grant_valid || sched_loss_ack_grant |=> !sched_sq_grant_valid &&
      !sched_loss_ack_grant);

  a_one_kind_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sched_sq_grant_valid && sched_loss_ack_grant));

  a_grant_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> enable);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sched_loss_ack_grant |-> $past(
      loss_sched_ack_req
  ) && $past(
      enable
  ));

  // Eligibility at the decision
  a_grant_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> !held_vec[grant_qpn]);

  // A pacer bit drops only on a charge, which only a held QP can get, so the bit seen by the
  // search still holds at the decision. The state bit may drop in between, which the context
  // then refuses.
  a_grant_paced :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> pacer_vec[grant_qpn]);

  // Deficit round robin inside a class
  // A QP past its overdraw limit is granted only in the decision that starts its round
  a_grant_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_any |-> usable_vec[grant_qpn] || round_start_vec[grant_qpn]);

  a_read_slot_positive :
  assert property (@(posedge clk) disable iff (!rst_n) grant_read |-> positive_vec[grant_qpn]);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 4'd8);

  // A grant is made only while vdl_sq can run its op at once
  a_grant_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> sq_sched_room);

  // A stalled class neither starts a round nor is chosen
  a_stall_no_round :
  assert property (@(posedge clk) disable iff (!rst_n) (stalled & round_start) == 8'd0);

  c_class_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) decide && |stalled);

  // Classes of share 0 come last, and one that can send never leaves a data slot empty
  a_spare_last :
  assert property (@(posedge clk) disable iff (!rst_n) grant_data && share_zero[data_class] |->
                   guaranteed_set == 8'd0 && best_set == 8'd0);

  a_spare_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && room && use_spare && spare_set != 8'd0 && !loss_sched_ack_req |-> grant_any);

  c_spare_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_data && share_zero[data_class]);

  // Class refill
  // The reach bits follow the deficit and the share of the cycle before, so they are checked
  // while the share stands.
  genvar class_index;
  generate
    for (class_index = 0; class_index < 8; class_index = class_index + 1) begin : g_reach
      logic signed [19:0] class_deficit;
      logic [7:0] share;
      logic [13:0] expected;

      assign class_deficit = deficit[class_index*20+:20];
      assign share = class_share[class_index*8+:8];

      always_comb begin
        for (int k = 0; k < 14; k++)
        expected[k] = 34'(signed'({1'b0, share})) * (34'sd64 <<< k) + 34'(class_deficit) > 0;
      end

      a_reach_exact :
      assert property (@(posedge clk) disable iff (!rst_n) $stable(
          class_share
      ) |-> reach[class_index*14+:14] == expected);
    end
  endgenerate

  // A refill with no class of its group in flight always has a class to grant, and its
  // multiple is a single power of two
  a_refill_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && refill && (coming & group_kind) == 8'd0 |-> data_candidates != 8'd0);

  a_refill_multiple :
  assert property (@(posedge clk) disable iff (!rst_n) refill_q |-> $onehot0(refill_multiple));

  c_refill_multiple :
  cover property (@(posedge clk) disable iff (!rst_n) refill_q && refill_multiple >= 14'd64);

  // The reach bits of a decision come from the shares of the cycle before it, and its refill is
  // added in the cycle after it, so the amount must use the shares of two cycles back even
  // when CLASS_CFG was written in between.
  logic [63:0] share_one_back;
  logic [63:0] share_two_back;

  always @(posedge clk) begin
    share_one_back <= class_share;
    share_two_back <= share_one_back;
  end

  genvar amount_index;
  generate
    for (amount_index = 0; amount_index < 8; amount_index = amount_index + 1) begin : g_amount
      logic [26:0] expected;

      assign expected = refill_q && refill_set[amount_index] ?
          (27'(share_two_back[amount_index*8+:8]) * 27'(refill_multiple)) << 6 : 27'd0;

      a_refill_amount :
      assert property (@(posedge clk) disable iff (!rst_n)
          refill_amount[amount_index*27+:27] == expected);
    end
  endgenerate

  logic [7:0] share_changed;

  always_comb begin
    for (int c = 0; c < 8; c++) share_changed[c] = class_share[c*8+:8] != share_two_back[c*8+:8];
  end

  c_refill_after_share_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      refill_q && (refill_set & share_changed) != 8'd0);

  // A QP out of RTS is never busy. Only a grant decided on the state bits of the cycle before
  // may set the bit for one cycle, and the next cycle clears it.
  logic [1023:0] rts_before;
  logic [1023:0] grant_before;

  always @(posedge clk) begin
    rts_before   <= rts_vec;
    grant_before <= grant_any ? 1024'(1) << grant_qpn : 1024'd0;
  end

  a_busy_in_rts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (busy_vec & ~rts_before & ~grant_before) == 1024'd0);

  // Every charge releases its QP through the pacer three cycles later
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> held_vec[release_qpn]);

  a_release_follows_charge :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> ##3 release_valid);

endmodule

bind vdl_sched vdl_sched_sva u_vdl_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .sched_sq_grant_valid(sched_sq_grant_valid),
    .sched_loss_ack_grant(sched_loss_ack_grant),
    .loss_sched_ack_req(loss_sched_ack_req),
    .grant_any(grant_any),
    .grant_qpn(grant_qpn),
    .held_vec(held_vec),
    .pacer_vec(pacer_vec),
    .outstanding(outstanding),
    .charge_valid(sq_sched_charge_valid),
    .release_valid(release_valid),
    .release_qpn(release_qpn),
    .grant_read(grant_read),
    .positive_vec(positive_vec),
    .usable_vec(usable_vec),
    .round_start_vec(round_start_vec),
    .decide(decide),
    .stalled(stalled),
    .round_start(round_start),
    .sq_sched_room(sq_sched_room),
    .room(room),
    .grant_data(grant_data),
    .data_class(data_class),
    .share_zero(share_zero_q),
    .guaranteed_set(guaranteed_set),
    .best_set(best_set),
    .spare_set(spare_set),
    .use_spare(use_spare),
    .class_share(class_share_q),
    .deficit({
      deficit[7], deficit[6], deficit[5], deficit[4], deficit[3], deficit[2], deficit[1], deficit[0]
    }),
    .reach({reach[7], reach[6], reach[5], reach[4], reach[3], reach[2], reach[1], reach[0]}),
    .refill(refill),
    .coming(coming),
    .group_kind(group_kind),
    .data_candidates(data_candidates),
    .refill_q(refill_q),
    .refill_multiple(refill_multiple),
    .refill_set(refill_set_q),
    .refill_amount({
      refill_amount[7],
      refill_amount[6],
      refill_amount[5],
      refill_amount[4],
      refill_amount[3],
      refill_amount[2],
      refill_amount[1],
      refill_amount[0]
    }),
    .rts_vec(rts_vec),
    .busy_vec(busy_vec)
);
