// DMA engine: the host memory AXI4 master shared by every unit.
// Reads from four clients are tagged with ARIDs and land in a reorder buffer. The WQE fetch and
// payload clients get their data back in request order, while the receive-WQE and page-list
// clients get each read back as soon as it is complete, named by its tag. Writes from two
// clients are aligned, strobed and split at 4 KB on one AWID, and counted complete as their
// responses return in order. Every read or write error is queued for the context, which moves
// the owning queue pair to error, unless the queue pair was reset after the transfer was taken.
module vdl_dma (
    clk,
    rst_n,
    m_axi_rready,
    m_axi_rvalid,
    m_axi_rlast,
    m_axi_rresp,
    m_axi_rdata,
    m_axi_rid,
    m_axi_arready,
    m_axi_arvalid,
    m_axi_arburst,
    m_axi_arsize,
    m_axi_arlen,
    m_axi_araddr,
    m_axi_arid,
    m_axi_bready,
    m_axi_bvalid,
    m_axi_bresp,
    m_axi_bid,
    m_axi_wready,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_wstrb,
    m_axi_wdata,
    m_axi_awready,
    m_axi_awvalid,
    m_axi_awburst,
    m_axi_awsize,
    m_axi_awlen,
    m_axi_awaddr,
    m_axi_awid,
    dma_ctx_err_valid,
    dma_ctx_err_qpn,
    dma_ctx_err_cause,
    ctx_dma_err_ready,
    sq_dma_wqe_valid,
    sq_dma_wqe_addr,
    sq_dma_wqe_len,
    sq_dma_wqe_qpn,
    sq_dma_wqe_tag,
    dma_sq_wqe_ready,
    dma_sq_wqe_rd_valid,
    dma_sq_wqe_rd_data,
    dma_sq_wqe_rd_first,
    dma_sq_wqe_rd_last,
    dma_sq_wqe_rd_err,
    dma_sq_wqe_rd_tag,
    sq_dma_wqe_rd_ready,
    sq_dma_pl_valid,
    sq_dma_pl_addr,
    sq_dma_pl_len,
    sq_dma_pl_qpn,
    sq_dma_pl_tag,
    dma_sq_pl_ready,
    dma_txb_pl_rd_valid,
    dma_txb_pl_rd_data,
    dma_txb_pl_rd_first,
    dma_txb_pl_rd_last,
    dma_txb_pl_rd_err,
    dma_txb_pl_rd_tag,
    txb_dma_pl_rd_ready,
    rxo_dma_rwqe_valid,
    rxo_dma_rwqe_addr,
    rxo_dma_rwqe_len,
    rxo_dma_rwqe_qpn,
    rxo_dma_rwqe_tag,
    dma_rxo_rwqe_ready,
    dma_rxo_rwqe_rd_valid,
    dma_rxo_rwqe_rd_data,
    dma_rxo_rwqe_rd_first,
    dma_rxo_rwqe_rd_last,
    dma_rxo_rwqe_rd_err,
    dma_rxo_rwqe_rd_tag,
    rxo_dma_rwqe_rd_ready,
    mpt_dma_pgl_valid,
    mpt_dma_pgl_addr,
    mpt_dma_pgl_len,
    mpt_dma_pgl_qpn,
    mpt_dma_pgl_stale,
    mpt_dma_pgl_tag,
    dma_mpt_pgl_ready,
    dma_mpt_pgl_rd_valid,
    dma_mpt_pgl_rd_data,
    dma_mpt_pgl_rd_first,
    dma_mpt_pgl_rd_last,
    dma_mpt_pgl_rd_err,
    dma_mpt_pgl_rd_tag,
    mpt_dma_pgl_rd_ready,
    rxo_dma_pw_valid,
    rxo_dma_pw_addr,
    rxo_dma_pw_len,
    rxo_dma_pw_qpn,
    dma_rxo_pw_ready,
    dma_rxo_pw_seq,
    rxo_dma_pw_data_valid,
    rxo_dma_pw_data,
    rxo_dma_pw_data_last,
    dma_rxo_pw_data_ready,
    host_dma_cw_valid,
    host_dma_cw_addr,
    host_dma_cw_len,
    host_dma_cw_qpn,
    dma_host_cw_ready,
    dma_host_cw_seq,
    host_dma_cw_data_valid,
    host_dma_cw_data,
    host_dma_cw_data_last,
    dma_host_cw_data_ready,
    dma_wr_done_seq,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Top-level ports
  output wire m_axi_rready;
  input wire m_axi_rvalid;
  input wire m_axi_rlast;
  input wire [2-1:0] m_axi_rresp;
  input wire [VDL_DATA_W-1:0] m_axi_rdata;
  input wire [VDL_AXI_ID_W-1:0] m_axi_rid;
  input wire m_axi_arready;
  output wire m_axi_arvalid;
  output wire [2-1:0] m_axi_arburst;
  output wire [3-1:0] m_axi_arsize;
  output wire [VDL_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [VDL_ADDR_W-1:0] m_axi_araddr;
  output wire [VDL_AXI_ID_W-1:0] m_axi_arid;
  output wire m_axi_bready;
  input wire m_axi_bvalid;
  input wire [2-1:0] m_axi_bresp;
  // Every write uses AWID zero, so BID carries nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_AXI_ID_W-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_wready;
  output wire m_axi_wvalid;
  output wire m_axi_wlast;
  output wire [VDL_KEEP_W-1:0] m_axi_wstrb;
  output wire [VDL_DATA_W-1:0] m_axi_wdata;
  input wire m_axi_awready;
  output wire m_axi_awvalid;
  output wire [2-1:0] m_axi_awburst;
  output wire [3-1:0] m_axi_awsize;
  output wire [VDL_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [VDL_ADDR_W-1:0] m_axi_awaddr;
  output wire [VDL_AXI_ID_W-1:0] m_axi_awid;

  // Error requests
  output wire dma_ctx_err_valid;
  output wire [VDL_QPN_W-1:0] dma_ctx_err_qpn;
  output wire [VDL_ST_W-1:0] dma_ctx_err_cause;
  input wire ctx_dma_err_ready;

  // WQE fetch
  input wire sq_dma_wqe_valid;
  input wire [VDL_ADDR_W-1:0] sq_dma_wqe_addr;
  input wire [VDL_DMA_LEN_W-1:0] sq_dma_wqe_len;
  input wire [VDL_QPN_W-1:0] sq_dma_wqe_qpn;
  input wire [VDL_TAG_W-1:0] sq_dma_wqe_tag;
  output wire dma_sq_wqe_ready;
  output wire dma_sq_wqe_rd_valid;
  output wire [VDL_DATA_W-1:0] dma_sq_wqe_rd_data;
  output wire dma_sq_wqe_rd_first;
  output wire dma_sq_wqe_rd_last;
  output wire dma_sq_wqe_rd_err;
  output wire [VDL_TAG_W-1:0] dma_sq_wqe_rd_tag;
  input wire sq_dma_wqe_rd_ready;

  // Payload reads
  input wire sq_dma_pl_valid;
  input wire [VDL_ADDR_W-1:0] sq_dma_pl_addr;
  input wire [VDL_DMA_LEN_W-1:0] sq_dma_pl_len;
  input wire [VDL_QPN_W-1:0] sq_dma_pl_qpn;
  input wire [VDL_TAG_W-1:0] sq_dma_pl_tag;
  output wire dma_sq_pl_ready;
  output wire dma_txb_pl_rd_valid;
  output wire [VDL_DATA_W-1:0] dma_txb_pl_rd_data;
  output wire dma_txb_pl_rd_first;
  output wire dma_txb_pl_rd_last;
  output wire dma_txb_pl_rd_err;
  output wire [VDL_TAG_W-1:0] dma_txb_pl_rd_tag;
  input wire txb_dma_pl_rd_ready;

  // Receive WQE fetch
  input wire rxo_dma_rwqe_valid;
  input wire [VDL_ADDR_W-1:0] rxo_dma_rwqe_addr;
  input wire [VDL_DMA_LEN_W-1:0] rxo_dma_rwqe_len;
  input wire [VDL_QPN_W-1:0] rxo_dma_rwqe_qpn;
  input wire [VDL_TAG_W-1:0] rxo_dma_rwqe_tag;
  output wire dma_rxo_rwqe_ready;
  output wire dma_rxo_rwqe_rd_valid;
  output wire [VDL_DATA_W-1:0] dma_rxo_rwqe_rd_data;
  output wire dma_rxo_rwqe_rd_first;
  output wire dma_rxo_rwqe_rd_last;
  output wire dma_rxo_rwqe_rd_err;
  output wire [VDL_TAG_W-1:0] dma_rxo_rwqe_rd_tag;
  input wire rxo_dma_rwqe_rd_ready;

  // Page-list reads
  input wire mpt_dma_pgl_valid;
  input wire [VDL_ADDR_W-1:0] mpt_dma_pgl_addr;
  input wire [VDL_DMA_LEN_W-1:0] mpt_dma_pgl_len;
  input wire [VDL_QPN_W-1:0] mpt_dma_pgl_qpn;
  input wire mpt_dma_pgl_stale;
  input wire [VDL_TAG_W-1:0] mpt_dma_pgl_tag;
  output wire dma_mpt_pgl_ready;
  output wire dma_mpt_pgl_rd_valid;
  output wire [VDL_DATA_W-1:0] dma_mpt_pgl_rd_data;
  output wire dma_mpt_pgl_rd_first;
  output wire dma_mpt_pgl_rd_last;
  output wire dma_mpt_pgl_rd_err;
  output wire [VDL_TAG_W-1:0] dma_mpt_pgl_rd_tag;
  input wire mpt_dma_pgl_rd_ready;

  // Placement writes
  input wire rxo_dma_pw_valid;
  input wire [VDL_ADDR_W-1:0] rxo_dma_pw_addr;
  input wire [VDL_DMA_LEN_W-1:0] rxo_dma_pw_len;
  input wire [VDL_QPN_W-1:0] rxo_dma_pw_qpn;
  output wire dma_rxo_pw_ready;
  output wire [VDL_WSEQ_W-1:0] dma_rxo_pw_seq;
  input wire rxo_dma_pw_data_valid;
  input wire [VDL_DATA_W-1:0] rxo_dma_pw_data;
  // The beat count comes from the length, so the last flags are only checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rxo_dma_pw_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dma_rxo_pw_data_ready;

  // CQE writes
  input wire host_dma_cw_valid;
  input wire [VDL_ADDR_W-1:0] host_dma_cw_addr;
  input wire [VDL_DMA_LEN_W-1:0] host_dma_cw_len;
  input wire [VDL_QPN_W-1:0] host_dma_cw_qpn;
  output wire dma_host_cw_ready;
  output wire [VDL_WSEQ_W-1:0] dma_host_cw_seq;
  input wire host_dma_cw_data_valid;
  input wire [VDL_DATA_W-1:0] host_dma_cw_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire host_dma_cw_data_last;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dma_host_cw_data_ready;

  // Write fence
  output wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  // Only the state word of a table write matters here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */


  // Read clients: WQE fetch, transmit payload, receive WQE fetch, page-list reads. An ARID is
  // held only from issue to its last beat, so the ARID ranges follow the host latency alone
  // (about 500 cycles on average at 1 to 1,000 cycles). A read keeps a return entry from issue
  // until it is returned. WQE fetch and payload take entries and buffer beats from their own
  // rings in request order, and payload gets 48 KB of the buffer. Receive WQE and page-list
  // reads are one line each, so each entry owns one beat, one entry per parked SEND and per
  // line fetch of the clients.
  localparam NUM_RD_CLIENT = 4;
  localparam ENTRY_W = 7;
  localparam [4*6-1:0] VDL_DMA_ID_BASE = {6'd56, 6'd52, 6'd24, 6'd0};
  localparam [4*7-1:0] VDL_DMA_ID_COUNT = {7'd8, 7'd4, 7'd28, 7'd24};
  localparam [4*7-1:0] VDL_DMA_ENTRY_BASE = {7'd48, 7'd32, 7'd64, 7'd0};
  localparam [4*7-1:0] VDL_DMA_ENTRY_COUNT = {7'd8, 7'd16, 7'd64, 7'd32};
  localparam [3:0] VDL_DMA_BY_TAG = 4'b1100;
  localparam [4*10-1:0] VDL_DMA_ROB_BASE = {10'd1016, 10'd1000, 10'd232, 10'd0};
  localparam [4*11-1:0] VDL_DMA_ROB_SIZE = {11'd8, 11'd16, 11'd768, 11'd232};

  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_64 = 3'd6;

  wire alloc_valid;
  wire [VDL_AXI_ID_W-1:0] alloc_id;
  wire [ENTRY_W-1:0] alloc_entry;
  wire [9:0] alloc_wptr;
  wire [6:0] alloc_beats_m1;
  wire [VDL_QPN_W-1:0] alloc_qpn;
  wire [VDL_TAG_W-1:0] alloc_tag;
  wire [NUM_RD_CLIENT-1:0] free_beat;
  wire [NUM_RD_CLIENT-1:0] free_entry;
  wire [NUM_RD_CLIENT*ENTRY_W-1:0] free_slot;
  wire free_id_valid;
  wire [VDL_AXI_ID_W-1:0] free_id;

  wire [NUM_RD_CLIENT-1:0] rd_valid;
  wire [NUM_RD_CLIENT-1:0] rd_ready;
  wire [NUM_RD_CLIENT*VDL_DATA_W-1:0] rd_data;
  wire [NUM_RD_CLIENT-1:0] rd_first;
  wire [NUM_RD_CLIENT-1:0] rd_last;
  wire [NUM_RD_CLIENT-1:0] rd_err;
  wire [NUM_RD_CLIENT*VDL_TAG_W-1:0] rd_tag;
  wire [NUM_RD_CLIENT-1:0] req_ready;

  wire rd_err_valid;
  wire rd_err_ready;
  wire [VDL_QPN_W-1:0] rd_err_qpn;
  wire wr_err_valid;
  wire wr_err_ready;
  wire [VDL_QPN_W-1:0] wr_err_qpn;
  // The write fence already stops at the number of a queued failed write.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_WSEQ_W-1:0] wr_err_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VDL_WSEQ_W-1:0] wr_seq;

  wire err_valid;
  wire [VDL_QPN_W-1:0] err_qpn;
  reg err_prefer_write;
  reg err_held;
  reg err_held_write;
  wire err_take_write;
  wire err_held_valid;

  wire [VDL_QPS_W-1:0] qp_wr_state;
  wire qp_reset;
  wire alloc_stale;

  // QP reset
  // Transfers in flight when their QP is reset belong to the old connection, so their errors
  // are never reported. The table write of the move to RESET marks them. The move on to INIT
  // must not, because a doorbell applied in RESET already fetches WQEs of the new connection,
  // and vdl_sq waits for the QP's move to ERROR after a failed fetch. A page-list read that
  // vdl_mpt starts late for the old connection comes marked instead.
  assign qp_wr_state = host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W];
  assign qp_reset = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      qp_wr_state == VDL_QPS_RESET;

  // Read issue
  vdl_dma_rd #(
      .ID_BASE    (VDL_DMA_ID_BASE),
      .ID_COUNT   (VDL_DMA_ID_COUNT),
      .ENTRY_BASE (VDL_DMA_ENTRY_BASE),
      .ENTRY_COUNT(VDL_DMA_ENTRY_COUNT),
      .BY_TAG     (VDL_DMA_BY_TAG),
      .ROB_BASE   (VDL_DMA_ROB_BASE),
      .ROB_SIZE   (VDL_DMA_ROB_SIZE)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     ({mpt_dma_pgl_valid, rxo_dma_rwqe_valid, sq_dma_pl_valid, sq_dma_wqe_valid}),
      .req_ready     (req_ready),
      .req_addr      ({mpt_dma_pgl_addr, rxo_dma_rwqe_addr, sq_dma_pl_addr, sq_dma_wqe_addr}),
      .req_len       ({mpt_dma_pgl_len, rxo_dma_rwqe_len, sq_dma_pl_len, sq_dma_wqe_len}),
      .req_qpn       ({mpt_dma_pgl_qpn, rxo_dma_rwqe_qpn, sq_dma_pl_qpn, sq_dma_wqe_qpn}),
      .req_tag       ({mpt_dma_pgl_tag, rxo_dma_rwqe_tag, sq_dma_pl_tag, sq_dma_wqe_tag}),
      .req_stale     ({mpt_dma_pgl_stale, 3'b000}),
      .alloc_valid   (alloc_valid),
      .alloc_id      (alloc_id),
      .alloc_entry   (alloc_entry),
      .alloc_wptr    (alloc_wptr),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_qpn     (alloc_qpn),
      .alloc_tag     (alloc_tag),
      .alloc_stale   (alloc_stale),
      .free_beat     (free_beat),
      .free_entry    (free_entry),
      .free_slot     (free_slot),
      .free_id_valid (free_id_valid),
      .free_id       (free_id),
      .ar_valid      (m_axi_arvalid),
      .ar_ready      (m_axi_arready),
      .ar_addr       (m_axi_araddr),
      .ar_len        (m_axi_arlen),
      .ar_id         (m_axi_arid),
      .mark_valid    (qp_reset),
      .mark_qpn      (host_qp_wr_qpn)
  );

  assign {dma_mpt_pgl_ready, dma_rxo_rwqe_ready, dma_sq_pl_ready, dma_sq_wqe_ready} = req_ready;
  assign m_axi_arburst = m_axi_arvalid ? AXI_BURST_INCR : 2'b00;
  assign m_axi_arsize = m_axi_arvalid ? AXI_SIZE_64 : 3'd0;

  // Reorder buffer and return
  vdl_dma_rob #(
      .ID_BASE    (VDL_DMA_ID_BASE),
      .ENTRY_BASE (VDL_DMA_ENTRY_BASE),
      .ENTRY_COUNT(VDL_DMA_ENTRY_COUNT),
      .BY_TAG     (VDL_DMA_BY_TAG),
      .ROB_BASE   (VDL_DMA_ROB_BASE),
      .ROB_SIZE   (VDL_DMA_ROB_SIZE)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_id      (alloc_id),
      .alloc_entry   (alloc_entry),
      .alloc_wptr    (alloc_wptr),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_qpn     (alloc_qpn),
      .alloc_tag     (alloc_tag),
      .alloc_stale   (alloc_stale),
      .free_beat     (free_beat),
      .free_entry    (free_entry),
      .free_slot     (free_slot),
      .free_id_valid (free_id_valid),
      .free_id       (free_id),
      .r_valid       (m_axi_rvalid),
      .r_ready       (m_axi_rready),
      .r_id          (m_axi_rid),
      .r_data        (m_axi_rdata),
      .r_resp        (m_axi_rresp),
      .r_last        (m_axi_rlast),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .rd_first      (rd_first),
      .rd_last       (rd_last),
      .rd_err        (rd_err),
      .rd_tag        (rd_tag),
      .err_valid     (rd_err_valid),
      .err_ready     (rd_err_ready),
      .err_qpn       (rd_err_qpn),
      .mark_valid    (qp_reset),
      .mark_qpn      (host_qp_wr_qpn)
  );

  assign rd_ready = {
    mpt_dma_pgl_rd_ready, rxo_dma_rwqe_rd_ready, txb_dma_pl_rd_ready, sq_dma_wqe_rd_ready
  };
  assign {dma_mpt_pgl_rd_valid, dma_rxo_rwqe_rd_valid, dma_txb_pl_rd_valid, dma_sq_wqe_rd_valid} =
      rd_valid;
  assign {dma_mpt_pgl_rd_data, dma_rxo_rwqe_rd_data, dma_txb_pl_rd_data, dma_sq_wqe_rd_data} =
      rd_data;
  assign {dma_mpt_pgl_rd_first, dma_rxo_rwqe_rd_first, dma_txb_pl_rd_first, dma_sq_wqe_rd_first} =
      rd_first;
  assign {dma_mpt_pgl_rd_last, dma_rxo_rwqe_rd_last, dma_txb_pl_rd_last, dma_sq_wqe_rd_last} =
      rd_last;
  assign {dma_mpt_pgl_rd_err, dma_rxo_rwqe_rd_err, dma_txb_pl_rd_err, dma_sq_wqe_rd_err} = rd_err;
  assign {dma_mpt_pgl_rd_tag, dma_rxo_rwqe_rd_tag, dma_txb_pl_rd_tag, dma_sq_wqe_rd_tag} = rd_tag;

  // Write path
  vdl_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .pw_valid     (rxo_dma_pw_valid),
      .pw_ready     (dma_rxo_pw_ready),
      .pw_addr      (rxo_dma_pw_addr),
      .pw_len       (rxo_dma_pw_len),
      .pw_qpn       (rxo_dma_pw_qpn),
      .pw_data_valid(rxo_dma_pw_data_valid),
      .pw_data      (rxo_dma_pw_data),
      .pw_data_ready(dma_rxo_pw_data_ready),
      .cw_valid     (host_dma_cw_valid),
      .cw_ready     (dma_host_cw_ready),
      .cw_addr      (host_dma_cw_addr),
      .cw_len       (host_dma_cw_len),
      .cw_qpn       (host_dma_cw_qpn),
      .cw_data_valid(host_dma_cw_data_valid),
      .cw_data      (host_dma_cw_data),
      .cw_data_ready(dma_host_cw_data_ready),
      .seq          (wr_seq),
      .done_seq     (dma_wr_done_seq),
      .aw_valid     (m_axi_awvalid),
      .aw_ready     (m_axi_awready),
      .aw_addr      (m_axi_awaddr),
      .aw_len       (m_axi_awlen),
      .w_valid      (m_axi_wvalid),
      .w_ready      (m_axi_wready),
      .w_data       (m_axi_wdata),
      .w_strb       (m_axi_wstrb),
      .w_last       (m_axi_wlast),
      .b_valid      (m_axi_bvalid),
      .b_ready      (m_axi_bready),
      .b_resp       (m_axi_bresp),
      .err_valid    (wr_err_valid),
      .err_ready    (wr_err_ready),
      .err_qpn      (wr_err_qpn),
      .err_seq      (wr_err_seq),
      .mark_valid   (qp_reset),
      .mark_qpn     (host_qp_wr_qpn)
  );

  assign dma_rxo_pw_seq = wr_seq;
  assign dma_host_cw_seq = wr_seq;
  assign m_axi_awid = {VDL_AXI_ID_W{1'b0}};
  assign m_axi_awburst = m_axi_awvalid ? AXI_BURST_INCR : 2'b00;
  assign m_axi_awsize = m_axi_awvalid ? AXI_SIZE_64 : 3'd0;

  // Error requests
  // Read and write errors take turns when both are waiting. Each queue head stays in its queue
  // until the context takes it, because a failed read is returned, and a failed write counted
  // complete, only after that. A request shown and not taken keeps its queue chosen, unless a
  // QP reset has withdrawn it since.
  assign err_held_valid = err_held && (err_held_write ? wr_err_valid : rd_err_valid);
  assign err_take_write = err_held_valid ? err_held_write :
      wr_err_valid && (err_prefer_write || !rd_err_valid);
  assign err_valid = rd_err_valid || wr_err_valid;
  assign err_qpn = err_take_write ? wr_err_qpn : rd_err_qpn;
  assign rd_err_ready = ctx_dma_err_ready && !err_take_write;
  assign wr_err_ready = ctx_dma_err_ready && err_take_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_prefer_write <= 1'b0;
      err_held         <= 1'b0;
      err_held_write   <= 1'b0;
    end else begin
      err_held       <= err_valid && !ctx_dma_err_ready;
      err_held_write <= err_take_write;
      if (err_valid && ctx_dma_err_ready && rd_err_valid && wr_err_valid)
        err_prefer_write <= !err_take_write;
    end
  end

  assign dma_ctx_err_valid = err_valid;
  assign dma_ctx_err_qpn   = err_qpn & {VDL_QPN_W{err_valid}};
  assign dma_ctx_err_cause = err_valid ? VDL_ST_AXI_ERROR : {VDL_ST_W{1'b0}};

endmodule
