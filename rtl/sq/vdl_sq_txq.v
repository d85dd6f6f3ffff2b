// Transmit descriptor queue with the last check of a retransmission before the wire. Every
// waiting retransmission keeps its QPN and PSN in flops, and each UNA the context reports is
// compared with all of them at once. A retransmission that UNA has passed is dropped at the head
// and its payload beats are taken from the read return and thrown away. We hand the frame
// builder no more than two packets at a time, so everything behind them can still be cancelled.
module vdl_sq_txq #(
    parameter WIDTH = 32
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_qpn,
    in_psn,
    in_retx,
    in_segs,
    count,
    popped,
    upd_valid,
    upd_qpn,
    upd_una,
    probe_qpn,
    probe_busy,
    out_valid,
    out_ready,
    out_data,
    frame_done,
    dma_sq_pl_rd_valid,
    dma_sq_pl_rd_data,
    dma_sq_pl_rd_first,
    dma_sq_pl_rd_last,
    dma_sq_pl_rd_err,
    dma_sq_pl_rd_tag,
    sq_dma_pl_rd_ready,
    sq_txb_pl_rd_valid,
    sq_txb_pl_rd_data,
    sq_txb_pl_rd_first,
    sq_txb_pl_rd_last,
    sq_txb_pl_rd_err,
    sq_txb_pl_rd_tag,
    txb_sq_pl_rd_ready
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 64;
  localparam ADDR_W = 6;
  localparam VERDICT_DEPTH = 8;
  localparam VERDICT_ADDR_W = 3;
  localparam FRAME_LIMIT = 2;
  localparam FRAMES_W = 2;

  input wire clk;
  input wire rst_n;

  // Descriptors from the op results
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  input wire [VDL_QPN_W-1:0] in_qpn;
  input wire [VDL_PSN_W-1:0] in_psn;
  input wire in_retx;
  input wire [VDL_SEG_COUNT_W-1:0] in_segs;
  output wire [ADDR_W:0] count;
  output wire popped;

  // UNA reports
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire [VDL_PSN_W-1:0] upd_una;

  // Packets of one QP still in the queue, its verdicts or the header builder
  input wire [VDL_QPN_W-1:0] probe_qpn;
  output reg probe_busy;

  // Descriptors to the header builder
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  input wire frame_done;

  // Payload beats
  input wire dma_sq_pl_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_sq_pl_rd_data;
  input wire dma_sq_pl_rd_first;
  input wire dma_sq_pl_rd_last;
  input wire dma_sq_pl_rd_err;
  input wire [VDL_TAG_W-1:0] dma_sq_pl_rd_tag;
  output wire sq_dma_pl_rd_ready;
  output wire sq_txb_pl_rd_valid;
  output wire [VDL_DATA_W-1:0] sq_txb_pl_rd_data;
  output wire sq_txb_pl_rd_first;
  output wire sq_txb_pl_rd_last;
  output wire sq_txb_pl_rd_err;
  output wire [VDL_TAG_W-1:0] sq_txb_pl_rd_tag;
  input wire txb_sq_pl_rd_ready;

  // Descriptor store
  wire queue_valid;
  wire queue_pop;
  wire [WIDTH-1:0] queue_data;
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before the op
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo_ram #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (queue_in_ready),
      .in_data  (in_data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (count)
  );

  // Entry tags, kept in step with the store
  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  reg [DEPTH-1:0] entry_live;
  reg [DEPTH-1:0] entry_retx;
  reg [DEPTH-1:0] entry_covered;
  reg [VDL_QPN_W-1:0] entry_qpn[0:DEPTH-1];
  reg [VDL_PSN_W-1:0] entry_psn[0:DEPTH-1];
  reg [VDL_SEG_COUNT_W-1:0] entry_segs[0:DEPTH-1];

  // UNA report, registered before the compare
  reg upd_valid_s1;
  reg [VDL_QPN_W-1:0] upd_qpn_s1;
  reg [VDL_PSN_W-1:0] upd_una_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_s1 <= 1'b0;
      upd_qpn_s1   <= {VDL_QPN_W{1'b0}};
      upd_una_s1   <= {VDL_PSN_W{1'b0}};
    end else begin
      upd_valid_s1 <= upd_valid;
      upd_qpn_s1   <= upd_qpn;
      upd_una_s1   <= upd_una;
    end
  end

  // Covered means UNA - PSN lies in 1 .. 2^23 - 1.
  wire [DEPTH-1:0] covers;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_cover
      wire [VDL_PSN_W-1:0] distance = upd_una_s1 - entry_psn[slot];

      assign covers[slot] = upd_valid_s1 && entry_retx[slot] && entry_qpn[slot] == upd_qpn_s1 &&
          distance != {VDL_PSN_W{1'b0}} && !distance[VDL_PSN_W-1];
    end
  endgenerate

  // A descriptor pushed in this cycle comes from an op older than the report being compared,
  // so its fresh tags win over the compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr <= {ADDR_W{1'b0}};
      entry_live <= {DEPTH{1'b0}};
      entry_retx <= {DEPTH{1'b0}};
      entry_covered <= {DEPTH{1'b0}};
    end else begin
      entry_covered <= entry_covered | covers;
      if (queue_pop) entry_live[read_ptr] <= 1'b0;
      if (in_valid) begin
        write_ptr <= write_ptr + 1'b1;
        entry_live[write_ptr] <= 1'b1;
        entry_retx[write_ptr] <= in_retx;
        entry_covered[write_ptr] <= 1'b0;
      end
      if (queue_pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      entry_qpn[write_ptr]  <= in_qpn;
      entry_psn[write_ptr]  <= in_psn;
      entry_segs[write_ptr] <= in_segs;
    end
  end

  // Head
  // A descriptor once offered stays offered until taken, even if an update covers it meanwhile.
  reg offered;
  wire [VDL_SEG_COUNT_W-1:0] head_segs = entry_segs[read_ptr];
  wire head_drop = queue_valid && entry_retx[read_ptr] && entry_covered[read_ptr] && !offered;
  wire verdict_in_ready;
  reg [FRAMES_W-1:0] frames_open;
  wire builder_room = frames_open < FRAME_LIMIT;
  wire handed = out_valid && out_ready;
  wire dropped = head_drop && verdict_in_ready;

  assign out_valid = queue_valid && !head_drop && builder_room && verdict_in_ready;
  assign out_data  = queue_data;
  assign queue_pop = handed || dropped;
  assign popped = queue_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= {FRAMES_W{1'b0}};
      offered <= 1'b0;
    end else begin
      frames_open <= frames_open + {{(FRAMES_W - 1) {1'b0}}, handed} -
          {{(FRAMES_W - 1) {1'b0}}, frame_done};
      offered <= out_valid && !out_ready;
    end
  end

  // Payload verdicts, one per descriptor that reads payload, in queue order
  wire verdict_valid;
  wire verdict_pop;
  wire [1:0] verdict;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed
  wire [VERDICT_ADDR_W:0] verdict_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire verdict_push = queue_pop && head_segs != 2'd0;

  vdl_fifo #(
      .WIDTH (2),
      .DEPTH (VERDICT_DEPTH),
      .ADDR_W(VERDICT_ADDR_W)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (verdict_push),
      .in_ready (verdict_in_ready),
      .in_data  ({dropped, head_segs == 2'd2}),
      .out_valid(verdict_valid),
      .out_ready(verdict_pop),
      .out_data (verdict),
      .count    (verdict_fill)
  );

  wire verdict_drop = verdict[1];
  wire verdict_two = verdict[0];

  // Beats of a dropped packet are taken and thrown away; the others pass straight through.
  reg  second_segment;
  wire beat_take = dma_sq_pl_rd_valid && sq_dma_pl_rd_ready;

  assign sq_dma_pl_rd_ready = verdict_valid && (verdict_drop || txb_sq_pl_rd_ready);
  assign sq_txb_pl_rd_valid = dma_sq_pl_rd_valid && verdict_valid && !verdict_drop;
  assign sq_txb_pl_rd_data = dma_sq_pl_rd_data;
  assign sq_txb_pl_rd_first = dma_sq_pl_rd_first;
  assign sq_txb_pl_rd_last = dma_sq_pl_rd_last;
  assign sq_txb_pl_rd_err = dma_sq_pl_rd_err;
  assign sq_txb_pl_rd_tag = dma_sq_pl_rd_tag;
  assign verdict_pop = beat_take && dma_sq_pl_rd_last && (!verdict_two || second_segment);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_segment <= 1'b0;
    end else if (beat_take && dma_sq_pl_rd_last) begin
      second_segment <= verdict_two && !second_segment;
    end
  end

  // QPNs of the verdicts and of the frames handed to the header builder, in queue order
  reg [VERDICT_ADDR_W-1:0] verdict_write;
  reg [VERDICT_ADDR_W-1:0] verdict_read;
  reg [VERDICT_DEPTH-1:0] verdict_live;
  reg [VDL_QPN_W-1:0] verdict_qpn[0:VERDICT_DEPTH-1];
  reg frame_write;
  reg frame_read;
  reg [FRAME_LIMIT-1:0] frame_live;
  reg [VDL_QPN_W-1:0] frame_qpn[0:FRAME_LIMIT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_write <= {VERDICT_ADDR_W{1'b0}};
      verdict_read <= {VERDICT_ADDR_W{1'b0}};
      verdict_live <= {VERDICT_DEPTH{1'b0}};
      frame_write <= 1'b0;
      frame_read <= 1'b0;
      frame_live <= {FRAME_LIMIT{1'b0}};
    end else begin
      if (verdict_pop) begin
        verdict_read <= verdict_read + 1'b1;
        verdict_live[verdict_read] <= 1'b0;
      end
      if (verdict_push) begin
        verdict_write <= verdict_write + 1'b1;
        verdict_live[verdict_write] <= 1'b1;
      end
      if (frame_done) begin
        frame_read <= !frame_read;
        frame_live[frame_read] <= 1'b0;
      end
      if (handed) begin
        frame_write <= !frame_write;
        frame_live[frame_write] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (verdict_push) verdict_qpn[verdict_write] <= entry_qpn[read_ptr];
    if (handed) frame_qpn[frame_write] <= entry_qpn[read_ptr];
  end

  // QP probe
  // The state loop asks whether a QP still has packets here a cycle before it decides to flush.
  // The descriptor written in the probe cycle is counted too, because its op is no longer busy
  // by the time the answer is used. A packet that leaves in the probe cycle still counts, which
  // only delays the flush.
  reg [DEPTH-1:0] entry_hit;
  reg [VERDICT_DEPTH-1:0] verdict_hit;
  reg [FRAME_LIMIT-1:0] frame_hit;
  integer index;

  always @(*) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      entry_hit[index] = entry_live[index] && entry_qpn[index] == probe_qpn;
    end
    for (index = 0; index < VERDICT_DEPTH; index = index + 1) begin
      verdict_hit[index] = verdict_live[index] && verdict_qpn[index] == probe_qpn;
    end
    for (index = 0; index < FRAME_LIMIT; index = index + 1) begin
      frame_hit[index] = frame_live[index] && frame_qpn[index] == probe_qpn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_busy <= 1'b0;
    end else begin
      probe_busy <= |entry_hit || |verdict_hit || |frame_hit || in_valid && in_qpn == probe_qpn;
    end
  end

endmodule
