// Transmit frame builder. Headers are built from descriptors and the QP's path entry, the merger
// lays payload beats in behind them, and the merged beats wait in a queue while the CRC-32 over
// the transport header and payload is computed beside it. At the head of the queue the trailer
// lanes are filled from the CRC result (inverted if any payload beat carried a read error)
// before the beat goes to the MAC through a register slice.
module vdl_txb (
    clk,
    rst_n,
    tx_axis_tready,
    tx_axis_tvalid,
    tx_axis_tlast,
    tx_axis_tkeep,
    tx_axis_tdata,
    host_cfg_mac,
    host_cfg_ip,
    host_cfg_udp_port,
    host_cfg_tx_enable,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    dma_txb_pl_rd_valid,
    dma_txb_pl_rd_data,
    dma_txb_pl_rd_first,
    dma_txb_pl_rd_last,
    dma_txb_pl_rd_err,
    dma_txb_pl_rd_tag,
    txb_dma_pl_rd_ready,
    sq_txb_desc_valid,
    sq_txb_desc_qpn,
    sq_txb_desc_opcode,
    sq_txb_desc_flags,
    sq_txb_desc_psn,
    sq_txb_desc_msn,
    sq_txb_desc_offset,
    sq_txb_desc_msg_len,
    sq_txb_desc_raddr,
    sq_txb_desc_rkey,
    sq_txb_desc_imm,
    sq_txb_desc_ts,
    sq_txb_desc_sink_addr,
    sq_txb_desc_sink_key,
    sq_txb_desc_pay_len,
    sq_txb_desc_seg_count,
    sq_txb_desc_seg0_len,
    sq_txb_desc_class,
    txb_sq_desc_ready,
    loss_txb_ack_valid,
    loss_txb_ack_qpn,
    loss_txb_ack_opcode,
    loss_txb_ack_syndrome,
    loss_txb_ack_psn,
    loss_txb_ack_msn,
    loss_txb_ack_echo_ts,
    loss_txb_ack_sack,
    loss_txb_ack_class,
    txb_loss_ack_ready,
    txb_obs_evt_valid,
    txb_obs_evt_id,
    txb_obs_evt_qpn,
    txb_obs_evt_bytes
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_txb_info.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Top-level ports
  input wire tx_axis_tready;
  output wire tx_axis_tvalid;
  output wire tx_axis_tlast;
  output wire [VDL_KEEP_W-1:0] tx_axis_tkeep;
  output wire [VDL_DATA_W-1:0] tx_axis_tdata;

  // Global configuration
  input wire [VDL_MAC_W-1:0] host_cfg_mac;
  input wire [VDL_IP_W-1:0] host_cfg_ip;
  input wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  input wire host_cfg_tx_enable;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;

  // Payload reads
  input wire dma_txb_pl_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_txb_pl_rd_data;
  input wire dma_txb_pl_rd_first;
  input wire dma_txb_pl_rd_last;
  input wire dma_txb_pl_rd_err;
  input wire [VDL_TAG_W-1:0] dma_txb_pl_rd_tag;
  output wire txb_dma_pl_rd_ready;

  // Transmit descriptors
  input wire sq_txb_desc_valid;
  input wire [VDL_QPN_W-1:0] sq_txb_desc_qpn;
  input wire [VDL_OPC_W-1:0] sq_txb_desc_opcode;
  input wire [VDL_FLAGS_W-1:0] sq_txb_desc_flags;
  input wire [VDL_PSN_W-1:0] sq_txb_desc_psn;
  input wire [VDL_MSN_W-1:0] sq_txb_desc_msn;
  input wire [VDL_LEN_W-1:0] sq_txb_desc_offset;
  input wire [VDL_LEN_W-1:0] sq_txb_desc_msg_len;
  input wire [VDL_ADDR_W-1:0] sq_txb_desc_raddr;
  input wire [VDL_KEY_W-1:0] sq_txb_desc_rkey;
  input wire [VDL_IMM_W-1:0] sq_txb_desc_imm;
  input wire [VDL_TS_W-1:0] sq_txb_desc_ts;
  input wire [VDL_ADDR_W-1:0] sq_txb_desc_sink_addr;
  input wire [VDL_KEY_W-1:0] sq_txb_desc_sink_key;
  input wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_pay_len;
  input wire [VDL_SEG_COUNT_W-1:0] sq_txb_desc_seg_count;
  input wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_seg0_len;
  input wire [VDL_CLASS_W-1:0] sq_txb_desc_class;
  output wire txb_sq_desc_ready;

  // ACK and NAK frames
  input wire loss_txb_ack_valid;
  input wire [VDL_QPN_W-1:0] loss_txb_ack_qpn;
  input wire [VDL_OPC_W-1:0] loss_txb_ack_opcode;
  input wire [VDL_SYN_W-1:0] loss_txb_ack_syndrome;
  input wire [VDL_PSN_W-1:0] loss_txb_ack_psn;
  input wire [VDL_MSN_W-1:0] loss_txb_ack_msn;
  input wire [VDL_TS_W-1:0] loss_txb_ack_echo_ts;
  input wire [VDL_WINDOW-1:0] loss_txb_ack_sack;
  input wire [VDL_CLASS_W-1:0] loss_txb_ack_class;
  output wire txb_loss_ack_ready;

  // Counter events
  output reg txb_obs_evt_valid;
  output reg [VDL_EVT_W-1:0] txb_obs_evt_id;
  output reg [VDL_QPN_W-1:0] txb_obs_evt_qpn;
  output reg [VDL_CHARGE_W-1:0] txb_obs_evt_bytes;

  // The merger keeps four beats of headroom because three can be in its pipeline.
  localparam BEAT_DEPTH = 16;
  localparam BEAT_ADDR_W = 4;
  localparam [BEAT_ADDR_W:0] BEAT_ROOM_MAX = BEAT_DEPTH - 4;
  localparam FRAME_DEPTH = 8;
  localparam FRAME_ADDR_W = 3;
  localparam BEAT_W = TXB_OUT_FLAGS_W + VDL_DATA_W;
  localparam FRAME_W = VDL_QPN_W + VDL_EVT_W + VDL_FRAME_LEN_W;
  localparam CRC_W = 32;
  localparam OUT_W = 1 + VDL_KEEP_W + VDL_DATA_W;

  integer lane;

  // Header builder
  wire hdr_valid;
  wire hdr_ready;
  wire [TXB_HDR_W-1:0] hdr_bytes;
  wire [TXB_INFO_W-1:0] hdr_info;

  vdl_txb_hdr u_hdr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_cfg_mac         (host_cfg_mac),
      .host_cfg_ip          (host_cfg_ip),
      .host_cfg_udp_port    (host_cfg_udp_port),
      .host_qp_wr_valid     (host_qp_wr_valid),
      .host_qp_wr_qpn       (host_qp_wr_qpn),
      .host_qp_wr_mask      (host_qp_wr_mask),
      .host_qp_wr_arg       (host_qp_wr_arg),
      .sq_txb_desc_valid    (sq_txb_desc_valid),
      .sq_txb_desc_qpn      (sq_txb_desc_qpn),
      .sq_txb_desc_opcode   (sq_txb_desc_opcode),
      .sq_txb_desc_flags    (sq_txb_desc_flags),
      .sq_txb_desc_psn      (sq_txb_desc_psn),
      .sq_txb_desc_msn      (sq_txb_desc_msn),
      .sq_txb_desc_offset   (sq_txb_desc_offset),
      .sq_txb_desc_msg_len  (sq_txb_desc_msg_len),
      .sq_txb_desc_raddr    (sq_txb_desc_raddr),
      .sq_txb_desc_rkey     (sq_txb_desc_rkey),
      .sq_txb_desc_imm      (sq_txb_desc_imm),
      .sq_txb_desc_ts       (sq_txb_desc_ts),
      .sq_txb_desc_sink_addr(sq_txb_desc_sink_addr),
      .sq_txb_desc_sink_key (sq_txb_desc_sink_key),
      .sq_txb_desc_pay_len  (sq_txb_desc_pay_len),
      .sq_txb_desc_seg_count(sq_txb_desc_seg_count),
      .sq_txb_desc_seg0_len (sq_txb_desc_seg0_len),
      .sq_txb_desc_class    (sq_txb_desc_class),
      .txb_sq_desc_ready    (txb_sq_desc_ready),
      .loss_txb_ack_valid   (loss_txb_ack_valid),
      .loss_txb_ack_qpn     (loss_txb_ack_qpn),
      .loss_txb_ack_opcode  (loss_txb_ack_opcode),
      .loss_txb_ack_syndrome(loss_txb_ack_syndrome),
      .loss_txb_ack_psn     (loss_txb_ack_psn),
      .loss_txb_ack_msn     (loss_txb_ack_msn),
      .loss_txb_ack_echo_ts (loss_txb_ack_echo_ts),
      .loss_txb_ack_sack    (loss_txb_ack_sack),
      .loss_txb_ack_class   (loss_txb_ack_class),
      .txb_loss_ack_ready   (txb_loss_ack_ready),
      .hdr_valid            (hdr_valid),
      .hdr_ready            (hdr_ready),
      .hdr_bytes            (hdr_bytes),
      .hdr_info             (hdr_info)
  );

  // Frame merger
  wire beat_room;
  wire frame_room;
  wire frame_push;
  wire beat_valid;
  wire [VDL_DATA_W-1:0] beat_data;
  wire [TXB_OUT_FLAGS_W-1:0] beat_flags;
  wire crc_in_valid;
  wire crc_in_first;
  wire crc_in_last;
  wire [6:0] crc_in_bytes;
  wire [BEAT_ADDR_W:0] beat_count;

  assign beat_room = beat_count <= BEAT_ROOM_MAX;

  vdl_txb_merge u_merge (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_tx_enable (host_cfg_tx_enable),
      .hdr_valid          (hdr_valid),
      .hdr_ready          (hdr_ready),
      .hdr_bytes          (hdr_bytes),
      .hdr_info           (hdr_info[TXB_FRAME_LEN_LSB-1:0]),
      .dma_txb_pl_rd_valid(dma_txb_pl_rd_valid),
      .dma_txb_pl_rd_data (dma_txb_pl_rd_data),
      .dma_txb_pl_rd_first(dma_txb_pl_rd_first),
      .dma_txb_pl_rd_last (dma_txb_pl_rd_last),
      .dma_txb_pl_rd_err  (dma_txb_pl_rd_err),
      .dma_txb_pl_rd_tag  (dma_txb_pl_rd_tag),
      .txb_dma_pl_rd_ready(txb_dma_pl_rd_ready),
      .beat_room          (beat_room),
      .frame_room         (frame_room),
      .frame_push         (frame_push),
      .beat_valid         (beat_valid),
      .beat_data          (beat_data),
      .beat_flags         (beat_flags),
      .crc_valid          (crc_in_valid),
      .crc_first          (crc_in_first),
      .crc_last           (crc_in_last),
      .crc_bytes          (crc_in_bytes)
  );

  // CRC beside the beat queue
  wire crc_out_valid;
  wire [CRC_W-1:0] crc_out;

  vdl_crc32_64 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (crc_in_first),
      .in_last  (crc_in_last),
      .in_data  (beat_data),
      .in_bytes (crc_in_bytes),
      .in_start (VDL_THDR_OFS[5:0]),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // Beat, CRC and frame queues
  /* verilator lint_off UNUSEDSIGNAL */  // queue flags checked by the bound assertions
  wire beat_in_ready;
  wire crc_in_ready;
  wire frame_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_valid;
  wire head_ready;
  wire [BEAT_W-1:0] head;
  wire crc_head_valid;
  wire crc_pop;
  wire [CRC_W-1:0] crc_head;
  wire [FRAME_W-1:0] frame_head;

  vdl_fifo_ram #(
      .WIDTH (BEAT_W),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_in_ready),
      .in_data  ({beat_flags, beat_data}),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (beat_count)
  );

  vdl_fifo #(
      .WIDTH (CRC_W),
      .DEPTH (FRAME_DEPTH),
      .ADDR_W(FRAME_ADDR_W)
  ) u_crcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_out_valid),
      .in_ready (crc_in_ready),
      .in_data  (crc_out),
      .out_valid(crc_head_valid),
      .out_ready(crc_pop),
      .out_data (crc_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vdl_fifo #(
      .WIDTH (FRAME_W),
      .DEPTH (FRAME_DEPTH),
      .ADDR_W(FRAME_ADDR_W)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(frame_push),
      .in_ready(frame_room),
      .in_data({
        hdr_info[TXB_QPN_LSB+:VDL_QPN_W],
        hdr_info[TXB_EVT_LSB+:VDL_EVT_W],
        hdr_info[TXB_FRAME_LEN_LSB+:VDL_FRAME_LEN_W]
      }),
      .out_valid(frame_head_valid),
      .out_ready(crc_pop),
      .out_data(frame_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Trailer patch
  wire [TXB_OUT_FLAGS_W-1:0] head_flags;
  wire [VDL_DATA_W-1:0] head_data;
  wire head_last;
  wire [TXB_LANE_W-1:0] head_keep_lane;
  wire head_tr_first;
  wire head_tr_next;
  wire [TXB_LANE_W-1:0] head_tr_lane;
  wire head_needs_crc;
  wire head_go;
  wire out_in_ready;
  wire [CRC_W-1:0] crc_sent;
  wire [VDL_DATA_W+CRC_W-1:0] crc_placed;
  wire [VDL_DATA_W-1:0] patched;
  reg [VDL_KEEP_W-1:0] head_keep;

  assign {head_flags, head_data} = head;
  assign head_last = head_flags[TXB_F_LAST];
  assign head_keep_lane = head_flags[TXB_F_KEEP_LSB+:TXB_LANE_W];
  assign head_tr_first = head_flags[TXB_F_TR_FIRST];
  assign head_tr_next = head_flags[TXB_F_TR_NEXT];
  assign head_tr_lane = head_flags[TXB_F_TR_LANE_LSB+:TXB_LANE_W];

  assign head_needs_crc = head_tr_first || head_tr_next;
  assign head_go = head_valid && (!head_needs_crc || crc_head_valid);
  assign head_ready = out_in_ready && (!head_needs_crc || crc_head_valid);
  assign crc_pop = head_go && out_in_ready && head_last;

  // The trailer is sent least significant byte first, and may run over into the last beat.
  assign crc_sent = head_flags[TXB_F_ERR] ? ~crc_head : crc_head;
  assign crc_placed = {{VDL_DATA_W{1'b0}}, crc_sent} << {head_tr_lane, 3'b000};
  assign patched = head_data |
      (head_tr_first ? crc_placed[VDL_DATA_W-1:0] : {VDL_DATA_W{1'b0}}) |
      (head_tr_next ? {{(VDL_DATA_W - CRC_W) {1'b0}}, crc_placed[VDL_DATA_W+:CRC_W]} : {VDL_DATA_W{1'b0}});

  always @(*) begin
    for (lane = 0; lane < VDL_KEEP_W; lane = lane + 1) begin
      head_keep[lane] = !head_last || lane <= head_keep_lane;
    end
  end

  // Output slice
  wire [OUT_W-1:0] out_data;

  vdl_skid #(
      .WIDTH    (OUT_W),
      .RESET_OUT(1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_go),
      .in_ready (out_in_ready),
      .in_data  ({head_last, head_keep, patched}),
      .out_valid(tx_axis_tvalid),
      .out_ready(tx_axis_tready),
      .out_data (out_data)
  );

  assign {tx_axis_tlast, tx_axis_tkeep, tx_axis_tdata} = out_data;

  // Count events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txb_obs_evt_valid <= 1'b0;
      txb_obs_evt_id    <= {VDL_EVT_W{1'b0}};
      txb_obs_evt_qpn   <= {VDL_QPN_W{1'b0}};
      txb_obs_evt_bytes <= {VDL_CHARGE_W{1'b0}};
    end else begin
      txb_obs_evt_valid <= crc_pop;
      if (crc_pop) begin
        {txb_obs_evt_qpn, txb_obs_evt_id} <= frame_head[VDL_FRAME_LEN_W+:VDL_QPN_W+VDL_EVT_W];
        txb_obs_evt_bytes <= {
          {(VDL_CHARGE_W - VDL_FRAME_LEN_W) {1'b0}}, frame_head[VDL_FRAME_LEN_W-1:0]
        };
      end
    end
  end

endmodule
