// Write path for placement and CQE writes.
// Requests are taken one per cycle, round robin, and numbered in acceptance order. Each
// accepted request queues an address command and a data command, so AW may run ahead of W.
// Every burst uses one AWID, so B responses come back in issue order and the write count
// moves on when the last burst of a request is answered.
module vdl_dma_wr (
    clk,
    rst_n,
    pw_valid,
    pw_ready,
    pw_addr,
    pw_len,
    pw_qpn,
    pw_data_valid,
    pw_data,
    pw_data_ready,
    cw_valid,
    cw_ready,
    cw_addr,
    cw_len,
    cw_qpn,
    cw_data_valid,
    cw_data,
    cw_data_ready,
    seq,
    done_seq,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    w_last,
    b_valid,
    b_ready,
    b_resp,
    err_valid,
    err_ready,
    err_qpn,
    err_seq,
    mark_valid,
    mark_qpn
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CLIENT = 2;
  localparam LINE_W = VDL_ADDR_W - 6;
  localparam LANE_W = 6;
  localparam BEATS_W = 7;
  localparam BURST_W = 6;
  localparam WQ_W = 1 + LANE_W + LANE_W + BURST_W + BEATS_W + BURST_W;
  localparam AWQ_W = LINE_W + BEATS_W + BURST_W + 1;
  localparam BQ_DEPTH = 64;
  localparam BQ_ADDR_W = 6;
  localparam ERR_DEPTH = 8;
  localparam ERR_ADDR_W = 3;
  localparam [VDL_WSEQ_W-1:0] OPEN_LIMIT = 16'd1024;

  input wire clk;
  input wire rst_n;

  input wire pw_valid;
  output wire pw_ready;
  input wire [VDL_ADDR_W-1:0] pw_addr;
  input wire [VDL_DMA_LEN_W-1:0] pw_len;
  input wire [VDL_QPN_W-1:0] pw_qpn;
  input wire pw_data_valid;
  input wire [VDL_DATA_W-1:0] pw_data;
  output wire pw_data_ready;

  input wire cw_valid;
  output wire cw_ready;
  input wire [VDL_ADDR_W-1:0] cw_addr;
  input wire [VDL_DMA_LEN_W-1:0] cw_len;
  input wire [VDL_QPN_W-1:0] cw_qpn;
  input wire cw_data_valid;
  input wire [VDL_DATA_W-1:0] cw_data;
  output wire cw_data_ready;

  output reg [VDL_WSEQ_W-1:0] seq;
  output wire [VDL_WSEQ_W-1:0] done_seq;

  output wire aw_valid;
  input wire aw_ready;
  output wire [VDL_ADDR_W-1:0] aw_addr;
  output wire [VDL_AXI_LEN_W-1:0] aw_len;

  output wire w_valid;
  input wire w_ready;
  output wire [VDL_DATA_W-1:0] w_data;
  output wire [VDL_KEEP_W-1:0] w_strb;
  output wire w_last;

  input wire b_valid;
  output reg b_ready;
  // EXOKAY is not expected on a write and is taken as success.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] b_resp;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire err_valid;
  input wire err_ready;
  output wire [VDL_QPN_W-1:0] err_qpn;
  output wire [VDL_WSEQ_W-1:0] err_seq;

  // QP reset
  input wire mark_valid;
  input wire [VDL_QPN_W-1:0] mark_qpn;

  wire [NUM_CLIENT-1:0] req_valid;
  wire [NUM_CLIENT*VDL_ADDR_W-1:0] req_addr;
  wire [NUM_CLIENT*VDL_DMA_LEN_W-1:0] req_len;
  wire [NUM_CLIENT*VDL_QPN_W-1:0] req_qpn;
  wire [NUM_CLIENT*WQ_W-1:0] req_wq;
  wire [NUM_CLIENT*AWQ_W-1:0] req_awq;
  wire [NUM_CLIENT-1:0] grant;
  wire grant_index;
  wire accept;
  wire cmd_room;
  reg open_full;

  wire wq_in_ready;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [WQ_W-1:0] wq_out_data;
  wire awq_in_ready;
  wire awq_out_valid;
  wire awq_out_ready;
  wire [AWQ_W-1:0] awq_out_data;
  wire [VDL_QPN_W-1:0] awq_out_qpn;
  wire awq_out_stale;
  wire aw_first;
  reg second_stale;
  wire bq_stale_in;
  wire bq_stale;

  wire bq_in_ready;
  wire bq_push;
  wire bq_last_in;
  wire [VDL_QPN_W-1:0] bq_qpn_in;
  wire bq_last;
  wire [VDL_QPN_W-1:0] bq_qpn;
  // Every write uses AWID zero. The queue flags are only checked by the bound checker, because
  // a response always has its burst queued and the B flow control keeps the error queue open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_AXI_ID_W-1:0] aw_id_unused;
  wire bq_out_valid;
  wire err_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire b_take;
  reg b_valid_s1;
  reg b_err_s1;
  reg err_pending;
  reg [VDL_WSEQ_W-1:0] done_count;
  wire err_push;
  wire [ERR_ADDR_W:0] err_count;
  wire err_head_valid;
  wire err_head_stale;

  assign req_valid = {cw_valid, pw_valid};
  assign req_addr  = {cw_addr, pw_addr};
  assign req_len   = {cw_len, pw_len};
  assign req_qpn   = {cw_qpn, pw_qpn};

  // Request decode, per client ahead of the grant
  genvar client;
  generate
    for (client = 0; client < NUM_CLIENT; client = client + 1) begin : g_client
      wire [VDL_ADDR_W-1:0] addr;
      wire [VDL_DMA_LEN_W-1:0] len;
      wire [VDL_DMA_LEN_W-1:0] len_m1;
      wire [VDL_DMA_LEN_W-1:0] end_offset;
      wire [BEATS_W-1:0] beats_m1;
      wire page_cross;
      wire [BURST_W-1:0] first_m1;

      assign addr = req_addr[client*VDL_ADDR_W+:VDL_ADDR_W];
      assign len = req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W];
      assign len_m1 = len - 1'b1;
      assign end_offset = {1'b0, addr[11:0]} + len_m1;
      assign beats_m1 = end_offset[12:6] - {1'b0, addr[11:6]};
      assign page_cross = end_offset[12];
      assign first_m1 = page_cross ? ~addr[11:6] : beats_m1[BURST_W-1:0];

      assign req_wq[client*WQ_W+:WQ_W] = {
        client == 1, addr[5:0], end_offset[5:0], len_m1[11:6], beats_m1, first_m1
      };
      assign req_awq[client*AWQ_W+:AWQ_W] = {addr[VDL_ADDR_W-1:6], beats_m1, first_m1, page_cross};
    end
  endgenerate

  // Request grant
  // Writes held behind a failed one are counted against a limit far below 2^15, so the fence
  // distance check of the clients never wraps however long the context takes the error.
  assign cmd_room = wq_in_ready && awq_in_ready && !open_full;

  vdl_rr_arb #(
      .N(NUM_CLIENT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_valid & {NUM_CLIENT{cmd_room}}),
      .advance    (accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign accept   = |grant;
  assign pw_ready = grant[0];
  assign cw_ready = grant[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq <= {VDL_WSEQ_W{1'b0}};
      open_full <= 1'b0;
    end else begin
      if (accept) seq <= seq + 1'b1;
      open_full <= seq - done_seq >= OPEN_LIMIT;
    end
  end

  // Command queues
  /* verilator lint_off PINCONNECTEMPTY */
  vdl_fifo #(
      .WIDTH (WQ_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (wq_in_ready),
      .in_data  (req_wq[grant_index*WQ_W+:WQ_W]),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out_data),
      .count    ()
  );

  vdl_fifo_mark #(
      .WIDTH (AWQ_W),
      .QPN_W (VDL_QPN_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_awq (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (accept),
      .in_ready  (awq_in_ready),
      .in_data   (req_awq[grant_index*AWQ_W+:AWQ_W]),
      .in_qpn    (req_qpn[grant_index*VDL_QPN_W+:VDL_QPN_W]),
      .in_stale  (1'b0),
      .out_valid (awq_out_valid),
      .out_ready (awq_out_ready),
      .out_data  (awq_out_data),
      .out_qpn   (awq_out_qpn),
      .out_stale (awq_out_stale),
      .count     (),
      .mark_valid(mark_valid),
      .mark_qpn  (mark_qpn)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Address channel
  // A burst is issued only when its response has a place in the response queue.
  vdl_dma_addr #(
      .INFO_W(VDL_QPN_W)
  ) u_aw (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (awq_out_valid),
      .cmd_ready   (awq_out_ready),
      .cmd_line    (awq_out_data[AWQ_W-1-:LINE_W]),
      .cmd_beats_m1(awq_out_data[1+BURST_W+:BEATS_W]),
      .cmd_first_m1(awq_out_data[1+:BURST_W]),
      .cmd_cross   (awq_out_data[0]),
      .cmd_id      ({VDL_AXI_ID_W{1'b0}}),
      .cmd_info    (awq_out_qpn),
      .load_enable (bq_in_ready),
      .load        (bq_push),
      .load_last   (bq_last_in),
      .load_info   (bq_qpn_in),
      .ax_valid    (aw_valid),
      .ax_ready    (aw_ready),
      .ax_addr     (aw_addr),
      .ax_len      (aw_len),
      .ax_id       (aw_id_unused)
  );

  // Stale bursts
  // A write whose QP is reset between its acceptance and its last response belongs to the old
  // connection. The second burst of a write split at 4 KB waits in the address stage, so its
  // mark is kept here until it is loaded.
  assign aw_first = awq_out_valid && awq_out_ready;
  assign bq_stale_in = aw_first ? awq_out_stale : second_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_stale <= 1'b0;
    else if (aw_first) second_stale <= awq_out_stale || (mark_valid && awq_out_qpn == mark_qpn);
    else if (mark_valid && bq_qpn_in == mark_qpn) second_stale <= 1'b1;
  end

  // Data channel
  vdl_dma_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (wq_out_valid),
      .cmd_ready    (wq_out_ready),
      .cmd_client   (wq_out_data[WQ_W-1]),
      .cmd_offset   (wq_out_data[WQ_W-2-:LANE_W]),
      .cmd_end      (wq_out_data[WQ_W-2-LANE_W-:LANE_W]),
      .cmd_in_m1    (wq_out_data[BEATS_W+BURST_W+:BURST_W]),
      .cmd_beats_m1 (wq_out_data[BURST_W+:BEATS_W]),
      .cmd_first_m1 (wq_out_data[BURST_W-1:0]),
      .pw_data_valid(pw_data_valid),
      .pw_data      (pw_data),
      .pw_data_ready(pw_data_ready),
      .cw_data_valid(cw_data_valid),
      .cw_data      (cw_data),
      .cw_data_ready(cw_data_ready),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .w_strb       (w_strb),
      .w_last       (w_last)
  );

  // Response tracking
  /* verilator lint_off PINCONNECTEMPTY */
  vdl_fifo_mark #(
      .WIDTH (1),
      .QPN_W (VDL_QPN_W),
      .DEPTH (BQ_DEPTH),
      .ADDR_W(BQ_ADDR_W)
  ) u_bq (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (bq_push),
      .in_ready  (bq_in_ready),
      .in_data   (bq_last_in),
      .in_qpn    (bq_qpn_in),
      .in_stale  (bq_stale_in),
      .out_valid (bq_out_valid),
      .out_ready (b_valid_s1),
      .out_data  (bq_last),
      .out_qpn   (bq_qpn),
      .out_stale (bq_stale),
      .count     (),
      .mark_valid(mark_valid),
      .mark_qpn  (mark_qpn)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Response stage
  // Each response can queue one error, so B stops while the error queue could not take every
  // response already accepted plus one more.
  assign b_take = b_valid && b_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready     <= 1'b0;
      b_valid_s1  <= 1'b0;
      b_err_s1    <= 1'b0;
      err_pending <= 1'b0;
      done_count  <= {VDL_WSEQ_W{1'b0}};
    end else begin
      b_ready <= {1'b0, err_count} + {{ERR_ADDR_W{1'b0}}, b_valid_s1} +
          {{ERR_ADDR_W{1'b0}}, b_take} + 1'b1 <= ERR_DEPTH;
      b_valid_s1 <= b_take;
      if (b_take) b_err_s1 <= b_resp[1];
      if (b_valid_s1) begin
        err_pending <= !bq_last && (err_pending || b_err_s1);
        if (bq_last) done_count <= done_count + 1'b1;
      end
    end
  end

  assign err_push = b_valid_s1 && bq_last && (err_pending || b_err_s1);

  // A failed write keeps its number with its error request, and the write count stops short of
  // it until the request has left, so no client sees the write complete while the context does
  // not yet know of the error. A stale error leaves without a request as soon as it is at the
  // head.
  vdl_fifo_mark #(
      .WIDTH (VDL_WSEQ_W),
      .QPN_W (VDL_QPN_W),
      .DEPTH (ERR_DEPTH),
      .ADDR_W(ERR_ADDR_W)
  ) u_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (err_push),
      .in_ready  (err_in_ready),
      .in_data   (done_count),
      .in_qpn    (bq_qpn),
      .in_stale  (bq_stale),
      .out_valid (err_head_valid),
      .out_ready (err_ready || err_head_stale),
      .out_data  (err_seq),
      .out_qpn   (err_qpn),
      .out_stale (err_head_stale),
      .count     (err_count),
      .mark_valid(mark_valid),
      .mark_qpn  (mark_qpn)
  );

  assign err_valid = err_head_valid && !err_head_stale;
  assign done_seq  = err_head_valid ? err_seq : done_count;

endmodule
