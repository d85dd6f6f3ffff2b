// Transmit header builder. Data descriptors and the ACK/NAK lane share one three-stage pipeline:
// the first stage reads the QP's path entry and starts the IPv4 checksum, the second adds the
// destination address and works out where the payload end, CRC and trailer fall, and the third
// folds the checksum and lays out the 106 header bytes into a two-entry queue for the merger.
// The ACK lane wins over data descriptors whenever both are waiting.
module vdl_txb_hdr (
    clk,
    rst_n,
    host_cfg_mac,
    host_cfg_ip,
    host_cfg_udp_port,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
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
    hdr_valid,
    hdr_ready,
    hdr_bytes,
    hdr_info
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

  // Global configuration
  input wire [VDL_MAC_W-1:0] host_cfg_mac;
  input wire [VDL_IP_W-1:0] host_cfg_ip;
  input wire [VDL_PORT_W-1:0] host_cfg_udp_port;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the path words are kept here
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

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
  /* verilator lint_off UNUSEDSIGNAL */  // the merger needs segment lengths only modulo 64
  input wire [VDL_DMA_LEN_W-1:0] sq_txb_desc_seg0_len;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Built headers
  output wire hdr_valid;
  input wire hdr_ready;
  output wire [TXB_HDR_W-1:0] hdr_bytes;
  output wire [TXB_INFO_W-1:0] hdr_info;

  localparam PATH_W = VDL_MAC_W + VDL_IP_W + VDL_PORT_W + VDL_QPN_WIRE_W;
  localparam TAIL_W = 160;
  localparam SUM_W = 20;
  localparam [15:0] IP_CONST_SUM = {VDL_IP_VER_IHL, 8'h00} + VDL_IP_FLAGS_DF + {VDL_IP_TTL, VDL_IP_PROTO_UDP};
  localparam [VDL_FRAME_LEN_W-1:0] IP_OVERHEAD = VDL_MIN_FRAME - VDL_IP_OFS;
  localparam [VDL_FRAME_LEN_W-1:0] IP_HDR_BYTES = VDL_UDP_OFS - VDL_IP_OFS;
  localparam [VDL_FRAME_LEN_W-1:0] TH_LAST = VDL_HDR_LEN - 1;
  localparam [VDL_FRAME_LEN_W-1:0] TRAILER_FIRST = VDL_HDR_LEN;
  localparam [VDL_FRAME_LEN_W-1:0] FRAME_LAST = VDL_MIN_FRAME - 1;
  localparam FIFO_W = TXB_HDR_W + TXB_INFO_W;

  integer i;

  // Path table
  wire path_wr_en;
  wire [PATH_W-1:0] path_wr_data;
  wire [PATH_W-1:0] path_rd_data;

  assign path_wr_en = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_PATH];
  assign path_wr_data = {
    host_qp_wr_arg[VDL_MQ_ARG_DMAC_HI*VDL_AXIL_DATA_W+:VDL_MAC_W-VDL_AXIL_DATA_W],
    host_qp_wr_arg[VDL_MQ_ARG_DMAC_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W],
    host_qp_wr_arg[VDL_MQ_ARG_DEST_IP*VDL_AXIL_DATA_W+:VDL_IP_W],
    host_qp_wr_arg[VDL_MQ_ARG_SRC_PORT*VDL_AXIL_DATA_W+:VDL_PORT_W],
    host_qp_wr_arg[VDL_MQ_ARG_REMOTE_QPN*VDL_AXIL_DATA_W+:VDL_QPN_WIRE_W]
  };

  // Lane choice
  reg  running;
  reg  h1_valid;
  reg  h2_valid;
  wire fifo_in_ready;
  wire h2_advance;
  wire h2_load;
  wire h1_load;
  wire take_ack;

  assign h2_advance = h2_valid && fifo_in_ready;
  assign h2_load = h1_valid && (!h2_valid || h2_advance);
  assign h1_load = running && (!h1_valid || h2_load) && (loss_txb_ack_valid || sq_txb_desc_valid);
  assign take_ack = h1_load && loss_txb_ack_valid;
  assign txb_loss_ack_ready = running && (!h1_valid || h2_load);
  assign txb_sq_desc_ready = running && (!h1_valid || h2_load) && !loss_txb_ack_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  vdl_ram_1r1w #(
      .WIDTH (PATH_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_path (
      .clk    (clk),
      .wr_en  (path_wr_en),
      .wr_addr(host_qp_wr_qpn),
      .wr_data(path_wr_data),
      .rd_en  (h1_load),
      .rd_addr(loss_txb_ack_valid ? loss_txb_ack_qpn : sq_txb_desc_qpn),
      .rd_data(path_rd_data)
  );

  // Stage 1: descriptor fields and partial checksum
  wire [VDL_QPN_W-1:0] in_qpn;
  wire [VDL_OPC_W-1:0] in_opcode;
  wire [VDL_CLASS_W-1:0] in_class;
  wire [VDL_DMA_LEN_W-1:0] in_pay_len;
  wire in_imm_opcode;
  wire in_rdresp_opcode;
  wire [7:0] in_tos;
  wire [VDL_FRAME_LEN_W-1:0] in_ip_len;
  reg [TAIL_W-1:0] in_tail;
  reg [VDL_WINDOW-1:0] sack_wire;

  assign in_qpn = take_ack ? loss_txb_ack_qpn : sq_txb_desc_qpn;
  assign in_opcode = take_ack ? loss_txb_ack_opcode : sq_txb_desc_opcode;
  assign in_class = take_ack ? loss_txb_ack_class : sq_txb_desc_class;
  assign in_pay_len = take_ack ? {VDL_DMA_LEN_W{1'b0}} : sq_txb_desc_pay_len;
  assign in_imm_opcode = sq_txb_desc_opcode == VDL_OPC_WRITE_LAST_IMM ||
      sq_txb_desc_opcode == VDL_OPC_WRITE_ONLY_IMM;
  assign in_rdresp_opcode = sq_txb_desc_opcode >= VDL_OPC_READ_RESP_FIRST &&
      sq_txb_desc_opcode <= VDL_OPC_READ_RESP_ONLY;
  assign in_tos = {in_class, 3'b000, VDL_ECN_ECT0};
  assign in_ip_len = {1'b0, in_pay_len} + IP_OVERHEAD;

  // SACK bit i goes to bit i%8 of header byte 44 + i/8, the reverse of big-endian order.
  always @(*) begin
    for (i = 0; i < VDL_WINDOW / 8; i = i + 1) begin
      sack_wire[VDL_WINDOW-8-8*i+:8] = loss_txb_ack_sack[8*i+:8];
    end
  end

  always @(*) begin
    in_tail = {TAIL_W{1'b0}};
    if (take_ack) begin
      if (loss_txb_ack_opcode == VDL_OPC_ACK) in_tail = {sack_wire, loss_txb_ack_echo_ts};
      else in_tail = {{VDL_WINDOW{1'b0}}, loss_txb_ack_echo_ts};
    end else if (sq_txb_desc_opcode == VDL_OPC_READ_REQ) begin
      in_tail = {
        sq_txb_desc_sink_addr, sq_txb_desc_sink_key, {(TAIL_W - VDL_ADDR_W - VDL_KEY_W) {1'b0}}
      };
    end else if (in_rdresp_opcode) begin
      // The descriptor's immediate holds the READ request's timestamp.
      in_tail = {{(TAIL_W - VDL_TS_W) {1'b0}}, sq_txb_desc_imm};
    end
  end

  reg [VDL_QPN_W-1:0] h1_qpn;
  reg [VDL_OPC_W-1:0] h1_opcode;
  reg [VDL_FLAGS_W-1:0] h1_flags;
  reg [VDL_SYN_W-1:0] h1_syndrome;
  reg [VDL_PSN_W-1:0] h1_psn;
  reg [VDL_MSN_W-1:0] h1_msn;
  reg [VDL_LEN_W-1:0] h1_offset;
  reg [VDL_LEN_W-1:0] h1_msg_len;
  reg [VDL_ADDR_W-1:0] h1_raddr;
  reg [VDL_KEY_W-1:0] h1_rkey;
  reg [VDL_IMM_W-1:0] h1_imm;
  reg [VDL_TS_W-1:0] h1_ts;
  reg [TAIL_W-1:0] h1_tail;
  reg [VDL_DMA_LEN_W-1:0] h1_pay_len;
  reg [VDL_SEG_COUNT_W-1:0] h1_seg_count;
  reg [TXB_LANE_W-1:0] h1_seg0_len;
  reg [7:0] h1_tos;
  reg [VDL_FRAME_LEN_W-1:0] h1_ip_len;
  reg [VDL_IP_W-1:0] h1_src_ip;
  reg [SUM_W-1:0] h1_sum;
  reg [VDL_EVT_W-1:0] h1_evt;
  reg h1_path_fwd;
  reg [PATH_W-1:0] h1_path;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) h1_valid <= 1'b0;
    else if (h1_load) h1_valid <= 1'b1;
    else if (h2_load) h1_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (h1_load) begin
      h1_qpn <= in_qpn;
      h1_opcode <= in_opcode;
      h1_flags <= take_ack ? {VDL_FLAGS_W{1'b0}} : sq_txb_desc_flags;
      h1_syndrome  <= take_ack && loss_txb_ack_opcode == VDL_OPC_NAK ? loss_txb_ack_syndrome : VDL_SYN_NONE;
      h1_psn <= take_ack ? loss_txb_ack_psn : sq_txb_desc_psn;
      h1_msn       <= take_ack ? (loss_txb_ack_opcode == VDL_OPC_ACK ? loss_txb_ack_msn : {VDL_MSN_W{1'b0}}) :
          sq_txb_desc_msn;
      h1_offset <= take_ack ? {VDL_LEN_W{1'b0}} : sq_txb_desc_offset;
      h1_msg_len <= take_ack ? {VDL_LEN_W{1'b0}} : sq_txb_desc_msg_len;
      h1_raddr <= take_ack ? {VDL_ADDR_W{1'b0}} : sq_txb_desc_raddr;
      h1_rkey <= take_ack ? {VDL_KEY_W{1'b0}} : sq_txb_desc_rkey;
      h1_imm <= !take_ack && in_imm_opcode ? sq_txb_desc_imm : {VDL_IMM_W{1'b0}};
      h1_ts <= take_ack ? {VDL_TS_W{1'b0}} : sq_txb_desc_ts;
      h1_tail <= in_tail;
      h1_pay_len <= in_pay_len;
      h1_seg_count <= take_ack ? {VDL_SEG_COUNT_W{1'b0}} : sq_txb_desc_seg_count;
      h1_seg0_len  <= sq_txb_desc_seg_count == 2'd2 ? sq_txb_desc_seg0_len[TXB_LANE_W-1:0] :
          sq_txb_desc_pay_len[TXB_LANE_W-1:0];
      h1_tos <= in_tos;
      h1_ip_len <= in_ip_len;
      h1_src_ip <= host_cfg_ip;
      h1_sum       <= {4'd0, IP_CONST_SUM} + {12'd0, in_tos} + {6'd0, in_ip_len} +
          {4'd0, host_cfg_ip[31:16]} + {4'd0, host_cfg_ip[15:0]};
      h1_evt       <= !take_ack ? VDL_EVT_TX_PACKET :
          loss_txb_ack_opcode == VDL_OPC_NAK ? VDL_EVT_NAK_SENT : VDL_EVT_ACK_SENT;
    end
  end

  // A path write to the QP being built overrides what the RAM read returned, both in the read
  // cycle (the RAM gives old data) and while the stage waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_path_fwd <= 1'b0;
    end else if (h1_load) begin
      h1_path_fwd <= path_wr_en && host_qp_wr_qpn == in_qpn;
    end else if (h1_valid && path_wr_en && host_qp_wr_qpn == h1_qpn) begin
      h1_path_fwd <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (path_wr_en && (h1_load ? host_qp_wr_qpn == in_qpn : host_qp_wr_qpn == h1_qpn)) begin
      h1_path <= path_wr_data;
    end
  end

  // Stage 2: destination address, checksum sum, payload and trailer positions
  wire [PATH_W-1:0] path;
  wire [VDL_FRAME_LEN_W-1:0] th_end;
  wire [VDL_FRAME_LEN_W-1:0] trailer_start;
  wire [VDL_FRAME_LEN_W-1:0] frame_end;

  assign path = h1_path_fwd ? h1_path : path_rd_data;
  assign th_end = {1'b0, h1_pay_len} + TH_LAST;
  assign trailer_start = {1'b0, h1_pay_len} + TRAILER_FIRST;
  assign frame_end = {1'b0, h1_pay_len} + FRAME_LAST;

  reg [VDL_MAC_W-1:0] h2_dmac;
  reg [VDL_IP_W-1:0] h2_dst_ip;
  reg [VDL_PORT_W-1:0] h2_src_port;
  reg [VDL_QPN_WIRE_W-1:0] h2_rqpn;
  reg [VDL_IP_W-1:0] h2_src_ip;
  reg [SUM_W-1:0] h2_sum;
  reg [7:0] h2_tos;
  reg [VDL_FRAME_LEN_W-1:0] h2_ip_len;
  reg [VDL_FRAME_LEN_W-1:0] h2_udp_len;
  reg [VDL_OPC_W-1:0] h2_opcode;
  reg [VDL_FLAGS_W-1:0] h2_flags;
  reg [VDL_SYN_W-1:0] h2_syndrome;
  reg [VDL_PSN_W-1:0] h2_psn;
  reg [VDL_MSN_W-1:0] h2_msn;
  reg [VDL_LEN_W-1:0] h2_offset;
  reg [VDL_LEN_W-1:0] h2_msg_len;
  reg [VDL_ADDR_W-1:0] h2_raddr;
  reg [VDL_KEY_W-1:0] h2_rkey;
  reg [VDL_IMM_W-1:0] h2_imm;
  reg [VDL_TS_W-1:0] h2_ts;
  reg [TAIL_W-1:0] h2_tail;
  reg [TXB_INFO_W-1:0] h2_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) h2_valid <= 1'b0;
    else if (h2_load) h2_valid <= 1'b1;
    else if (h2_advance) h2_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (h2_load) begin
      {h2_dmac, h2_dst_ip, h2_src_port, h2_rqpn} <= path;
      h2_src_ip <= h1_src_ip;
      h2_sum      <= h1_sum + {4'd0, path[VDL_PORT_W+VDL_QPN_WIRE_W+16+:16]} +
          {4'd0, path[VDL_PORT_W+VDL_QPN_WIRE_W+:16]};
      h2_tos <= h1_tos;
      h2_ip_len <= h1_ip_len;
      h2_udp_len <= h1_ip_len - IP_HDR_BYTES;
      h2_opcode <= h1_opcode;
      h2_flags <= h1_flags;
      h2_syndrome <= h1_syndrome;
      h2_psn <= h1_psn;
      h2_msn <= h1_msn;
      h2_offset <= h1_offset;
      h2_msg_len <= h1_msg_len;
      h2_raddr <= h1_raddr;
      h2_rkey <= h1_rkey;
      h2_imm <= h1_imm;
      h2_ts <= h1_ts;
      h2_tail <= h1_tail;
      h2_info <= {
        h1_qpn,
        h1_evt,
        frame_end + 1'b1,
        h1_seg_count,
        h1_seg0_len,
        h1_pay_len[TXB_LANE_W-1:0] - h1_seg0_len,
        frame_end[VDL_FRAME_LEN_W-1:6],
        frame_end[5:0],
        th_end[VDL_FRAME_LEN_W-1:6],
        th_end[5:0],
        trailer_start[VDL_FRAME_LEN_W-1:6],
        trailer_start[5:0]
      };
    end
  end

  // Stage 3: fold the checksum and lay out the bytes
  wire [16:0] fold_once;
  wire [15:0] fold_twice;
  wire [15:0] ip_checksum;
  wire [TXB_HDR_W-1:0] header_wire;
  reg [TXB_HDR_W-1:0] header_lanes;

  assign fold_once = {1'b0, h2_sum[15:0]} + {13'd0, h2_sum[SUM_W-1:16]};
  assign fold_twice = fold_once[15:0] + {15'd0, fold_once[16]};
  assign ip_checksum = ~fold_twice;

  // Fields in wire order, first byte most significant
  assign header_wire = {
    h2_dmac,
    host_cfg_mac,
    VDL_ETHERTYPE_IPV4,
    VDL_IP_VER_IHL,
    h2_tos,
    2'b00,
    h2_ip_len,
    16'h0000,
    VDL_IP_FLAGS_DF,
    VDL_IP_TTL,
    VDL_IP_PROTO_UDP,
    ip_checksum,
    h2_src_ip,
    h2_dst_ip,
    h2_src_port,
    host_cfg_udp_port,
    2'b00,
    h2_udp_len,
    16'h0000,
    h2_opcode,
    h2_flags,
    VDL_TH_VERSION_VALUE,
    5'b00000,
    h2_syndrome,
    8'h00,
    h2_rqpn,
    8'h00,
    h2_psn,
    8'h00,
    h2_msn,
    h2_offset,
    h2_msg_len,
    h2_raddr,
    h2_rkey,
    h2_imm,
    h2_ts,
    h2_tail
  };

  always @(*) begin
    for (i = 0; i < VDL_HDR_LEN; i = i + 1) begin
      header_lanes[8*i+:8] = header_wire[TXB_HDR_W-8-8*i+:8];
    end
  end

  // Header queue
  wire [FIFO_W-1:0] fifo_out_data;

  vdl_fifo #(
      .WIDTH (FIFO_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h2_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({h2_info, header_lanes}),
      .out_valid(hdr_valid),
      .out_ready(hdr_ready),
      .out_data (fifo_out_data),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {hdr_info, hdr_bytes} = fifo_out_data;

endmodule
