// Receive parser. Every MAC beat is registered once and never stalled. The fixed header fields
// of beat 0 and beat 1 are captured and checked as they pass, the CRC-32 runs one beat behind
// the input so that a trailer split across the last two beats is known before the CRC is
// closed, and the cycle after the last beat a frame record with every check except the CRC goes
// to the verdict stage. The CRC result follows separately, in frame order.
module vdl_rxp_parse (
    clk,
    rst_n,
    rx_axis_tready,
    rx_axis_tvalid,
    rx_axis_tuser,
    rx_axis_tlast,
    rx_axis_tkeep,
    rx_axis_tdata,
    ctx_init_done,
    host_cfg_mac,
    host_cfg_ip,
    host_cfg_udp_port,
    host_cfg_rx_enable,
    beat_valid,
    beat_first,
    beat_last,
    beat_index,
    beat_bytes,
    beat_data,
    prev_tail,
    alloc_request,
    alloc_chunks,
    chain_head,
    chain_tail,
    chain_count,
    chain_fail,
    frame_valid,
    frame_info,
    crc_valid,
    crc_value
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Line input
  output reg rx_axis_tready;
  input wire rx_axis_tvalid;
  input wire rx_axis_tuser;
  input wire rx_axis_tlast;
  input wire [VDL_KEEP_W-1:0] rx_axis_tkeep;
  input wire [VDL_DATA_W-1:0] rx_axis_tdata;

  // Configuration
  input wire ctx_init_done;
  input wire [VDL_MAC_W-1:0] host_cfg_mac;
  input wire [VDL_IP_W-1:0] host_cfg_ip;
  input wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  input wire host_cfg_rx_enable;

  // Beats to the buffer writer
  output reg beat_valid;
  output wire beat_first;
  output reg beat_last;
  output wire [RXP_BEATS_W-1:0] beat_index;
  output wire [RXP_BEATS_W-1:0] beat_bytes;
  output reg [VDL_DATA_W-1:0] beat_data;
  output wire [VDL_DATA_W-8*VDL_THDR_OFS-1:0] prev_tail;
  output wire alloc_request;
  output wire [RXP_CHUNK_COUNT_W-1:0] alloc_chunks;

  // Chunks the writer took for the frame that just ended
  input wire [RXP_CHUNK_W-1:0] chain_head;
  input wire [RXP_CHUNK_W-1:0] chain_tail;
  input wire [RXP_CHUNK_COUNT_W-1:0] chain_count;
  input wire chain_fail;

  // Frame records and CRC results
  output wire frame_valid;
  output wire [RXP_INFO_W-1:0] frame_info;
  output wire crc_valid;
  output wire [31:0] crc_value;

  localparam BYTES_W = RXP_BEATS_W;
  localparam [BYTES_W-1:0] FULL_BEAT = 7'd64;
  localparam [BYTES_W-1:0] TRAILER_BYTES = 7'd4;
  localparam [RXP_BEATS_W-1:0] LAST_INDEX = {RXP_BEATS_W{1'b1}};
  localparam SUM_W = 20;
  localparam B1_OFS = VDL_BEAT_BYTES - VDL_THDR_OFS;
  localparam [VDL_FRAME_LEN_W-1:0] IP_FRAME_EXTRA = VDL_IP_OFS;
  localparam [VDL_FRAME_LEN_W-1:0] UDP_FRAME_EXTRA = VDL_UDP_OFS;
  localparam [VDL_FRAME_LEN_W-1:0] MIN_FRAME = VDL_MIN_FRAME;
  localparam [VDL_FRAME_LEN_W-1:0] MAX_PAYLOAD = 4096;
  localparam [VDL_FRAME_LEN_W-1:0] PAYLOAD_BASE = VDL_MIN_FRAME - VDL_IP_OFS;

  integer i;

  // Input register
  reg beat_user;
  reg [VDL_KEEP_W-1:0] beat_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_axis_tready <= 1'b0;
      beat_valid     <= 1'b0;
      beat_last      <= 1'b0;
      beat_user      <= 1'b0;
    end else begin
      rx_axis_tready <= 1'b1;
      beat_valid     <= rx_axis_tvalid && rx_axis_tready;
      beat_last      <= rx_axis_tlast;
      beat_user      <= rx_axis_tuser;
    end
  end

  always @(posedge clk) begin
    if (rx_axis_tvalid && rx_axis_tready) begin
      beat_data <= rx_axis_tdata;
      beat_keep <= rx_axis_tkeep;
    end
  end

  // Frame position
  reg in_frame;
  reg [RXP_BEATS_W-1:0] next_index;
  reg user_seen;

  assign beat_first = !in_frame;
  assign beat_index = in_frame ? next_index : {RXP_BEATS_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      next_index <= {RXP_BEATS_W{1'b0}};
      user_seen  <= 1'b0;
    end else if (beat_valid) begin
      in_frame   <= !beat_last;
      next_index <= beat_index == LAST_INDEX ? LAST_INDEX : beat_index + 1'b1;
      user_seen  <= !beat_last && (user_seen && in_frame || beat_user);
    end
  end

  // Bytes in the beat, from the lowest clear keep bit
  wire keep_gap;
  wire [5:0] keep_gap_index;

  vdl_pri_enc #(
      .N    (VDL_KEEP_W),
      .IDX_W(6)
  ) u_keep (
      .vec  (~beat_keep),
      .found(keep_gap),
      .index(keep_gap_index)
  );

  assign beat_bytes = keep_gap ? {1'b0, keep_gap_index} : FULL_BEAT;

  // Header bytes in wire order, first byte most significant
  reg [VDL_DATA_W-1:0] wire_order;

  always @(*) begin
    for (i = 0; i < VDL_BEAT_BYTES; i = i + 1) begin
      wire_order[VDL_DATA_W-8-8*i+:8] = beat_data[8*i+:8];
    end
  end

  // Beat 0 fields and checks
  wire [VDL_MAC_W-1:0] rx_dmac;
  wire [15:0] rx_ethertype;
  wire [7:0] rx_ver_ihl;
  wire [1:0] rx_ecn;
  wire [15:0] rx_ip_len;
  wire [7:0] rx_proto;
  wire [VDL_IP_W-1:0] rx_dst_ip;
  wire [15:0] rx_udp_dport;
  wire [15:0] rx_udp_len;
  wire [7:0] rx_opcode;
  wire [7:0] rx_version;
  wire [31:0] rx_qpn;
  reg [SUM_W-1:0] rx_ip_sum;

  assign rx_dmac = wire_order[VDL_DATA_W-1-8*VDL_ETH_DST-:VDL_MAC_W];
  assign rx_ethertype = wire_order[VDL_DATA_W-1-8*VDL_ETH_TYPE-:16];
  assign rx_ver_ihl = wire_order[VDL_DATA_W-1-8*VDL_IP_OFS-:8];
  assign rx_ecn = wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+1)-6-:2];
  assign rx_ip_len = wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+2)-:16];
  assign rx_proto = wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+9)-:8];
  assign rx_dst_ip = wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+16)-:VDL_IP_W];
  assign rx_udp_dport = wire_order[VDL_DATA_W-1-8*(VDL_UDP_OFS+2)-:16];
  assign rx_udp_len = wire_order[VDL_DATA_W-1-8*(VDL_UDP_OFS+4)-:16];
  assign rx_opcode = wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_OPCODE)-:8];
  assign rx_version = wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_VERSION)-:8];
  assign rx_qpn = wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_QPN)-:32];

  // Ten header words summed as a tree, three adds deep
  reg [16:0] ip_pair[0:4];

  always @(*) begin
    for (i = 0; i < 5; i = i + 1) begin
      ip_pair[i] = {1'b0, wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+4*i)-:16]} +
          {1'b0, wire_order[VDL_DATA_W-1-8*(VDL_IP_OFS+4*i+2)-:16]};
    end
    rx_ip_sum = ({3'd0, ip_pair[0]} + {3'd0, ip_pair[1]}) + ({3'd0, ip_pair[2]} + {3'd0, ip_pair[3]}) +
        {3'd0, ip_pair[4]};
  end

  // Opcode classes
  wire opcode_known;
  wire opcode_to_loss;
  wire opcode_no_payload;
  wire opcode_needs_payload;

  assign opcode_known = rx_opcode <= VDL_OPC_NAK && rx_opcode != 8'h04 && rx_opcode != 8'h05;
  assign opcode_to_loss = rx_opcode == VDL_OPC_ACK || rx_opcode == VDL_OPC_NAK;
  assign opcode_no_payload = opcode_to_loss || rx_opcode == VDL_OPC_READ_REQ;
  assign opcode_needs_payload = rx_opcode == VDL_OPC_SEND_FIRST ||
      rx_opcode == VDL_OPC_SEND_MIDDLE || rx_opcode == VDL_OPC_WRITE_FIRST ||
      rx_opcode == VDL_OPC_WRITE_MIDDLE || rx_opcode == VDL_OPC_READ_RESP_FIRST ||
      rx_opcode == VDL_OPC_READ_RESP_MIDDLE;

  // Buffer chunks, one per 256 payload bytes as the IPv4 length claims, at least one
  wire frame_ready;
  wire [VDL_DMA_LEN_W-1:0] claimed_payload;
  wire claim_large;

  assign frame_ready = ctx_init_done && host_cfg_rx_enable;
  assign claimed_payload = rx_ip_len[VDL_DMA_LEN_W-1:0] - PAYLOAD_BASE[VDL_DMA_LEN_W-1:0];
  assign claim_large = rx_ip_len > {2'b00, PAYLOAD_BASE + MAX_PAYLOAD};
  assign alloc_request = beat_valid && beat_first && frame_ready && rx_dmac == host_cfg_mac &&
      opcode_known && !opcode_to_loss;
  assign alloc_chunks = rx_ip_len <= {2'b00, PAYLOAD_BASE + 14'd256} ? 5'd1 :
      claim_large ? 5'd16 : claimed_payload[12:8] + {4'd0, claimed_payload[7:0] != 8'd0};

  reg f0_ready;
  reg f0_mac_ok;
  reg f0_type_ok;
  reg f0_ip_ok;
  reg f0_port_ok;
  reg [SUM_W-1:0] f0_ip_sum;
  reg [15:0] f0_ip_len;
  reg [15:0] f0_udp_len;
  reg f0_ce;
  reg f0_known;
  reg f0_to_loss;
  reg f0_no_payload;
  reg f0_needs_payload;
  reg f0_qpn_ok;
  reg [VDL_QPN_W-1:0] f0_qpn;
  reg [VDL_OPC_W-1:0] f0_opcode;
  reg [VDL_FLAGS_W-1:0] f0_flags;
  reg [VDL_SYN_W-1:0] f0_syndrome;
  reg [VDL_PSN_W-1:0] f0_psn;
  reg [VDL_MSN_W-1:0] f0_msn;
  reg [VDL_LEN_W-1:0] f0_offset;
  reg [15:0] f0_msg_len_high;

  always @(posedge clk) begin
    if (beat_valid && beat_first) begin
      f0_ready <= frame_ready;
      f0_mac_ok <= rx_dmac == host_cfg_mac;
      f0_type_ok <= rx_ethertype == VDL_ETHERTYPE_IPV4;
      f0_ip_ok         <= rx_ver_ihl == VDL_IP_VER_IHL && rx_proto == VDL_IP_PROTO_UDP &&
          rx_dst_ip == host_cfg_ip;
      f0_port_ok <= rx_udp_dport == host_cfg_udp_port;
      f0_ip_sum <= rx_ip_sum;
      f0_ip_len <= rx_ip_len;
      f0_udp_len <= rx_udp_len;
      f0_ce <= rx_ecn == VDL_ECN_CE;
      f0_known <= opcode_known && rx_version == VDL_TH_VERSION_VALUE;
      f0_to_loss <= opcode_to_loss;
      f0_no_payload <= opcode_no_payload;
      f0_needs_payload <= opcode_needs_payload;
      f0_qpn_ok <= rx_qpn[31:VDL_QPN_W] == {(32 - VDL_QPN_W) {1'b0}};
      f0_qpn <= rx_qpn[VDL_QPN_W-1:0];
      f0_opcode <= rx_opcode;
      f0_flags <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_FLAGS)-:8];
      f0_syndrome      <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_SYNDROME)-(8-VDL_SYN_W)-:VDL_SYN_W];
      f0_psn <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_PSN+1)-:VDL_PSN_W];
      f0_msn <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_MSN+1)-:VDL_MSN_W];
      f0_offset <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_OFFSET)-:VDL_LEN_W];
      f0_msg_len_high <= wire_order[VDL_DATA_W-1-8*(VDL_THDR_OFS+VDL_TH_MSG_LEN)-:16];
    end
  end

  // Beat 1 fields
  reg [15:0] f1_msg_len_low;
  reg [VDL_ADDR_W-1:0] f1_raddr;
  reg [VDL_KEY_W-1:0] f1_rkey;
  reg [VDL_IMM_W-1:0] f1_imm;
  reg [VDL_TS_W-1:0] f1_ts;
  reg [RXP_TAIL_W-1:0] f1_tail;

  always @(posedge clk) begin
    if (beat_valid && beat_index == 7'd1) begin
      f1_msg_len_low <= wire_order[VDL_DATA_W-1-8*(VDL_TH_MSG_LEN+2-B1_OFS)-:16];
      f1_raddr       <= wire_order[VDL_DATA_W-1-8*(VDL_TH_RADDR-B1_OFS)-:VDL_ADDR_W];
      f1_rkey        <= wire_order[VDL_DATA_W-1-8*(VDL_TH_RKEY-B1_OFS)-:VDL_KEY_W];
      f1_imm         <= wire_order[VDL_DATA_W-1-8*(VDL_TH_IMM-B1_OFS)-:VDL_IMM_W];
      f1_ts          <= wire_order[VDL_DATA_W-1-8*(VDL_TH_TS-B1_OFS)-:VDL_TS_W];
      f1_tail        <= wire_order[VDL_DATA_W-1-8*(VDL_TH_SACK-B1_OFS)-:RXP_TAIL_W];
    end
  end

  // CRC, one beat behind
  // The beat is held until the next one shows whether it closes the CRC. A last beat of four
  // bytes or fewer holds only trailer, so the beat before it is the last one fed.
  reg pend_valid;
  reg pend_first;
  reg pend_last;
  reg [BYTES_W-1:0] pend_bytes;
  wire short_last;
  reg feed_valid;
  reg feed_last;
  reg [BYTES_W-1:0] feed_bytes;

  assign short_last = beat_last && beat_bytes <= TRAILER_BYTES;

  always @(*) begin
    feed_valid = 1'b0;
    feed_last  = 1'b0;
    feed_bytes = FULL_BEAT;
    if (pend_valid && pend_last) begin
      feed_valid = 1'b1;
      feed_last  = 1'b1;
      feed_bytes = pend_bytes - TRAILER_BYTES;
    end else if (pend_valid && beat_valid) begin
      feed_valid = 1'b1;
      feed_last  = short_last;
      feed_bytes = short_last ? FULL_BEAT - TRAILER_BYTES + beat_bytes : FULL_BEAT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_first <= 1'b0;
      pend_last  <= 1'b0;
      pend_bytes <= FULL_BEAT;
    end else if (beat_valid) begin
      pend_valid <= !(beat_first && beat_last) && !(short_last && !beat_first);
      pend_first <= beat_first;
      pend_last  <= beat_last;
      pend_bytes <= beat_bytes;
    end else if (feed_valid) begin
      pend_valid <= 1'b0;
    end
  end

  reg [VDL_DATA_W-1:0] prev_data;

  assign prev_tail = prev_data[VDL_DATA_W-1:8*VDL_THDR_OFS];

  always @(posedge clk) begin
    if (beat_valid) prev_data <= beat_data;
  end

  vdl_crc32_64 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid),
      .in_first (pend_first),
      .in_last  (feed_last),
      .in_data  (prev_data),
      .in_bytes (feed_bytes),
      .in_start (VDL_THDR_OFS[5:0]),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  // Frame end
  // The trailer ends with the last byte of the frame, so it starts at byte 60 of the previous
  // beat plus the bytes of the last one. A full last beat holds it in its top four bytes, which
  // leaves the select over the window below with 64 starts, one per value of the keep gap.
  wire [8*(VDL_BEAT_BYTES+3)-1:0] trailer_window;
  wire [31:0] trailer;

  assign trailer_window = {
    beat_data[8*(VDL_BEAT_BYTES-1)-1:0], prev_data[VDL_DATA_W-1:8*(VDL_BEAT_BYTES-4)]
  };
  assign trailer = keep_gap ? trailer_window[{1'b0, keep_gap_index, 3'b000}+:32] :
      beat_data[VDL_DATA_W-1-:32];

  reg e_valid;
  reg e_single;
  reg e_long;
  reg e_user;
  reg [VDL_FRAME_LEN_W-1:0] e_frame_len;
  reg [31:0] e_trailer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e_valid <= 1'b0;
    else e_valid <= beat_valid && beat_last;
  end

  always @(posedge clk) begin
    if (beat_valid && beat_last) begin
      e_single    <= beat_first;
      e_long      <= beat_index == LAST_INDEX;
      e_user      <= beat_user || (user_seen && in_frame);
      e_frame_len <= {1'b0, beat_index, 6'd0} + {7'd0, beat_bytes};
      e_trailer   <= trailer;
    end
  end

  // Checks that need the whole frame
  wire [16:0] sum_fold_once;
  wire [15:0] sum_folded;
  wire checksum_ok;
  wire [VDL_FRAME_LEN_W-1:0] payload_len;
  wire length_ok;
  wire payload_ok;
  reg early_fail;
  reg [VDL_DROP_W-1:0] early_reason;
  reg late_fail;
  reg [VDL_DROP_W-1:0] late_reason;

  assign sum_fold_once = {1'b0, f0_ip_sum[15:0]} + {13'd0, f0_ip_sum[SUM_W-1:16]};
  assign sum_folded = sum_fold_once[15:0] + {15'd0, sum_fold_once[16]};
  assign checksum_ok = sum_folded == 16'hffff;
  assign payload_len = e_frame_len - MIN_FRAME;
  assign length_ok = !e_long && e_frame_len >= MIN_FRAME &&
      f0_ip_len == {2'b00, e_frame_len - IP_FRAME_EXTRA} &&
      f0_udp_len == {2'b00, e_frame_len - UDP_FRAME_EXTRA};
  assign payload_ok = f0_no_payload ? payload_len == {VDL_FRAME_LEN_W{1'b0}} :
      payload_len <= MAX_PAYLOAD && (!f0_needs_payload || payload_len != {VDL_FRAME_LEN_W{1'b0}});

  always @(*) begin
    early_fail   = 1'b1;
    early_reason = VDL_DROP_NOT_READY;
    if (!f0_ready) early_reason = VDL_DROP_NOT_READY;
    else if (e_user) early_reason = VDL_DROP_FCS;
    else if (!f0_mac_ok) early_reason = VDL_DROP_MAC;
    else if (!f0_type_ok) early_reason = VDL_DROP_ETHERTYPE;
    else if (!f0_ip_ok) early_reason = VDL_DROP_IP_HEADER;
    else if (!checksum_ok) early_reason = VDL_DROP_IP_CHECKSUM;
    else if (!f0_port_ok) early_reason = VDL_DROP_UDP_PORT;
    else if (!length_ok) early_reason = VDL_DROP_LENGTH;
    else early_fail = 1'b0;
  end

  always @(*) begin
    late_fail   = 1'b1;
    late_reason = VDL_DROP_OPCODE;
    if (!f0_known) late_reason = VDL_DROP_OPCODE;
    else if (!payload_ok) late_reason = VDL_DROP_LENGTH;
    else if (!f0_qpn_ok) late_reason = VDL_DROP_QPN;
    else if (chain_fail) late_reason = VDL_DROP_BUFFER_FULL;
    else late_fail = 1'b0;
  end

  // Frame record
  wire [RXP_BEATS_W-1:0] payload_beats;

  assign payload_beats = payload_len == {VDL_FRAME_LEN_W{1'b0}} ? 7'd1 :
      payload_len[RXP_BEATS_W+5:6] + {6'd0, payload_len[5:0] != 6'd0};

  assign frame_valid = e_valid;
  assign frame_info = {
    f0_qpn,
    f0_opcode,
    f0_flags,
    f0_syndrome,
    f0_psn,
    f0_msn,
    f0_offset,
    f0_msg_len_high,
    f1_msg_len_low,
    f1_raddr,
    f1_rkey,
    f1_imm,
    f1_ts,
    f1_tail,
    payload_len[VDL_DMA_LEN_W-1:0],
    payload_beats,
    e_frame_len,
    f0_ce,
    early_fail,
    early_reason,
    late_fail,
    late_reason,
    !e_single,
    e_trailer,
    f0_to_loss,
    chain_head,
    chain_tail,
    chain_count
  };

endmodule
