// Checker for the vdl_dma ports
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_dma_sva (
    input logic          clk,
    input logic          rst_n,
    // AXI
    input logic          m_axi_arvalid,
    input logic          m_axi_arready,
    input logic [  63:0] m_axi_araddr,
    input logic [   7:0] m_axi_arlen,
    input logic [   5:0] m_axi_arid,
    input logic [   2:0] m_axi_arsize,
    input logic [   1:0] m_axi_arburst,
    input logic          m_axi_rready,
    input logic          m_axi_awvalid,
    input logic          m_axi_awready,
    input logic [  63:0] m_axi_awaddr,
    input logic [   7:0] m_axi_awlen,
    input logic [   2:0] m_axi_awsize,
    input logic [   1:0] m_axi_awburst,
    input logic          m_axi_wvalid,
    input logic          m_axi_wready,
    input logic [ 511:0] m_axi_wdata,
    input logic [  63:0] m_axi_wstrb,
    input logic          m_axi_wlast,
    input logic          m_axi_bready,
    // Read clients, packed WQE, payload, receive WQE, page list
    input logic [   3:0] req_valid,
    input logic [   3:0] req_ready,
    input logic [  51:0] req_len,
    input logic [ 255:0] req_addr,
    input logic [  39:0] req_qpn,
    input logic [   3:0] rd_valid,
    input logic [   3:0] rd_ready,
    input logic [   3:0] rd_first,
    input logic [   3:0] rd_last,
    input logic [   3:0] rd_err,
    input logic [  31:0] rd_tag,
    input logic [2047:0] rd_data,
    // Write clients, packed placement, CQE
    input logic [   1:0] wr_valid,
    input logic [   1:0] wr_ready,
    input logic [  25:0] wr_len,
    input logic [ 127:0] wr_addr,
    input logic [  19:0] wr_qpn,
    input logic [   1:0] wr_data_valid,
    input logic [   1:0] wr_data_ready,
    input logic [   1:0] wr_data_last,
    input logic [1023:0] wr_data,
    // Errors
    input logic          err_valid,
    input logic          err_ready,
    input logic [   9:0] err_qpn,
    input logic [   3:0] err_cause,
    // QP reset
    input logic          qp_reset,
    input logic [   9:0] qp_reset_qpn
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
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready &&
      req_ready == 0 && rd_valid == 0 && wr_ready == 0 && wr_data_ready == 0 && !err_valid);

  // AXI address channels
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arid}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[5:0] == 0 && m_axi_arlen < 64 &&
      {1'b0, m_axi_araddr[11:6]} + m_axi_arlen[6:0] < 64 && m_axi_arsize == 3'd6 &&
      m_axi_arburst == 2'b01);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[5:0] == 0 && m_axi_awlen < 64 &&
      {1'b0, m_axi_awaddr[11:6]} + m_axi_awlen[6:0] < 64 && m_axi_awsize == 3'd6 &&
      m_axi_awburst == 2'b01);

  // AXI write data
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != 0);

  // Client handshakes
  genvar client;
  generate
    for (client = 0; client < 4; client = client + 1) begin : g_read
      a_request_held :
      assume property (@(posedge clk) disable iff (!rst_n)
          req_valid[client] && !req_ready[client] |=> req_valid[client] && $stable(
          {req_addr[client*64+:64], req_len[client*13+:13]}
      ));

      a_request_length :
      assume property (@(posedge clk) disable iff (!rst_n)
          req_valid[client] |-> req_len[client*13+:13] >= 1 && req_len[client*13+:13] <= 4096);

      // Receive WQE and page-list reads are returned by tag, one beat each
      if (client >= 2) begin : g_by_tag
        a_request_one_line :
        assume property (@(posedge clk) disable iff (!rst_n)
            req_valid[client] |-> {7'd0, req_addr[client*64+:6]} + req_len[client*13+:13] <= 13'd64);

        a_return_one_beat :
        assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[client] |-> rd_first[client] && rd_last[client]);
      end

      a_return_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_valid[client] && !rd_ready[client] |=> rd_valid[client] && $stable(
          {
            rd_data[client*512+:512],
            rd_first[client],
            rd_last[client],
            rd_err[client],
            rd_tag[client*8+:8]
          }
      ));
    end

    for (client = 0; client < 2; client = client + 1) begin : g_write
      a_request_held :
      assume property (@(posedge clk) disable iff (!rst_n)
          wr_valid[client] && !wr_ready[client] |=> wr_valid[client] && $stable(
          {wr_addr[client*64+:64], wr_len[client*13+:13]}
      ));

      a_request_length :
      assume property (@(posedge clk) disable iff (!rst_n)
          wr_valid[client] |-> wr_len[client*13+:13] >= 1 && wr_len[client*13+:13] <= 4096);

      a_data_held :
      assume property (@(posedge clk) disable iff (!rst_n)
          wr_data_valid[client] && !wr_data_ready[client] |=> wr_data_valid[client] && $stable(
          {wr_data[client*512+:512], wr_data_last[client]}
      ));
    end
  endgenerate

  a_one_write_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_ready[0] && wr_ready[1]));

  // Error requests
  // A request not taken stays, unless a reset of its QP withdraws it.
  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready && !(qp_reset && qp_reset_qpn == err_qpn) |=> err_valid && $stable(
      err_qpn
  ));

  // After a QP reset every transfer of the QP in flight belongs to the old connection, so no
  // error request of the QP may be shown until a new transfer of it has been taken. A transfer
  // taken in the cycle of the reset is an old one.
  logic [1023:0] quiet;
  integer client_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1024'd0;
    end else begin
      for (client_index = 0; client_index < 4; client_index = client_index + 1)
      if (req_valid[client_index] && req_ready[client_index])
        quiet[req_qpn[client_index*10+:10]] <= 1'b0;
      for (client_index = 0; client_index < 2; client_index = client_index + 1)
      if (wr_valid[client_index] && wr_ready[client_index])
        quiet[wr_qpn[client_index*10+:10]] <= 1'b0;
      if (qp_reset) quiet[qp_reset_qpn] <= 1'b1;
    end
  end

  a_no_report_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> !quiet[err_qpn]);

  c_reset_with_error_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready && qp_reset && qp_reset_qpn == err_qpn);

  a_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_cause == 4'd7);

