// Checker for the vdl_host ports
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_host_sva (
    input logic         clk,
    input logic         rst_n,
    // AXI4-Lite
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    // Maintenance client
    input logic         ctx_init_done,
    input logic         host_ctx_req_valid,
    input logic         ctx_host_req_ready,
    input logic [  9:0] host_ctx_req_qpn,
    input logic [  3:0] host_ctx_req_op,
    input logic [255:0] host_ctx_req_arg,
    input logic         ctx_host_rsp_valid,
    input logic         host_mpt_wr_valid,
    input logic         mpt_host_wr_done,
    input logic         host_qp_wr_valid,
    input logic [  9:0] host_qp_wr_qpn,
    input logic [  7:0] host_qp_wr_mask,
    input logic [  2:0] host_qp_wr_state,
    // Doorbells
    input logic         host_sq_db_valid,
    input logic         sq_host_db_ready,
    input logic [ 25:0] host_sq_db,
    input logic         host_rxo_db_valid,
    input logic         rxo_host_db_ready,
    input logic [ 25:0] host_rxo_db,
    // Completions
    input logic         sq_host_cqe_valid,
    input logic         host_sq_cqe_ready,
    input logic [  9:0] sq_host_cqe_qpn,
    input logic         rxo_host_cqe_valid,
    input logic         host_rxo_cqe_ready,
    input logic [  9:0] rxo_host_cqe_qpn,
    input logic         host_ctx_err_valid,
    input logic         ctx_host_err_ready,
    input logic [ 13:0] host_ctx_err,
    input logic         host_dma_cw_valid,
    input logic         dma_host_cw_ready,
    input logic [ 63:0] host_dma_cw_addr,
    input logic [ 12:0] host_dma_cw_len,
    input logic [  9:0] host_dma_cw_qpn,
    input logic         host_dma_cw_data_valid,
    input logic         dma_host_cw_data_ready,
    input logic [511:0] host_dma_cw_data,
    input logic         host_dma_cw_data_last,
    input logic         host_obs_rd_valid,
    input logic         obs_host_rd_done
);

  // Reset
  // A reset held from time zero has no falling edge in simulation, so the check starts once a
  // falling edge or a clock in reset was seen.
  logic reset_applied;

  initial reset_applied = 1'b0;

  always @(negedge rst_n or posedge clk) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !host_ctx_req_valid && !host_mpt_wr_valid && !host_sq_db_valid && !host_rxo_db_valid &&
      !host_sq_cqe_ready && !host_rxo_cqe_ready && !host_ctx_err_valid && !host_dma_cw_valid &&
      !host_dma_cw_data_valid && !host_obs_rd_valid);

  // AXI4-Lite responses
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready == s_axil_wready && (!s_axil_awready || s_axil_awvalid && s_axil_wvalid));

  a_ar_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> s_axil_arvalid);

  // Maintenance client, one command at a time
  logic [1:0] ctx_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_outstanding <= 2'd0;
    else
      ctx_outstanding <= ctx_outstanding + (host_ctx_req_valid && ctx_host_req_ready) -
          ctx_host_rsp_valid;
  end

  a_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctx_req_valid && !ctx_host_req_ready |=> host_ctx_req_valid && $stable(
      {host_ctx_req_qpn, host_ctx_req_op, host_ctx_req_arg}
  ));

  a_ctx_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_outstanding <= 2'd1 && !(host_ctx_req_valid && ctx_outstanding != 2'd0));

  a_ctx_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) host_ctx_req_valid |-> ctx_init_done);

  a_mpt_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) host_mpt_wr_valid |-> ctx_init_done);

  logic region_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) region_waiting <= 1'b0;
    else if (host_mpt_wr_valid) region_waiting <= 1'b1;
    else if (mpt_host_wr_done) region_waiting <= 1'b0;
  end

  a_region_one :
  assert property (@(posedge clk) disable iff (!rst_n) host_mpt_wr_valid |-> !region_waiting);

  a_region_done :
  assume property (@(posedge clk) disable iff (!rst_n) mpt_host_wr_done |-> region_waiting);

  // Doorbells
  a_sq_db_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_sq_db_valid && !sq_host_db_ready |=> host_sq_db_valid && $stable(
      host_sq_db
  ));

  a_rxo_db_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rxo_db_valid && !rxo_host_db_ready |=> host_rxo_db_valid && $stable(
      host_rxo_db
  ));

  // The table write of a move to RESET restarts both rings. Doorbells of the QP queued before
  // the command have been taken by then and later ones are not yet queued, so none of them
  // can wait at a FIFO head in that cycle.
  a_reset_doorbells_gone :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_qp_wr_valid && host_qp_wr_mask[0] && host_qp_wr_state == 3'd0 |->
      !(host_sq_db_valid && host_sq_db[25:16] == host_qp_wr_qpn) &&
      !(host_rxo_db_valid && host_rxo_db[25:16] == host_qp_wr_qpn));

  // CQE writes
  a_cw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_cw_valid && !dma_host_cw_ready |=> host_dma_cw_valid && $stable(
      {host_dma_cw_addr, host_dma_cw_len, host_dma_cw_qpn}
  ));

  a_cw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_cw_valid |-> host_dma_cw_len == 13'd32 && host_dma_cw_addr[4:0] == 5'd0);

  a_cw_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_cw_data_valid && !dma_host_cw_data_ready |=> host_dma_cw_data_valid && $stable(
      {host_dma_cw_data, host_dma_cw_data_last}
  ));

  a_cw_data_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_cw_data_valid |-> host_dma_cw_data_last && host_dma_cw_data[511:256] == 0);

  // An overflow request not taken stays, unless a reset of its QP withdraws it.
  logic qp_reset;

  assign qp_reset = host_qp_wr_valid && host_qp_wr_mask[0] && host_qp_wr_state == 3'd0;

  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctx_err_valid && !ctx_host_err_ready &&
      !(qp_reset && host_qp_wr_qpn == host_ctx_err[13:4]) |=> host_ctx_err_valid && $stable(
      host_ctx_err
  ));

  // Every CQE of a QP in the CQ path is written before the table write of its reset, so an
  // overflow request of the QP after that write is one of the old connection, unless a CQE of
  // the QP has come in since.
  logic [1023:0] quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1024'd0;
    end else begin
      if (sq_host_cqe_valid && host_sq_cqe_ready) quiet[sq_host_cqe_qpn] <= 1'b0;
      if (rxo_host_cqe_valid && host_rxo_cqe_ready) quiet[rxo_host_cqe_qpn] <= 1'b0;
      if (qp_reset) quiet[host_qp_wr_qpn] <= 1'b1;
    end
  end

  a_no_overflow_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_ctx_err_valid |-> !quiet[host_ctx_err[13:4]]);

  // Completion sources are held by their senders
  a_sq_cqe_ready :
  assert property (@(posedge clk) disable iff (!rst_n) host_sq_cqe_ready |-> sq_host_cqe_valid);

  a_rxo_cqe_ready :
  assert property (@(posedge clk) disable iff (!rst_n) host_rxo_cqe_ready |-> rxo_host_cqe_valid);

  // Counter reads, one at a time
  logic counter_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) counter_waiting <= 1'b0;
    else if (host_obs_rd_valid) counter_waiting <= 1'b1;
    else if (obs_host_rd_done) counter_waiting <= 1'b0;
  end

  a_counter_one :
  assert property (@(posedge clk) disable iff (!rst_n) host_obs_rd_valid |-> !counter_waiting);

