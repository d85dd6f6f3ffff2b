// Checker for the retransmission steps and cursor of vdl_sq_retx
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_retx_sva #(
    parameter NUM_QP = 1024,
    parameter QPN_W  = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [4:0] motion,
    input logic lookup_push,
    input logic lookup_room,
    input logic looking_push,
    input logic looking_room,
    input logic looking_valid,
    input logic found_valid,
    input logic reread_push,
    input logic reread_room,
    input logic prep_push,
    input logic prep_room,
    input logic release_s1,
    input logic refetch_s1,
    input logic [NUM_QP-1:0] used_0_vec,
    input logic [NUM_QP-1:0] used_1_vec,
    input logic [NUM_QP-1:0] stored_0_vec,
    input logic [NUM_QP-1:0] stored_1_vec,
    input logic [NUM_QP-1:0] op_vec,
    input logic [NUM_QP-1:0] op_slot_vec,
    input logic [NUM_QP-1:0] front_vec,
    input logic [NUM_QP-1:0] front_slot_vec,
    input logic [NUM_QP-1:0] rows_1_vec,
    input logic [NUM_QP-1:0] rows_2_vec,
    input logic [NUM_QP-1:0] error_vec,
    input logic resent_valid,
    input logic [QPN_W-1:0] resent_qpn,
    input logic offer_valid,
    input logic [QPN_W-1:0] offer_qpn
);

  // Queues without backpressure
  a_lookup_queue :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_push |-> lookup_room);

  a_looking_queue :
  assert property (@(posedge clk) disable iff (!rst_n) looking_push |-> looking_room);

  a_found_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) found_valid |-> looking_valid);

  a_reread_queue :
  assert property (@(posedge clk) disable iff (!rst_n) reread_push |-> reread_room);

  a_prep_queue :
  assert property (@(posedge clk) disable iff (!rst_n) prep_push |-> prep_room);

  a_motion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) motion <= 5'd16);

  a_one_read_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(release_s1 && refetch_s1));

  // Slot flags
  a_stored_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((stored_0_vec & ~used_0_vec) | (stored_1_vec & ~used_1_vec)) == '0);

  a_op_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_vec & ~((op_slot_vec & used_1_vec) | (~op_slot_vec & used_0_vec))) == '0);

  a_front_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (front_vec & ~((front_slot_vec & stored_1_vec) | (~front_slot_vec & stored_0_vec))) == '0);

  // At most two rows per QP, and none free for a step in preparation past the second
  wire [NUM_QP-1:0] rows_vec = rows_1_vec | rows_2_vec;

  a_rows_count :
  assert property (@(posedge clk) disable iff (!rst_n) (rows_1_vec & rows_2_vec) == '0);

  a_front_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) (front_vec & rows_2_vec) == '0);

  // Only an offered step is resent, or one whose offer the QP's error dropped while its op was
  // under way
  a_resent_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      resent_valid |-> rows_vec[resent_qpn] || error_vec[resent_qpn]);

  c_resent_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      resent_valid && !rows_vec[resent_qpn]);

  a_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid |-> rows_vec[offer_qpn]);

endmodule

bind vdl_sq_retx vdl_sq_retx_sva #(
    .NUM_QP(VDL_NUM_QP),
    .QPN_W (VDL_QPN_W)
) u_vdl_sq_retx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .motion(motion),
    .lookup_push(op_hit),
    .lookup_room(lookup_in_ready),
    .looking_push(lookup_take),
    .looking_room(looking_in_ready),
    .looking_valid(looking_out_valid),
    .found_valid(found_valid),
    .reread_push(release_reread),
    .reread_room(reread_in_ready),
    .prep_push(prep_push),
    .prep_room(prep_in_ready),
    .release_s1(release_s1),
    .refetch_s1(refetch_s1),
    .used_0_vec(used_0_vec),
    .used_1_vec(used_1_vec),
    .stored_0_vec(stored_0_vec),
    .stored_1_vec(stored_1_vec),
    .op_vec(op_vec),
    .op_slot_vec(op_slot_vec),
    .front_vec(front_vec),
    .front_slot_vec(front_slot_vec),
    .rows_1_vec(rows_1_vec),
    .rows_2_vec(rows_2_vec),
    .error_vec(error_vec),
    .resent_valid(resent_valid),
    .resent_qpn(resent_qpn),
    .offer_valid(offer_valid),
    .offer_qpn(offer_qpn)
);
