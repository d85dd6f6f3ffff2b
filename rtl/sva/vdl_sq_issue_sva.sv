// Checkers for stale grants, old-epoch reads and owed results in vdl_sq_issue, and the kick pick
// and busy hold of vdl_sq_main
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_issue_sva (
    input logic clk,
    input logic rst_n,
    input logic op_valid_s1,
    input logic op_stale,
    input logic sq_ctx_req_valid,
    input logic stale_valid,
    input logic grant_pick,
    input logic rsp_valid_s1,
    input logic rsp_stale_s1,
    input logic rsp_ok_s1,
    input logic pl_push,
    input logic refresh_in_ready,
    input logic [6:0] flight_0,
    input logic [6:0] flight_1,
    input logic op_counted,
    input logic result_counted,
    input logic rsp_epoch_s1,
    input logic pl_done_valid,
    input logic [7:0] pl_done_tag,
    input logic epoch_in_ready,
    input logic rsp_new,
    input logic [9:0] rsp_qpn_s1,
    input logic applied_valid,
    input logic [9:0] applied_qpn,
    input logic [1023:0] owed_vec,
    input logic row_wr_en,
    input logic [11:0] row_wr_addr,
    input logic row_wr_epoch,
    input logic mpt_epoch,
    input logic [11:0] op_rd_addr,
    input logic op_retx_engine_s1,
    input logic op_rdresp,
    input logic op_xlated
);

  // Rows sent through the current translation
  // A copy of every row's epoch is kept as a count of region rewrites, so a row answered before
  // two flips is told apart from one answered after them. A translated row that passes its op
  // must have been answered in the current epoch.
  logic [7:0] flips;
  logic epoch_last;
  logic [8:0] row_epoch[4096];
  logic [11:0] op_addr_s1;
  wire [7:0] flips_now = flips + {7'd0, mpt_epoch != epoch_last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flips <= 8'd0;
      epoch_last <= 1'b0;
    end else begin
      flips <= flips_now;
      epoch_last <= mpt_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (row_wr_en) row_epoch[row_wr_addr] <= {row_wr_epoch == mpt_epoch, flips_now};
    if (grant_pick) op_addr_s1 <= op_rd_addr;
  end

  a_sent_row_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s1 && !op_retx_engine_s1 && !op_rdresp && op_xlated && !op_stale |->
      row_epoch[op_addr_s1] == {1'b1, flips_now});

  // One stale grant at a time, and no grant while it waits
  a_stale_alone :
  assert property (@(posedge clk) disable iff (!rst_n) stale_valid |-> !grant_pick);

  a_stale_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_s1 && op_stale |=> !sq_ctx_req_valid);

  // A stale row is never sent
  a_stale_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_s1 && rsp_stale_s1 |-> !rsp_ok_s1 && !pl_push);

  // Queues without backpressure
  a_refresh_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_s1 && rsp_stale_s1 |-> refresh_in_ready);

  a_epoch_room :
  assert property (@(posedge clk) disable iff (!rst_n) op_counted |-> epoch_in_ready);

  // The counts of work in flight never wrap
  a_flight_0_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_0 == 7'd0 |-> !(result_counted && !rsp_epoch_s1) &&
      !(pl_done_valid && !pl_done_tag[6]));

  a_flight_1_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_1 == 7'd0 |-> !(result_counted && rsp_epoch_s1) && !(pl_done_valid && pl_done_tag[6]));

  a_flight_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) flight_0 < 7'd120 && flight_1 < 7'd120);

  // One issued event owed per QP, which the state loop applies before the QP is released
  a_owed_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_s1 && rsp_new |-> !owed_vec[rsp_qpn_s1]);

  a_applied_owed :
  assert property (@(posedge clk) disable iff (!rst_n) applied_valid |-> owed_vec[applied_qpn]);

  c_stale_grant :
  cover property (@(posedge clk) op_valid_s1 && op_stale);

  c_old_reads :
  cover property (@(posedge clk) flight_0 != 7'd0 && flight_1 != 7'd0);

endmodule

bind vdl_sq_issue vdl_sq_issue_sva u_vdl_sq_issue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_s1(op_valid_s1),
    .op_stale(op_stale),
    .sq_ctx_req_valid(sq_ctx_req_valid),
    .stale_valid(stale_valid),
    .grant_pick(grant_pick),
    .rsp_valid_s1(rsp_valid_s1),
    .rsp_stale_s1(rsp_stale_s1),
    .rsp_ok_s1(rsp_ok_s1),
    .pl_push(pl_push),
    .refresh_in_ready(refresh_in_ready),
    .flight_0(flight_0),
    .flight_1(flight_1),
    .op_counted(op_counted),
    .result_counted(result_counted),
    .rsp_epoch_s1(rsp_epoch_s1),
    .pl_done_valid(pl_done_valid),
    .pl_done_tag(pl_done_tag),
    .epoch_in_ready(epoch_in_ready),
    .rsp_new(rsp_new),
    .rsp_qpn_s1(rsp_qpn_s1),
    .applied_valid(applied_valid),
    .applied_qpn(applied_qpn),
    .owed_vec(owed_vec),
    .row_wr_en(row_wr_en),
    .row_wr_addr(row_wr_addr),
    .row_wr_epoch(row_wr_epoch),
    .mpt_epoch(mpt_epoch),
    .op_rd_addr(op_rd_addr),
    .op_retx_engine_s1(op_retx_engine_s1),
    .op_rdresp(op_rdresp),
    .op_xlated(op_xlated)
);

module vdl_sq_main_sva #(
    parameter NUM_QP = 1024,
    parameter QPN_W  = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_QP-1:0] kick_vec,
    input logic kick_found,
    input logic [QPN_W-1:0] kick_qpn,
    input logic [NUM_QP-1:0] busy_vec,
    input logic event_valid_s2,
    input logic [3:0] event_kind_s2,
    input logic [QPN_W-1:0] event_qpn_s2
);

  // The registered pick always names a QP that still waits for its kick
  a_kick_pick_live :
  assert property (@(posedge clk) disable iff (!rst_n) kick_found |-> kick_vec[kick_qpn]);

  // A QP stays busy until its issued event is applied, so no pass in between sees it idle
  a_issued_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid_s2 && event_kind_s2 == 4'd1 |-> busy_vec[event_qpn_s2]);

endmodule

bind vdl_sq_main vdl_sq_main_sva #(
    .NUM_QP(VDL_NUM_QP),
    .QPN_W (VDL_QPN_W)
) u_vdl_sq_main_sva (
    .clk(clk),
    .rst_n(rst_n),
    .kick_vec(kick_vec),
    .kick_found(kick_found),
    .kick_qpn(kick_qpn),
    .busy_vec(busy_vec),
    .event_valid_s2(event_valid_s2),
    .event_kind_s2(event_kind_s2),
    .event_qpn_s2(event_qpn_s2)
);