endmodule

bind vdl_dma vdl_dma_sva u_vdl_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arid(m_axi_arid),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rready(m_axi_rready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bready(m_axi_bready),
    .req_valid({mpt_dma_pgl_valid, rxo_dma_rwqe_valid, sq_dma_pl_valid, sq_dma_wqe_valid}),
    .req_ready({dma_mpt_pgl_ready, dma_rxo_rwqe_ready, dma_sq_pl_ready, dma_sq_wqe_ready}),
    .req_len({mpt_dma_pgl_len, rxo_dma_rwqe_len, sq_dma_pl_len, sq_dma_wqe_len}),
    .req_addr({mpt_dma_pgl_addr, rxo_dma_rwqe_addr, sq_dma_pl_addr, sq_dma_wqe_addr}),
    .req_qpn({mpt_dma_pgl_qpn, rxo_dma_rwqe_qpn, sq_dma_pl_qpn, sq_dma_wqe_qpn}),
    .rd_valid({
      dma_mpt_pgl_rd_valid, dma_rxo_rwqe_rd_valid, dma_txb_pl_rd_valid, dma_sq_wqe_rd_valid
    }),
    .rd_ready({
      mpt_dma_pgl_rd_ready, rxo_dma_rwqe_rd_ready, txb_dma_pl_rd_ready, sq_dma_wqe_rd_ready
    }),
    .rd_first({
      dma_mpt_pgl_rd_first, dma_rxo_rwqe_rd_first, dma_txb_pl_rd_first, dma_sq_wqe_rd_first
    }),
    .rd_last({dma_mpt_pgl_rd_last, dma_rxo_rwqe_rd_last, dma_txb_pl_rd_last, dma_sq_wqe_rd_last}),
    .rd_err({dma_mpt_pgl_rd_err, dma_rxo_rwqe_rd_err, dma_txb_pl_rd_err, dma_sq_wqe_rd_err}),
    .rd_tag({dma_mpt_pgl_rd_tag, dma_rxo_rwqe_rd_tag, dma_txb_pl_rd_tag, dma_sq_wqe_rd_tag}),
    .rd_data({dma_mpt_pgl_rd_data, dma_rxo_rwqe_rd_data, dma_txb_pl_rd_data, dma_sq_wqe_rd_data}),
    .wr_valid({host_dma_cw_valid, rxo_dma_pw_valid}),
    .wr_ready({dma_host_cw_ready, dma_rxo_pw_ready}),
    .wr_len({host_dma_cw_len, rxo_dma_pw_len}),
    .wr_addr({host_dma_cw_addr, rxo_dma_pw_addr}),
    .wr_qpn({host_dma_cw_qpn, rxo_dma_pw_qpn}),
    .wr_data_valid({host_dma_cw_data_valid, rxo_dma_pw_data_valid}),
    .wr_data_ready({dma_host_cw_data_ready, dma_rxo_pw_data_ready}),
    .wr_data_last({host_dma_cw_data_last, rxo_dma_pw_data_last}),
    .wr_data({host_dma_cw_data, rxo_dma_pw_data}),
    .err_valid(dma_ctx_err_valid),
    .err_ready(ctx_dma_err_ready),
    .err_qpn(dma_ctx_err_qpn),
    .err_cause(dma_ctx_err_cause),
    .qp_reset(qp_reset),
    .qp_reset_qpn(host_qp_wr_qpn)
);
