// Per-packet values passed from the header builder to the frame merger. Segment lengths are
// kept modulo 64, which is all the merger needs to find the last byte of a segment.
localparam TXB_HDR_W = 8 * VDL_HDR_LEN;
localparam TXB_BEAT_W = 8;
localparam TXB_LANE_W = 6;

localparam TXB_TR_LANE_LSB = 0;
localparam TXB_TR_BEAT_LSB = TXB_TR_LANE_LSB + TXB_LANE_W;
localparam TXB_CRC_LANE_LSB = TXB_TR_BEAT_LSB + TXB_BEAT_W;
localparam TXB_CRC_BEAT_LSB = TXB_CRC_LANE_LSB + TXB_LANE_W;
localparam TXB_END_LANE_LSB = TXB_CRC_BEAT_LSB + TXB_BEAT_W;
localparam TXB_END_BEAT_LSB = TXB_END_LANE_LSB + TXB_LANE_W;
localparam TXB_SEG1_LEN_LSB = TXB_END_BEAT_LSB + TXB_BEAT_W;
localparam TXB_SEG0_LEN_LSB = TXB_SEG1_LEN_LSB + TXB_LANE_W;
localparam TXB_SEG_COUNT_LSB = TXB_SEG0_LEN_LSB + TXB_LANE_W;
localparam TXB_FRAME_LEN_LSB = TXB_SEG_COUNT_LSB + VDL_SEG_COUNT_W;
localparam TXB_EVT_LSB = TXB_FRAME_LEN_LSB + VDL_FRAME_LEN_W;
localparam TXB_QPN_LSB = TXB_EVT_LSB + VDL_EVT_W;
localparam TXB_INFO_W = TXB_QPN_LSB + VDL_QPN_W;

// Flags of a merged beat; the low TXB_OUT_FLAGS_W bits travel with it to the output
localparam TXB_F_LAST = 0;
localparam TXB_F_KEEP_LSB = 1;
localparam TXB_F_TR_FIRST = TXB_F_KEEP_LSB + TXB_LANE_W;
localparam TXB_F_TR_NEXT = TXB_F_TR_FIRST + 1;
localparam TXB_F_TR_LANE_LSB = TXB_F_TR_NEXT + 1;
localparam TXB_F_ERR = TXB_F_TR_LANE_LSB + TXB_LANE_W;
localparam TXB_OUT_FLAGS_W = TXB_F_ERR + 1;
localparam TXB_F_CRC = TXB_OUT_FLAGS_W;
localparam TXB_F_CRC_FIRST = TXB_F_CRC + 1;
localparam TXB_F_CRC_LAST = TXB_F_CRC_FIRST + 1;
localparam TXB_F_CRC_BYTES_LSB = TXB_F_CRC_LAST + 1;
localparam TXB_FLAGS_W = TXB_F_CRC_BYTES_LSB + 7;
