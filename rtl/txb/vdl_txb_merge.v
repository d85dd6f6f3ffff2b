// Frame merger. A plan stage walks each packet as one header op, one op per payload beat and up
// to two flush ops, working out how far each beat's bytes rotate and which lanes they fill, and a
// rotate and a merge stage then join every beat with the partial one before it, so payload
// follows the header at byte 106 and a second segment follows the first with no gap. A segment
// starts at lane tag[5:0] of its first read beat, since vdl_sq puts the physical address modulo
// 64 in the payload read tag. Trailer lanes stay zero until the CRC is known.
module vdl_txb_merge (
    clk,
    rst_n,
    host_cfg_tx_enable,
    hdr_valid,
    hdr_ready,
    hdr_bytes,
    hdr_info,
    dma_txb_pl_rd_valid,
    dma_txb_pl_rd_data,
    dma_txb_pl_rd_first,
    dma_txb_pl_rd_last,
    dma_txb_pl_rd_err,
    dma_txb_pl_rd_tag,
    txb_dma_pl_rd_ready,
    beat_room,
    frame_room,
    frame_push,
    beat_valid,
    beat_data,
    beat_flags,
    crc_valid,
    crc_first,
    crc_last,
    crc_bytes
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
  input wire host_cfg_tx_enable;

  // Built headers
  input wire hdr_valid;
  output wire hdr_ready;
  input wire [TXB_HDR_W-1:0] hdr_bytes;
  input wire [TXB_FRAME_LEN_LSB-1:0] hdr_info;

  // Payload reads
  input wire dma_txb_pl_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_txb_pl_rd_data;
  input wire dma_txb_pl_rd_first;
  input wire dma_txb_pl_rd_last;
  input wire dma_txb_pl_rd_err;
  /* verilator lint_off UNUSEDSIGNAL */  // the upper tag bits belong to the requester
  input wire [VDL_TAG_W-1:0] dma_txb_pl_rd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire txb_dma_pl_rd_ready;

  // Room downstream
  input wire beat_room;
  input wire frame_room;
  output wire frame_push;

  // Merged beats
  output reg beat_valid;
  output reg [VDL_DATA_W-1:0] beat_data;
  output wire [TXB_OUT_FLAGS_W-1:0] beat_flags;
  output wire crc_valid;
  output wire crc_first;
  output wire crc_last;
  output wire [6:0] crc_bytes;

  localparam HDR_TAIL_W = TXB_HDR_W - VDL_DATA_W;
  localparam HDR_TAIL_BYTES = VDL_HDR_LEN - VDL_BEAT_BYTES;
  localparam BYTES_W = 7;
  localparam [BYTES_W-1:0] FULL_BEAT = 7'd64;

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_PAYLOAD = 2'd1;
  localparam [ST_W-1:0] ST_FLUSH = 2'd2;

  integer lane;

  // Plan state
  reg [ST_W-1:0] state;
  reg [TXB_LANE_W-1:0] fill;
  reg [TXB_BEAT_W-1:0] beat_index;
  reg segment;
  reg [TXB_LANE_W-1:0] seg_offset;
  reg packet_err;
  reg [VDL_SEG_COUNT_W-1:0] seg_count;
  reg [TXB_LANE_W-1:0] seg0_len;
  reg [TXB_LANE_W-1:0] seg1_len;
  reg [TXB_BEAT_W-1:0] end_beat;
  reg [TXB_LANE_W-1:0] end_lane;
  reg [TXB_BEAT_W-1:0] crc_beat;
  reg [TXB_LANE_W-1:0] crc_lane;
  reg [TXB_BEAT_W-1:0] tr_beat;
  reg [TXB_LANE_W-1:0] tr_lane;

  // Op choice
  wire start;
  wire data_fire;
  wire flush_fire;

  assign start = state == ST_IDLE && hdr_valid && host_cfg_tx_enable && beat_room && frame_room;
  assign txb_dma_pl_rd_ready = state == ST_PAYLOAD && beat_room;
  assign data_fire = txb_dma_pl_rd_ready && dma_txb_pl_rd_valid;
  assign flush_fire = state == ST_FLUSH && beat_room;
  assign hdr_ready = start;
  assign frame_push = start;

  // Byte range of a payload beat
  wire [TXB_LANE_W-1:0] range_offset;
  wire [TXB_LANE_W-1:0] range_len;
  wire [TXB_LANE_W-1:0] range_first;
  wire [TXB_LANE_W-1:0] range_last;
  wire [BYTES_W-1:0] range_end;
  wire [BYTES_W-1:0] range_count;
  wire [BYTES_W-1:0] fill_end;
  wire final_beat;
  wire data_emit;

  assign range_offset = dma_txb_pl_rd_first ? dma_txb_pl_rd_tag[TXB_LANE_W-1:0] : seg_offset;
  assign range_len = segment ? seg1_len : seg0_len;
  assign range_first = dma_txb_pl_rd_first ? range_offset : {TXB_LANE_W{1'b0}};
  assign range_last = range_offset + range_len - 1'b1;
  assign range_end = dma_txb_pl_rd_last ? {1'b0, range_last} + 1'b1 : FULL_BEAT;
  assign range_count = range_end - {1'b0, range_first};
  assign fill_end = {1'b0, fill} + range_count;
  assign final_beat = dma_txb_pl_rd_last && (segment || seg_count != 2'd2);
  assign data_emit = fill_end[BYTES_W-1] || final_beat;

  // Flags of the beat this op emits
  wire [TXB_FLAGS_W-1:0] emit_flags;
  wire at_end;
  wire at_crc_end;

  assign at_end = beat_index == end_beat;
  assign at_crc_end = beat_index == crc_beat;

  assign emit_flags[TXB_F_LAST] = at_end;
  assign emit_flags[TXB_F_KEEP_LSB+:TXB_LANE_W] = at_end ? end_lane : {TXB_LANE_W{1'b1}};
  assign emit_flags[TXB_F_TR_FIRST] = beat_index == tr_beat;
  assign emit_flags[TXB_F_TR_NEXT] = at_end && beat_index != tr_beat;
  assign emit_flags[TXB_F_TR_LANE_LSB+:TXB_LANE_W] = tr_lane;
  assign emit_flags[TXB_F_ERR] = packet_err || (data_fire && dma_txb_pl_rd_err);
  assign emit_flags[TXB_F_CRC] = beat_index <= crc_beat;
  assign emit_flags[TXB_F_CRC_FIRST] = 1'b0;
  assign emit_flags[TXB_F_CRC_LAST] = at_crc_end;
  assign emit_flags[TXB_F_CRC_BYTES_LSB+:BYTES_W] = at_crc_end ? {1'b0, crc_lane} + 1'b1 : FULL_BEAT;

  // The header beat is always full and always starts the CRC at the transport header.
  wire [TXB_FLAGS_W-1:0] header_flags;

  assign header_flags[TXB_F_LAST] = 1'b0;
  assign header_flags[TXB_F_KEEP_LSB+:TXB_LANE_W] = {TXB_LANE_W{1'b1}};
  assign header_flags[TXB_F_TR_FIRST] = 1'b0;
  assign header_flags[TXB_F_TR_NEXT] = 1'b0;
  assign header_flags[TXB_F_TR_LANE_LSB+:TXB_LANE_W] = {TXB_LANE_W{1'b0}};
  assign header_flags[TXB_F_ERR] = 1'b0;
  assign header_flags[TXB_F_CRC] = 1'b1;
  assign header_flags[TXB_F_CRC_FIRST] = 1'b1;
  assign header_flags[TXB_F_CRC_LAST] = 1'b0;
  assign header_flags[TXB_F_CRC_BYTES_LSB+:BYTES_W] = FULL_BEAT;

  // Plan stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      fill       <= {TXB_LANE_W{1'b0}};
      beat_index <= {TXB_BEAT_W{1'b0}};
      segment    <= 1'b0;
      seg_offset <= {TXB_LANE_W{1'b0}};
      packet_err <= 1'b0;
      seg_count  <= {VDL_SEG_COUNT_W{1'b0}};
      seg0_len   <= {TXB_LANE_W{1'b0}};
      seg1_len   <= {TXB_LANE_W{1'b0}};
      end_beat   <= {TXB_BEAT_W{1'b0}};
      end_lane   <= {TXB_LANE_W{1'b0}};
      crc_beat   <= {TXB_BEAT_W{1'b0}};
      crc_lane   <= {TXB_LANE_W{1'b0}};
      tr_beat    <= {TXB_BEAT_W{1'b0}};
      tr_lane    <= {TXB_LANE_W{1'b0}};
    end else begin
      if (start) begin
        state      <= hdr_info[TXB_SEG_COUNT_LSB+:VDL_SEG_COUNT_W] == 2'd0 ? ST_FLUSH : ST_PAYLOAD;
        fill       <= HDR_TAIL_BYTES[TXB_LANE_W-1:0];
        beat_index <= {{(TXB_BEAT_W - 1) {1'b0}}, 1'b1};
        segment    <= 1'b0;
        packet_err <= 1'b0;
        seg_count  <= hdr_info[TXB_SEG_COUNT_LSB+:VDL_SEG_COUNT_W];
        seg0_len   <= hdr_info[TXB_SEG0_LEN_LSB+:TXB_LANE_W];
        seg1_len   <= hdr_info[TXB_SEG1_LEN_LSB+:TXB_LANE_W];
        end_beat   <= hdr_info[TXB_END_BEAT_LSB+:TXB_BEAT_W];
        end_lane   <= hdr_info[TXB_END_LANE_LSB+:TXB_LANE_W];
        crc_beat   <= hdr_info[TXB_CRC_BEAT_LSB+:TXB_BEAT_W];
        crc_lane   <= hdr_info[TXB_CRC_LANE_LSB+:TXB_LANE_W];
        tr_beat    <= hdr_info[TXB_TR_BEAT_LSB+:TXB_BEAT_W];
        tr_lane    <= hdr_info[TXB_TR_LANE_LSB+:TXB_LANE_W];
      end

      if (data_fire) begin
        fill <= fill_end[TXB_LANE_W-1:0];
        if (data_emit) beat_index <= beat_index + 1'b1;
        if (dma_txb_pl_rd_first) seg_offset <= dma_txb_pl_rd_tag[TXB_LANE_W-1:0];
        if (dma_txb_pl_rd_last) segment <= 1'b1;
        if (dma_txb_pl_rd_err) packet_err <= 1'b1;
        if (final_beat) state <= at_end ? ST_IDLE : ST_FLUSH;
      end

      if (flush_fire) begin
        beat_index <= beat_index + 1'b1;
        if (at_end) state <= ST_IDLE;
      end
    end
  end

  reg p_valid;
  reg p_header;
  reg p_flush;
  reg p_emit;
  reg [VDL_DATA_W-1:0] p_data;
  reg [HDR_TAIL_W-1:0] p_hdr_tail;
  reg [TXB_LANE_W-1:0] p_rotate;
  reg [TXB_LANE_W-1:0] p_fill;
  reg [BYTES_W-1:0] p_fill_end;
  reg [TXB_FLAGS_W-1:0] p_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid  <= 1'b0;
      p_header <= 1'b0;
      p_flush  <= 1'b0;
      p_emit   <= 1'b0;
    end else begin
      p_valid  <= start || data_fire || flush_fire;
      p_header <= start;
      p_flush  <= flush_fire;
      p_emit   <= start || flush_fire || (data_fire && data_emit);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      p_data     <= hdr_bytes[VDL_DATA_W-1:0];
      p_hdr_tail <= hdr_bytes[TXB_HDR_W-1:VDL_DATA_W];
      p_rotate   <= {TXB_LANE_W{1'b0}};
      p_flags    <= header_flags;
    end else if (data_fire) begin
      p_data     <= dma_txb_pl_rd_data;
      p_rotate   <= fill - range_first;
      p_fill     <= fill;
      p_fill_end <= fill_end;
      p_flags    <= emit_flags;
    end else if (flush_fire) begin
      p_flags <= emit_flags;
    end
  end

  // Rotate stage
  // A payload byte at lane l lands on lane (l + p_rotate) mod 64 of the frame beat.
  wire [9:0] rotate_bits;
  wire [VDL_DATA_W-1:0] rotated;
  reg [VDL_BEAT_BYTES-1:0] keep_old;
  reg [VDL_BEAT_BYTES-1:0] take_new;
  reg [VDL_BEAT_BYTES-1:0] carry_new;

  assign rotate_bits = {1'b0, p_rotate, 3'b000};
  assign rotated = (p_data << rotate_bits) | (p_data >> (10'd512 - rotate_bits));

  always @(*) begin
    for (lane = 0; lane < VDL_BEAT_BYTES; lane = lane + 1) begin
      keep_old[lane]  = p_flush || (!p_header && lane < p_fill);
      take_new[lane]  = p_header || (!p_flush && lane >= p_fill && lane < p_fill_end);
      carry_new[lane] = !p_header && !p_flush && lane + VDL_BEAT_BYTES < p_fill_end;
    end
  end

  reg r_valid;
  reg r_header;
  reg r_emit;
  reg [VDL_DATA_W-1:0] r_data;
  reg [HDR_TAIL_W-1:0] r_hdr_tail;
  reg [VDL_BEAT_BYTES-1:0] r_keep_old;
  reg [VDL_BEAT_BYTES-1:0] r_take_new;
  reg [VDL_BEAT_BYTES-1:0] r_carry_new;
  reg [TXB_FLAGS_W-1:0] r_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      r_header <= 1'b0;
      r_emit   <= 1'b0;
    end else begin
      r_valid  <= p_valid;
      r_header <= p_valid && p_header;
      r_emit   <= p_valid && p_emit;
    end
  end

  always @(posedge clk) begin
    if (p_valid) begin
      r_data      <= rotated;
      r_hdr_tail  <= p_hdr_tail;
      r_keep_old  <= keep_old;
      r_take_new  <= take_new;
      r_carry_new <= carry_new;
      r_flags     <= p_flags;
    end
  end

  // Merge stage
  // Lanes of the partial beat above its fill are always zero, which the trailer patch relies on.
  reg [ VDL_DATA_W-1:0] partial;
  reg [TXB_FLAGS_W-1:0] m_flags;
  reg [ VDL_DATA_W-1:0] merged;
  reg [ VDL_DATA_W-1:0] carried;

  always @(*) begin
    for (lane = 0; lane < VDL_BEAT_BYTES; lane = lane + 1) begin
      merged[8*lane+:8]  = r_keep_old[lane] ? partial[8*lane+:8] :
          r_take_new[lane] ? r_data[8*lane+:8] : 8'h00;
      carried[8*lane+:8] = r_carry_new[lane] ? r_data[8*lane+:8] : 8'h00;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      if (r_header) partial <= {{(VDL_DATA_W - HDR_TAIL_W) {1'b0}}, r_hdr_tail};
      else if (r_emit) partial <= carried;
      else partial <= merged;
    end
    if (r_valid && r_emit) begin
      beat_data <= merged;
      m_flags   <= r_flags;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid <= 1'b0;
    else beat_valid <= r_valid && r_emit;
  end

  assign beat_flags = m_flags[TXB_OUT_FLAGS_W-1:0];
  assign crc_valid  = beat_valid && m_flags[TXB_F_CRC];
  assign crc_first  = m_flags[TXB_F_CRC_FIRST];
  assign crc_last   = m_flags[TXB_F_CRC_LAST];
  assign crc_bytes  = m_flags[TXB_F_CRC_BYTES_LSB+:BYTES_W];

endmodule
