// Receive buffer. The 64 KB array is split into 256 chunks of four beats, and a frame takes
// chunks one per cycle from a linked free list from its first beat on, as many as its IPv4
// length claims. Payload is written realigned so that payload byte 0 sits in lane 0. A frame's
// chunks are linked in order and the first chunk is its handle, so a dropped frame or a freed
// handle goes back to the free list whole, by splicing head and tail, in one cycle.
module vdl_rxp_buf (
    clk,
    rst_n,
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
    keep_valid,
    keep_head,
    keep_tail,
    keep_beats,
    drop_valid,
    drop_head,
    drop_tail,
    drop_count,
    rxo_rxp_rd_valid,
    rxo_rxp_rd_handle,
    rxo_rxp_free_valid,
    rxo_rxp_free_handle,
    rxp_rxo_rd_ready,
    rxp_rxo_data_valid,
    rxp_rxo_data,
    rxp_rxo_data_last,
    rxo_rxp_data_ready,
    free_count
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPLIT = VDL_THDR_OFS * 8;

  input wire clk;
  input wire rst_n;

  // Beats from the parser
  input wire beat_valid;
  input wire beat_first;
  input wire beat_last;
  input wire [RXP_BEATS_W-1:0] beat_index;
  input wire [RXP_BEATS_W-1:0] beat_bytes;
  input wire [VDL_DATA_W-1:0] beat_data;
  input wire [VDL_DATA_W-SPLIT-1:0] prev_tail;
  input wire alloc_request;
  input wire [RXP_CHUNK_COUNT_W-1:0] alloc_chunks;

  // Chunks of the current frame
  output wire [RXP_CHUNK_W-1:0] chain_head;
  output reg [RXP_CHUNK_W-1:0] chain_tail;
  output reg [RXP_CHUNK_COUNT_W-1:0] chain_count;
  output reg chain_fail;

  // Verdicts
  input wire keep_valid;
  input wire [RXP_CHUNK_W-1:0] keep_head;
  input wire [RXP_CHUNK_W-1:0] keep_tail;
  input wire [RXP_BEATS_W-1:0] keep_beats;
  input wire drop_valid;
  input wire [RXP_CHUNK_W-1:0] drop_head;
  input wire [RXP_CHUNK_W-1:0] drop_tail;
  input wire [RXP_CHUNK_COUNT_W-1:0] drop_count;

  // Reads and frees
  input wire rxo_rxp_rd_valid;
  input wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_rd_handle;
  input wire rxo_rxp_free_valid;
  input wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_free_handle;
  output wire rxp_rxo_rd_ready;
  output wire rxp_rxo_data_valid;
  output wire [VDL_DATA_W-1:0] rxp_rxo_data;
  output wire rxp_rxo_data_last;
  input wire rxo_rxp_data_ready;
  output reg [RXP_CHUNK_W:0] free_count;

  localparam NUM_CHUNKS = 1 << RXP_CHUNK_W;
  localparam MAX_CHUNKS = 16;
  localparam BEAT_ADDR_W = RXP_CHUNK_W + 2;
  localparam BEAT_DEPTH = 1 << BEAT_ADDR_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_ADDR_W = 2;
  localparam [RXP_BEATS_W-1:0] FLUSH_MIN_BYTES = VDL_THDR_OFS + VDL_CRC_LEN + 1;
  localparam [RXP_BEATS_W-1:0] LAST_PAYLOAD_INDEX = 7'd65;

  integer i;

  // Free list and chunk links
  reg [RXP_CHUNK_W-1:0] next_chunk[0:NUM_CHUNKS-1];
  reg [RXP_CHUNK_W-1:0] free_head;
  reg [RXP_CHUNK_W-1:0] chunk_ids[0:MAX_CHUNKS-1];
  reg alloc_on;
  reg [RXP_CHUNK_COUNT_W-1:0] alloc_want;
  reg splice_valid;
  reg [RXP_CHUNK_W-1:0] splice_head;
  reg [RXP_CHUNK_W-1:0] splice_tail;
  reg [RXP_CHUNK_COUNT_W-1:0] splice_count;

  wire more_wanted;
  wire fits;
  wire pop;
  wire [RXP_CHUNK_W-1:0] popped;
  wire [RXP_CHUNK_W-1:0] rest;

  // A frame takes chunks only if all it claims are free at its first beat, so a frame that
  // does not fit takes none. Only one frame allocates at a time, and frees only add, so the
  // later pops of a frame that fitted always find a chunk.
  assign more_wanted = alloc_on && chain_count < alloc_want;
  assign fits = free_count >= {{(RXP_CHUNK_W + 1 - RXP_CHUNK_COUNT_W) {1'b0}}, alloc_chunks};
  assign pop = (alloc_request && fits) || (more_wanted && !(beat_valid && beat_first));
  assign popped = free_head;
  assign rest = pop ? next_chunk[free_head] : free_head;
  assign chain_head = chunk_ids[0];

  // A dropped frame and a freed handle may both come back in one cycle. The list becomes
  // dropped chain, freed chain, then the rest of the old list.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CHUNKS; i = i + 1) next_chunk[i] <= i[RXP_CHUNK_W-1:0] + 1'b1;
      free_head  <= {RXP_CHUNK_W{1'b0}};
      free_count <= NUM_CHUNKS[RXP_CHUNK_W:0];
    end else begin
      if (drop_valid && splice_valid) begin
        free_head               <= drop_head;
        next_chunk[drop_tail]   <= splice_head;
        next_chunk[splice_tail] <= rest;
      end else if (drop_valid) begin
        free_head             <= drop_head;
        next_chunk[drop_tail] <= rest;
      end else if (splice_valid) begin
        free_head               <= splice_head;
        next_chunk[splice_tail] <= rest;
      end else begin
        free_head <= rest;
      end

      if (pop && !(beat_valid && beat_first)) next_chunk[chain_tail] <= popped;

      free_count <= free_count - {{RXP_CHUNK_W{1'b0}}, pop} +
          {{(RXP_CHUNK_W + 1 - RXP_CHUNK_COUNT_W) {1'b0}}, drop_valid ? drop_count : 5'd0} +
          {{(RXP_CHUNK_W + 1 - RXP_CHUNK_COUNT_W) {1'b0}}, splice_valid ? splice_count : 5'd0};
    end
  end

  // Chunks of the frame being received
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_on    <= 1'b0;
      alloc_want  <= {RXP_CHUNK_COUNT_W{1'b0}};
      chain_tail  <= {RXP_CHUNK_W{1'b0}};
      chain_count <= {RXP_CHUNK_COUNT_W{1'b0}};
      chain_fail  <= 1'b0;
    end else if (beat_valid && beat_first) begin
      alloc_on    <= pop && !beat_last;
      alloc_want  <= alloc_chunks;
      chain_count <= {{(RXP_CHUNK_COUNT_W - 1) {1'b0}}, pop};
      chain_fail  <= alloc_request && !fits;
      if (pop) chain_tail <= popped;
    end else begin
      if (pop) begin
        chain_tail  <= popped;
        chain_count <= chain_count + 1'b1;
      end
      if (beat_valid && beat_last) alloc_on <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop) chunk_ids[beat_valid&&beat_first?4'd0 : chain_count[3:0]] <= popped;
  end

  // Payload writes
  // Payload beat j is lanes 42..63 of frame beat j+1 and lanes 0..41 of frame beat j+2. A last
  // beat of 47 bytes or more still holds payload above lane 41, which goes out as one more
  // write the next cycle, when the next frame cannot be writing yet.
  wire [5:0] write_index;
  wire [5:0] flush_index;
  wire body_write;
  wire flush_write;

  assign write_index = beat_index[5:0] - 6'd2;
  assign flush_index = beat_index[5:0] - 6'd1;
  assign body_write = beat_valid && beat_index >= 7'd2 && beat_index <= LAST_PAYLOAD_INDEX &&
      {1'b0, write_index[5:2]} < chain_count;
  assign flush_write = beat_valid && beat_last && !beat_first && beat_bytes >= FLUSH_MIN_BYTES &&
      beat_index <= LAST_PAYLOAD_INDEX - 1'b1 && {1'b0, flush_index[5:2]} < chain_count;

  reg flush_pending;
  reg [BEAT_ADDR_W-1:0] flush_addr;
  reg [VDL_DATA_W-SPLIT-1:0] flush_data;
  reg wr_en;
  reg [BEAT_ADDR_W-1:0] wr_addr;
  reg [VDL_DATA_W-1:0] wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
      wr_en         <= 1'b0;
    end else begin
      flush_pending <= flush_write;
      wr_en         <= body_write || flush_pending;
    end
  end

  always @(posedge clk) begin
    if (flush_write) begin
      flush_addr <= {chunk_ids[flush_index[5:2]], flush_index[1:0]};
      flush_data <= beat_data[VDL_DATA_W-1:SPLIT];
    end
    if (flush_pending) begin
      wr_addr <= flush_addr;
      wr_data <= {{SPLIT{1'b0}}, flush_data};
    end else if (body_write) begin
      wr_addr <= {chunk_ids[write_index[5:2]], write_index[1:0]};
      wr_data <= {beat_data[SPLIT-1:0], prev_tail};
    end
  end

  // Handle table, written when a frame is handed on
  reg [RXP_CHUNK_W-1:0] handle_tail [0:NUM_CHUNKS-1];
  reg [RXP_BEATS_W-1:0] handle_beats[0:NUM_CHUNKS-1];

  always @(posedge clk) begin
    if (keep_valid) begin
      handle_tail[keep_head]  <= keep_tail;
      handle_beats[keep_head] <= keep_beats;
    end
  end

  // Frees from the reader side, two cycles to the splice
  reg free_valid_s1;
  reg [RXP_CHUNK_W-1:0] free_handle_s1;
  wire [RXP_BEATS_W-1:0] free_beats;

  assign free_beats = handle_beats[free_handle_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_s1 <= 1'b0;
      splice_valid  <= 1'b0;
    end else begin
      free_valid_s1 <= rxo_rxp_free_valid;
      splice_valid  <= free_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (rxo_rxp_free_valid) free_handle_s1 <= rxo_rxp_free_handle;
    if (free_valid_s1) begin
      splice_head  <= free_handle_s1;
      splice_tail  <= handle_tail[free_handle_s1];
      splice_count <= free_beats[RXP_BEATS_W-1:2] + {4'd0, free_beats[1:0] != 2'd0};
    end
  end

  // Reader
  reg running;
  reg read_busy;
  reg [RXP_CHUNK_W-1:0] read_chunk;
  reg [1:0] read_sub;
  reg [RXP_BEATS_W-1:0] read_left;
  reg read_pending;
  reg read_pending_last;
  wire [OUT_ADDR_W:0] out_count;
  wire read_issue;
  wire read_accept;
  wire [VDL_DATA_W-1:0] ram_rd_data;

  assign rxp_rxo_rd_ready = running && !read_busy;
  assign read_accept = rxo_rxp_rd_valid && rxp_rxo_rd_ready;
  assign read_issue = read_busy && out_count + {{OUT_ADDR_W{1'b0}}, read_pending} < OUT_DEPTH;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running           <= 1'b0;
      read_busy         <= 1'b0;
      read_chunk        <= {RXP_CHUNK_W{1'b0}};
      read_sub          <= 2'd0;
      read_left         <= {RXP_BEATS_W{1'b0}};
      read_pending      <= 1'b0;
      read_pending_last <= 1'b0;
    end else begin
      running           <= 1'b1;
      read_pending      <= read_issue;
      read_pending_last <= read_issue && read_left == 7'd1;
      if (read_accept) begin
        read_busy  <= 1'b1;
        read_chunk <= rxo_rxp_rd_handle;
        read_sub   <= 2'd0;
        read_left  <= handle_beats[rxo_rxp_rd_handle];
      end else if (read_issue) begin
        read_sub  <= read_sub + 1'b1;
        read_left <= read_left - 1'b1;
        if (read_sub == 2'd3) read_chunk <= next_chunk[read_chunk];
        if (read_left == 7'd1) read_busy <= 1'b0;
      end
    end
  end

  vdl_ram_1r1w #(
      .WIDTH (VDL_DATA_W),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (read_issue),
      .rd_addr({read_chunk, read_sub}),
      .rd_data(ram_rd_data)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the reader issues only with room, checked by assertion
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (VDL_DATA_W + 1),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  ({read_pending_last, ram_rd_data}),
      .out_valid(rxp_rxo_data_valid),
      .out_ready(rxo_rxp_data_ready),
      .out_data ({rxp_rxo_data_last, rxp_rxo_data}),
      .count    (out_count)
  );

endmodule
