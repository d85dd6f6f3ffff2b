// WQE reads from the SQ rings in host memory.
// Prefetch requests from the state loop and single-WQE re-reads for retransmissions share one
// DMA client. Data returns in request order, so a queue of outstanding reads tells us where each
// beat (one 64-byte WQE) belongs.
module vdl_sq_fetch (
    clk,
    rst_n,
    cfg_valid,
    cfg_qpn,
    cfg_base,
    cfg_log,
    setup_valid,
    setup_qpn,
    req_valid,
    req_qpn,
    req_index,
    req_count,
    req_room,
    retx_valid,
    retx_ready,
    retx_qpn,
    retx_index,
    sq_dma_wqe_valid,
    sq_dma_wqe_addr,
    sq_dma_wqe_len,
    sq_dma_wqe_qpn,
    sq_dma_wqe_tag,
    dma_sq_wqe_ready,
    dma_sq_wqe_rd_valid,
    dma_sq_wqe_rd_data,
    dma_sq_wqe_rd_last,
    dma_sq_wqe_rd_err,
    sq_dma_wqe_rd_ready,
    store_wr_en,
    store_wr_addr,
    store_wr_data,
    retx_wr_en,
    retx_wr_addr,
    retx_wr_data,
    fetched_valid,
    fetched_ready,
    fetched_qpn,
    fetched_count,
    fetched_err,
    fetched_stale,
    refetched_valid,
    refetched_qpn,
    refetched_err
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam FETCH_COUNT_W = 3;
  localparam WQE_W = 288;
  localparam CFG_W = VDL_ADDR_W + VDL_RING_LOG_W;
  localparam REQ_W = VDL_QPN_W + IDX_W + FETCH_COUNT_W;
  localparam OUT_W = 1 + REQ_W;
  localparam OUT_DEPTH = 32;
  localparam OUT_ADDR_W = 5;

  input wire clk;
  input wire rst_n;

  // Ring configuration
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire [VDL_ADDR_W-1:0] cfg_base;
  input wire [VDL_RING_LOG_W-1:0] cfg_log;

  // Set-up of a QP's SQ, as the state loop applies it
  input wire setup_valid;
  input wire [VDL_QPN_W-1:0] setup_qpn;

  // Prefetch requests
  input wire req_valid;
  input wire [VDL_QPN_W-1:0] req_qpn;
  input wire [IDX_W-1:0] req_index;
  input wire [FETCH_COUNT_W-1:0] req_count;
  output wire req_room;

  // Retransmission re-reads
  input wire retx_valid;
  output wire retx_ready;
  input wire [VDL_QPN_W-1:0] retx_qpn;
  input wire [IDX_W-1:0] retx_index;

  // DMA
  output reg sq_dma_wqe_valid;
  output reg [VDL_ADDR_W-1:0] sq_dma_wqe_addr;
  output reg [VDL_DMA_LEN_W-1:0] sq_dma_wqe_len;
  output reg [VDL_QPN_W-1:0] sq_dma_wqe_qpn;
  output reg [VDL_TAG_W-1:0] sq_dma_wqe_tag;
  input wire dma_sq_wqe_ready;
  input wire dma_sq_wqe_rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // a WQE uses its first 36 bytes
  input wire [VDL_DATA_W-1:0] dma_sq_wqe_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dma_sq_wqe_rd_last;
  input wire dma_sq_wqe_rd_err;
  output wire sq_dma_wqe_rd_ready;

  // WQE store and re-read buffer
  output wire store_wr_en;
  output wire [VDL_QPN_W+1:0] store_wr_addr;
  output wire [WQE_W-1:0] store_wr_data;
  output wire retx_wr_en;
  output wire [VDL_QPN_W-1:0] retx_wr_addr;
  output wire [WQE_W-1:0] retx_wr_data;

  // Completed reads
  output reg fetched_valid;
  input wire fetched_ready;
  output reg [VDL_QPN_W-1:0] fetched_qpn;
  output reg [FETCH_COUNT_W-1:0] fetched_count;
  output reg fetched_err;
  output reg fetched_stale;
  output reg refetched_valid;
  output reg [VDL_QPN_W-1:0] refetched_qpn;
  output reg refetched_err;

  // Ring table
  reg cfg_rd_en;
  reg [VDL_QPN_W-1:0] cfg_rd_addr;
  wire [CFG_W-1:0] cfg_rd_data;

  vdl_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_ring_cfg (
      .clk    (clk),
      .wr_en  (cfg_valid),
      .wr_addr(cfg_qpn),
      .wr_data({cfg_log, cfg_base}),
      .rd_en  (cfg_rd_en),
      .rd_addr(cfg_rd_addr),
      .rd_data(cfg_rd_data)
  );

  // Request queue
  wire req_out_valid;
  wire req_out_ready;
  wire [REQ_W-1:0] req_out_data;
  wire [3:0] req_fill;
  wire req_in_ready;

  vdl_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_in_ready),
      .in_data  ({req_qpn, req_index, req_count}),
      .out_valid(req_out_valid),
      .out_ready(req_out_ready),
      .out_data (req_out_data),
      .count    (req_fill)
  );

  assign req_room = req_in_ready && req_fill <= 4'd4;

  // A read asked for before the QP's SQ was set up again belongs to the old ring. Its entries
  // are marked here and in the outstanding queue, and its data is dropped when it returns.
  wire req_stale;
  /* verilator lint_off UNUSEDSIGNAL */  // a request is only passed on, never stored
  wire req_marked;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_sq_marks #(
      .DEPTH (8),
      .ADDR_W(3)
  ) u_req_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push(req_valid),
      .push_qpn(req_qpn),
      .push_stale(1'b0),
      .push_exempt(1'b0),
      .pop(req_out_ready),
      .mark_valid(setup_valid),
      .mark_qpn(setup_qpn),
      .head_stale(req_stale),
      .head_marked(req_marked)
  );

  // Outstanding reads
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before a read is issued
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_valid;
  wire out_pop;
  wire [OUT_W-1:0] out_data;
  wire [OUT_ADDR_W:0] out_fill;
  reg out_push;
  reg [OUT_W-1:0] out_push_data;

  vdl_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_push_data),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_data),
      .count    (out_fill)
  );

  // Pick the next request
  // A request moves to the ring lookup only when the DMA register and the outstanding queue can
  // take it, counting the one already in the lookup stage.
  reg lookup_valid_s1;
  reg lookup_retx_s1;
  reg lookup_stale_s1;
  reg [REQ_W-1:0] lookup_req_s1;
  wire issue_free = !sq_dma_wqe_valid || dma_sq_wqe_ready;
  wire outstanding_room = out_fill < OUT_DEPTH - 2;
  wire pick = !lookup_valid_s1 && issue_free && outstanding_room && (retx_valid || req_out_valid);
  wire pick_retx = pick && retx_valid;

  assign retx_ready = pick_retx;
  assign req_out_ready = pick && !retx_valid;

  always @(*) begin
    cfg_rd_en   = pick;
    cfg_rd_addr = retx_valid ? retx_qpn : req_out_data[REQ_W-1-:VDL_QPN_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      lookup_retx_s1  <= 1'b0;
      lookup_stale_s1 <= 1'b0;
      lookup_req_s1   <= {REQ_W{1'b0}};
    end else begin
      lookup_valid_s1 <= pick;
      if (pick) begin
        lookup_retx_s1  <= retx_valid;
        lookup_stale_s1 <= !retx_valid && req_stale;
        lookup_req_s1   <= retx_valid ? {retx_qpn, retx_index, 3'd1} : req_out_data;
      end
    end
  end

  // Address
  wire [VDL_QPN_W-1:0] lookup_qpn = lookup_req_s1[REQ_W-1-:VDL_QPN_W];
  wire [IDX_W-1:0] lookup_index = lookup_req_s1[FETCH_COUNT_W+:IDX_W];
  wire [FETCH_COUNT_W-1:0] lookup_count = lookup_req_s1[FETCH_COUNT_W-1:0];
  wire [VDL_ADDR_W-1:0] ring_base = cfg_rd_data[VDL_ADDR_W-1:0];
  wire [VDL_RING_LOG_W-1:0] ring_log = cfg_rd_data[VDL_ADDR_W+:VDL_RING_LOG_W];
  wire [IDX_W-1:0] ring_mask = ~({IDX_W{1'b1}} << ring_log);
  wire [IDX_W-1:0] ring_slot = lookup_index & ring_mask;
  wire [VDL_ADDR_W-1:0] slot_offset = {{(VDL_ADDR_W - IDX_W - 6) {1'b0}}, ring_slot, 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_dma_wqe_valid <= 1'b0;
      sq_dma_wqe_addr  <= {VDL_ADDR_W{1'b0}};
      sq_dma_wqe_len   <= {VDL_DMA_LEN_W{1'b0}};
      sq_dma_wqe_qpn   <= {VDL_QPN_W{1'b0}};
      sq_dma_wqe_tag   <= {VDL_TAG_W{1'b0}};
    end else begin
      if (lookup_valid_s1) begin
        sq_dma_wqe_valid <= 1'b1;
        sq_dma_wqe_addr  <= ring_base + slot_offset;
        sq_dma_wqe_len   <= {{(VDL_DMA_LEN_W - FETCH_COUNT_W - 6) {1'b0}}, lookup_count, 6'd0};
        sq_dma_wqe_qpn   <= lookup_qpn;
        sq_dma_wqe_tag   <= {{(VDL_TAG_W - 1) {1'b0}}, lookup_retx_s1};
      end else if (dma_sq_wqe_ready) begin
        sq_dma_wqe_valid <= 1'b0;
      end
    end
  end

  always @(*) begin
    out_push = lookup_valid_s1;
    out_push_data = {lookup_retx_s1, lookup_req_s1};
  end

  wire out_stale;
  wire out_marked;

  vdl_sq_marks #(
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_marks (
      .clk(clk),
      .rst_n(rst_n),
      .push(out_push),
      .push_qpn(out_push_data[REQ_W-1-:VDL_QPN_W]),
      .push_stale(lookup_stale_s1),
      .push_exempt(lookup_retx_s1),
      .pop(out_pop),
      .mark_valid(setup_valid),
      .mark_qpn(setup_qpn),
      .head_stale(out_stale),
      .head_marked(out_marked)
  );

  // Returned beats
  wire out_retx = out_data[OUT_W-1];
  wire [VDL_QPN_W-1:0] out_qpn = out_data[REQ_W-1-:VDL_QPN_W];
  wire [1:0] out_slot = out_data[FETCH_COUNT_W+:2];
  wire [FETCH_COUNT_W-1:0] out_count = out_data[FETCH_COUNT_W-1:0];
  reg [1:0] beat;
  reg beat_err;
  wire [1:0] beat_slot = out_slot + beat;
  wire beat_take;
  wire beat_last;

  assign sq_dma_wqe_rd_ready = out_valid && !fetched_valid && !refetched_valid;
  assign beat_take = dma_sq_wqe_rd_valid && sq_dma_wqe_rd_ready;
  assign beat_last = dma_sq_wqe_rd_last;
  assign out_pop = beat_take && beat_last;

  // A beat taken in the cycle of a set-up may still be stored, which keeps the compare off the
  // store write. Its slot is written again by the new ring's own fetch before any use.
  assign store_wr_en = beat_take && !out_retx && !out_marked;
  assign store_wr_addr = {out_qpn, beat_slot};
  assign store_wr_data = dma_sq_wqe_rd_data[WQE_W-1:0];
  assign retx_wr_en = beat_take && out_retx && beat == 2'd0;
  assign retx_wr_addr = out_qpn;
  assign retx_wr_data = dma_sq_wqe_rd_data[WQE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 2'd0;
      beat_err <= 1'b0;
      fetched_valid <= 1'b0;
      fetched_qpn <= {VDL_QPN_W{1'b0}};
      fetched_count <= {FETCH_COUNT_W{1'b0}};
      fetched_err <= 1'b0;
      fetched_stale <= 1'b0;
      refetched_valid <= 1'b0;
      refetched_qpn <= {VDL_QPN_W{1'b0}};
      refetched_err <= 1'b0;
    end else begin
      if (fetched_valid && fetched_ready) fetched_valid <= 1'b0;
      if (fetched_valid && setup_valid && fetched_qpn == setup_qpn) fetched_stale <= 1'b1;
      refetched_valid <= 1'b0;
      if (beat_take) begin
        beat <= beat_last ? 2'd0 : beat + 1'b1;
        beat_err <= beat_last ? 1'b0 : beat_err || dma_sq_wqe_rd_err;
      end
      if (out_pop && !out_retx) begin
        fetched_valid <= 1'b1;
        fetched_qpn   <= out_qpn;
        fetched_count <= out_count;
        fetched_err   <= beat_err || dma_sq_wqe_rd_err;
        fetched_stale <= out_stale;
      end
      if (out_pop && out_retx) begin
        refetched_valid <= 1'b1;
        refetched_qpn   <= out_qpn;
        refetched_err   <= beat_err || dma_sq_wqe_rd_err;
      end
    end
  end

endmodule
