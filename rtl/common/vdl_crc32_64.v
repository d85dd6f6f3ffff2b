// CRC-32 (IEEE 802.3, as zlib computes it) over a stream of 64-byte beats, one beat per cycle.
// Every beat is folded into the register as if it were full, with absent bytes zeroed: the data
// goes through a constant 512-to-32 matrix and the register through the 64-byte advance matrix.
// A first beat starting at byte S uses a constant in place of the advanced register: the
// initial value advanced over the 64 - S bytes from S to the end of the beat. After the last beat, the zero bytes above its end are
// taken back out with rewind matrices (the advance matrix is invertible), 0..7 bytes and then
// 0..56 bytes in steps of 8, and the result is inverted.
module vdl_crc32_64 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire         in_first,
    input  wire         in_last,
    input  wire [511:0] in_data,
    input  wire [  6:0] in_bytes,
    input  wire [  5:0] in_start,
    output reg          out_valid,
    output reg  [ 31:0] out_crc
);

  `include "vdl_crc32_64_tables.vh"

  // Cycles from the in_last beat to out_valid
  /* verilator lint_off UNUSEDPARAM */  // kept as the latency figure that callers and the checker quote
  localparam LATENCY = 4;
  /* verilator lint_on UNUSEDPARAM */

  localparam CRC_W = 32;
  localparam BEAT_BYTES = 64;
  localparam DATA_W = 512;
  localparam CHUNKS = 8;
  localparam CHUNK_W = DATA_W / CHUNKS;
  localparam REWIND_W = 6;
  localparam REWIND_PART_W = 3;

  genvar byte_index;
  genvar chunk;
  genvar bit_index;
  integer                  part;

  // Stage 1: byte mask and partial products per chunk
  wire    [           5:0] first_byte;
  wire    [BEAT_BYTES-1:0] byte_valid;
  wire    [    DATA_W-1:0] masked_data;
  wire    [     CRC_W-1:0] partial        [0:CHUNKS-1];

  reg                      valid_s1;
  reg                      first_s1;
  reg                      last_s1;
  reg     [     CRC_W-1:0] partial_s1     [0:CHUNKS-1];
  reg     [     CRC_W-1:0] first_state_s1;
  reg     [  REWIND_W-1:0] rewind_s1;

  assign first_byte = in_first ? in_start : 6'd0;
  assign byte_valid = ({BEAT_BYTES{1'b1}} << first_byte) & ~({BEAT_BYTES{1'b1}} << in_bytes);

  generate
    for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin : g_mask
      assign masked_data[8*byte_index+:8] = in_data[8*byte_index+:8] & {8{byte_valid[byte_index]}};
    end

    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin : g_bit
        assign partial[chunk][bit_index] = ^(masked_data[chunk*CHUNK_W+:CHUNK_W] &
            CRC_DATA_MATRIX[bit_index*DATA_W+chunk*CHUNK_W+:CHUNK_W]);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      first_s1 <= in_valid && in_first;
      last_s1  <= in_valid && in_last;
    end
  end

  // The rewind count is 64 - in_bytes taken modulo 64, so a full last beat rewinds nothing.
  always @(posedge clk) begin
    if (in_valid) begin
      for (part = 0; part < CHUNKS; part = part + 1) partial_s1[part] <= partial[part];
      first_state_s1 <= CRC_FIRST_STATE[in_start*CRC_W+:CRC_W];
      rewind_s1      <= 6'd0 - in_bytes[5:0];
    end
  end

  // Stage 2: running register
  reg  [   CRC_W-1:0] beat_sum;
  wire [   CRC_W-1:0] advanced;

  reg                 valid_s2;
  reg  [   CRC_W-1:0] state_s2;
  reg  [REWIND_W-1:0] rewind_s2;

  always @(*) begin
    beat_sum = {CRC_W{1'b0}};
    for (part = 0; part < CHUNKS; part = part + 1) beat_sum = beat_sum ^ partial_s1[part];
  end

  generate
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin : g_advance
      assign advanced[bit_index] = ^(state_s2 & CRC_BEAT_ADVANCE[bit_index*CRC_W+:CRC_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1 && last_s1;
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      state_s2  <= (first_s1 ? first_state_s1 : advanced) ^ beat_sum;
      rewind_s2 <= rewind_s1;
    end
  end

  // Stage 3: rewind by 0..7 bytes
  wire [REWIND_PART_W-1:0] rewind_low;
  wire [        CRC_W-1:0] rewound_low;

  reg                      valid_s3;
  reg  [        CRC_W-1:0] state_s3;
  reg  [REWIND_PART_W-1:0] rewind_high_s3;

  assign rewind_low = rewind_s2[REWIND_PART_W-1:0];

  generate
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin : g_rewind_low
      assign rewound_low[bit_index] = ^(state_s2 &
          CRC_REWIND_LOW[(rewind_low*CRC_W+bit_index)*CRC_W+:CRC_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      state_s3       <= rewound_low;
      rewind_high_s3 <= rewind_s2[REWIND_W-1:REWIND_PART_W];
    end
  end

  // Stage 4: rewind by multiples of 8 bytes and invert
  wire [CRC_W-1:0] rewound_high;

  generate
    for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin : g_rewind_high
      assign rewound_high[bit_index] = ^(state_s3 &
          CRC_REWIND_HIGH[(rewind_high_s3*CRC_W+bit_index)*CRC_W+:CRC_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_s3;
  end

  always @(posedge clk) begin
    if (valid_s3) out_crc <= ~rewound_high;
  end

endmodule