endmodule

bind vdl_host vdl_host_sva u_vdl_host_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .ctx_init_done(ctx_init_done),
    .host_ctx_req_valid(host_ctx_req_valid),
    .ctx_host_req_ready(ctx_host_req_ready),
    .host_ctx_req_qpn(host_ctx_req_qpn),
    .host_ctx_req_op(host_ctx_req_op),
    .host_ctx_req_arg(host_ctx_req_arg),
    .ctx_host_rsp_valid(ctx_host_rsp_valid),
    .host_mpt_wr_valid(host_mpt_wr_valid),
    .mpt_host_wr_done(mpt_host_wr_done),
    .host_qp_wr_valid(host_qp_wr_valid),
    .host_qp_wr_qpn(host_qp_wr_qpn),
    .host_qp_wr_mask(host_qp_wr_mask),
    .host_qp_wr_state(host_qp_wr_arg[66:64]),
    .host_sq_db_valid(host_sq_db_valid),
    .sq_host_db_ready(sq_host_db_ready),
    .host_sq_db({host_sq_db_qpn, host_sq_db_pi}),
    .host_rxo_db_valid(host_rxo_db_valid),
    .rxo_host_db_ready(rxo_host_db_ready),
    .host_rxo_db({host_rxo_db_qpn, host_rxo_db_pi}),
    .sq_host_cqe_valid(sq_host_cqe_valid),
    .host_sq_cqe_ready(host_sq_cqe_ready),
    .rxo_host_cqe_valid(rxo_host_cqe_valid),
    .host_rxo_cqe_ready(host_rxo_cqe_ready),
    .sq_host_cqe_qpn(sq_host_cqe_qpn),
    .rxo_host_cqe_qpn(rxo_host_cqe_qpn),
    .host_ctx_err_valid(host_ctx_err_valid),
    .ctx_host_err_ready(ctx_host_err_ready),
    .host_ctx_err({host_ctx_err_qpn, host_ctx_err_cause}),
    .host_dma_cw_valid(host_dma_cw_valid),
    .dma_host_cw_ready(dma_host_cw_ready),
    .host_dma_cw_addr(host_dma_cw_addr),
    .host_dma_cw_len(host_dma_cw_len),
    .host_dma_cw_qpn(host_dma_cw_qpn),
    .host_dma_cw_data_valid(host_dma_cw_data_valid),
    .dma_host_cw_data_ready(dma_host_cw_data_ready),
    .host_dma_cw_data(host_dma_cw_data),
    .host_dma_cw_data_last(host_dma_cw_data_last),
    .host_obs_rd_valid(host_obs_rd_valid),
    .obs_host_rd_done(obs_host_rd_done)
);
