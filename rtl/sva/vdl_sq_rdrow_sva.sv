// Checker for the READ-response rows of vdl_sq_issue across a reset of their QP or a rewrite
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_sq_rdrow_sva #(
    parameter NUM_QP = 1024,
    parameter QPN_W  = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rdclear_valid,
    input logic [ QPN_W-1:0] rdclear_qpn,
    input logic              rdrow_wr_en,
    input logic [ QPN_W-1:0] rdrow_wr_qpn,
    input logic [NUM_QP-1:0] rdresp_vec,
    input logic [NUM_QP-1:0] rdclear_vec,
    input logic [NUM_QP-1:0] rdresp_fresh_vec,
    input logic              flip_now
);

  // Cycles a row of a reset QP may still be offered. It waits only for the retraction of rows
  // ahead of it, at most one per READ job, and for cycles taken by READ-response results.
  localparam int BOUND = 128;

  a_clear_has_row :
  assert property (@(posedge clk) disable iff (!rst_n) (rdclear_vec & ~rdresp_vec) == '0);

  // The last reset is followed until its QP writes a new row, which then belongs to the QP's
  // next connection.
  logic watch;
  logic [QPN_W-1:0] watch_qpn;
  logic [7:0] watch_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch <= 1'b0;
      watch_qpn <= '0;
      watch_age <= '0;
    end else if (rdclear_valid) begin
      watch <= 1'b1;
      watch_qpn <= rdclear_qpn;
      watch_age <= '0;
    end else if (watch) begin
      if (rdrow_wr_en && rdrow_wr_qpn == watch_qpn) watch <= 1'b0;
      if (watch_age != 8'hFF) watch_age <= watch_age + 8'd1;
    end
  end

  a_no_row_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch && watch_age >= 8'(BOUND) |-> !rdresp_vec[watch_qpn]);

  c_row_retracted_at_reset :
  cover property (@(posedge clk) rdclear_vec != '0);

  // No row offered before a region rewrite is left once the rows ahead of it were withdrawn,
  // so the rewrite never waits on a QP that is not sending. Rows come from a translation
  // answered at most two cycles before they are written.
  logic [7:0] flip_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flip_age <= 8'hFF;
    else if (flip_now) flip_age <= '0;
    else if (flip_age != 8'hFF) flip_age <= flip_age + 8'd1;
  end

  a_no_old_row_after_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_age >= 8'(BOUND) |-> (rdresp_vec & ~rdresp_fresh_vec) == '0);

  c_old_row_at_rewrite :
  cover property (@(posedge clk) flip_age == 8'd2 && (rdresp_vec & ~rdresp_fresh_vec) != '0);

endmodule

bind vdl_sq_issue vdl_sq_rdrow_sva #(
    .NUM_QP(VDL_NUM_QP),
    .QPN_W (VDL_QPN_W)
) u_vdl_sq_rdrow_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rdclear_valid(rdclear_valid),
    .rdclear_qpn(rdclear_qpn),
    .rdrow_wr_en(rdrow_wr_en),
    .rdrow_wr_qpn(rdrow_wr_qpn),
    .rdresp_vec(rdresp_vec),
    .rdclear_vec(rdclear_vec),
    .rdresp_fresh_vec(rdresp_fresh_vec),
    .flip_now(flip_now)
);
