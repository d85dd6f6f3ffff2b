// Chunk and handle ownership check around vdl_rxp_buf
module rxp_buf_check (
    clk,
    rst_n,
    beat_valid,
    beat_first,
    beat_last,
    alloc_request,
    alloc_chunks,
    verdict,
    verdict_keep,
    keep_beats,
    free_valid,
    free_slot,
    track_chunk
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"

  localparam CHUNKS = 1 << RXP_CHUNK_W;
  localparam PENDING = 4;
  localparam LIVE = 4;
  localparam SPLIT = VDL_THDR_OFS * 8;

  input logic clk;
  input logic rst_n;
  input logic beat_valid;
  input logic beat_first;
  input logic beat_last;
  input logic alloc_request;
  input logic [RXP_CHUNK_COUNT_W-1:0] alloc_chunks;
  input logic verdict;
  input logic verdict_keep;
  input logic [RXP_BEATS_W-1:0] keep_beats;
  input logic free_valid;
  input logic [1:0] free_slot;
  input logic [RXP_CHUNK_W-1:0] track_chunk;

  // Frame beats
  logic [RXP_BEATS_W-1:0] beat_index;
  logic                   in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
      in_frame   <= 1'b0;
    end else if (beat_valid) begin
      beat_index <= beat_last ? '0 : beat_index == 7'd127 ? beat_index : beat_index + 1'b1;
      in_frame   <= !beat_last;
    end
  end

  logic [     RXP_CHUNK_W-1:0] chain_head;
  logic [     RXP_CHUNK_W-1:0] chain_tail;
  logic [RXP_CHUNK_COUNT_W-1:0] chain_count;
  logic                        keep_valid;
  logic                        drop_valid;
  logic [     RXP_CHUNK_W-1:0] verdict_head;
  logic [     RXP_CHUNK_W-1:0] verdict_tail;
  logic [RXP_CHUNK_COUNT_W-1:0] verdict_count;
  logic [     RXP_CHUNK_W-1:0] free_handle;
  logic [       RXP_CHUNK_W:0] free_count;
  logic                        free_issue;
  logic [            LIVE-1:0] live_valid;
  logic [LIVE-1:0][RXP_CHUNK_W-1:0] live_head;
  logic [LIVE-1:0][RXP_CHUNK_COUNT_W-1:0] live_count;
  logic [            LIVE-1:0] live_free;
  logic [                 1:0] keep_slot;
  logic                        keep_room;

  assign free_issue = free_valid && live_valid[free_slot];

  /* verilator lint_off PINCONNECTEMPTY */
  vdl_rxp_buf dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat_first         (beat_first),
      .beat_last          (beat_last),
      .beat_index         (beat_index),
      .beat_bytes         (7'd64),
      .beat_data          ('0),
      .prev_tail          ('0),
      .alloc_request      (alloc_request),
      .alloc_chunks       (alloc_chunks),
      .chain_head         (chain_head),
      .chain_tail         (chain_tail),
      .chain_count        (chain_count),
      .chain_fail         (),
      .keep_valid         (keep_valid),
      .keep_head          (verdict_head),
      .keep_tail          (verdict_tail),
      .keep_beats         (keep_beats),
      .drop_valid         (drop_valid),
      .drop_head          (verdict_head),
      .drop_tail          (verdict_tail),
      .drop_count         (verdict_count),
      .rxo_rxp_rd_valid   (1'b0),
      .rxo_rxp_rd_handle  ('0),
      .rxo_rxp_free_valid (free_issue),
      .rxo_rxp_free_handle(free_handle),
      .rxp_rxo_rd_ready   (),
      .rxp_rxo_data_valid (),
      .rxp_rxo_data       (),
      .rxp_rxo_data_last  (),
      .rxo_rxp_data_ready (1'b1),
      .free_count         (free_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Chains waiting for a verdict
  // A chain is complete in the cycle after its last beat, before the next frame can touch it.
  logic [PENDING-1:0][RXP_CHUNK_W-1:0] pending_head;
  logic [PENDING-1:0][RXP_CHUNK_W-1:0] pending_tail;
  logic [PENDING-1:0][RXP_CHUNK_COUNT_W-1:0] pending_count;
  logic [PENDING-1:0] pending_whole;
  logic [2:0] pending;
  logic frame_ended;
  logic [RXP_CHUNK_COUNT_W-1:0] frame_claim;
  logic capture;
  logic take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ended <= 1'b0;
      frame_claim <= '0;
    end else begin
      frame_ended <= beat_valid && beat_last;
      if (beat_valid && beat_first) frame_claim <= alloc_request ? alloc_chunks : '0;
    end
  end

  assign capture = frame_ended && chain_count != 0;
  assign take = verdict && pending != 0;
  assign verdict_head = pending_head[0];
  assign verdict_tail = pending_tail[0];
  assign verdict_count = pending_count[0];
  assign keep_valid = take && verdict_keep && pending_whole[0];
  assign drop_valid = take && !keep_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      pending_head  <= '0;
      pending_tail  <= '0;
      pending_count <= '0;
      pending_whole <= '0;
    end else begin
      if (take) begin
        pending_head  <= pending_head >> RXP_CHUNK_W;
        pending_tail  <= pending_tail >> RXP_CHUNK_W;
        pending_count <= pending_count >> RXP_CHUNK_COUNT_W;
        pending_whole <= pending_whole >> 1;
      end
      if (capture) begin
        pending_head[pending-3'(take)]  <= chain_head;
        pending_tail[pending-3'(take)]  <= chain_tail;
        pending_count[pending-3'(take)] <= chain_count;
        pending_whole[pending-3'(take)] <= chain_count == frame_claim;
      end
      pending <= pending + 3'(capture) - 3'(take);
    end
  end

  // Live handles, freed in any order

  assign free_handle = live_head[free_slot];

  always_comb begin
    keep_room = 1'b0;
    keep_slot = '0;
    for (int slot = LIVE - 1; slot >= 0; slot--) begin
      if (!live_valid[slot]) begin
        keep_room = 1'b1;
        keep_slot = slot[1:0];
      end
    end
    live_free = '0;
    if (free_issue) live_free[free_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_valid <= '0;
      live_head  <= '0;
      live_count <= '0;
    end else begin
      live_valid <= live_valid & ~live_free;
      if (keep_valid) begin
        live_valid[keep_slot] <= 1'b1;
        live_head[keep_slot]  <= verdict_head;
        live_count[keep_slot] <= verdict_count;
      end
    end
  end

  logic handle_live;

  always_comb begin
    handle_live = 1'b0;
    for (int slot = 0; slot < LIVE; slot++) begin
      if (live_valid[slot] && live_head[slot] == verdict_head) handle_live = 1'b1;
    end
  end

  // Frees reach the free list two cycles later
  logic                        free_s1;
  logic                        free_s2;
  logic [RXP_CHUNK_W-1:0]      free_head_s1;
  logic [RXP_CHUNK_W-1:0]      free_head_s2;
  logic [RXP_CHUNK_COUNT_W-1:0] free_count_s1;
  logic [RXP_CHUNK_COUNT_W-1:0] free_count_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_s1       <= 1'b0;
      free_s2       <= 1'b0;
      free_head_s1  <= '0;
      free_head_s2  <= '0;
      free_count_s1 <= '0;
      free_count_s2 <= '0;
    end else begin
      free_s1       <= free_issue;
      free_s2       <= free_s1;
      free_head_s1  <= free_handle;
      free_head_s2  <= free_head_s1;
      free_count_s1 <= live_count[free_slot];
      free_count_s2 <= free_count_s1;
    end
  end

  // Tracked chunk
  // We keep where the chunk is: in the free list at some position, in the chain being built,
  // waiting for a verdict, or behind a live handle. Drops and frees go to the front of the
  // list, dropped chain first, and a pop takes the front.
  localparam [2:0] AT_FREE = 3'd0;
  localparam [2:0] AT_CHAIN = 3'd1;
  localparam [2:0] AT_VERDICT = 3'd2;
  localparam [2:0] AT_HANDLE = 3'd3;

  logic                        pop;
  logic [RXP_CHUNK_W-1:0]      popped;
  logic [2:0]                  place;
  logic [RXP_CHUNK_W:0]        position;
  logic [RXP_CHUNK_COUNT_W-1:0] index;
  logic [2:0]                  frames_ahead;
  logic [RXP_CHUNK_W-1:0]      handle;
  logic                        tracked_popped;
  logic                        tracked_dropped;
  logic                        tracked_freed;
  logic [RXP_CHUNK_W:0]        spliced;
  logic [RXP_CHUNK_W:0]        taken;
  logic [RXP_CHUNK_W:0]        returned;

  assign pop = dut.pop;
  assign popped = dut.popped;
  assign tracked_popped = pop && place == AT_FREE && position == 0;
  assign tracked_dropped = drop_valid && place == AT_VERDICT && frames_ahead == 0;
  assign tracked_freed = free_s2 && place == AT_HANDLE && handle == free_head_s2;
  assign spliced = (drop_valid ? (RXP_CHUNK_W + 1)'(verdict_count) : '0) +
      (free_s2 ? (RXP_CHUNK_W + 1)'(free_count_s2) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place        <= AT_FREE;
      position     <= (RXP_CHUNK_W + 1)'(track_chunk);
      index        <= '0;
      frames_ahead <= '0;
      handle       <= '0;
    end else begin
      case (place)
        AT_FREE: begin
          if (tracked_popped) begin
            place <= AT_CHAIN;
            index <= beat_valid && beat_first ? '0 : chain_count;
          end else begin
            position <= position - (RXP_CHUNK_W + 1)'(pop) + spliced;
          end
        end
        AT_CHAIN: begin
          if (capture) begin
            place        <= AT_VERDICT;
            frames_ahead <= pending - 3'(take);
          end
        end
        AT_VERDICT: begin
          if (take) begin
            if (frames_ahead != 0) begin
              frames_ahead <= frames_ahead - 1'b1;
            end else if (keep_valid) begin
              place  <= AT_HANDLE;
              handle <= verdict_head;
            end else begin
              place    <= AT_FREE;
              position <= (RXP_CHUNK_W + 1)'(index);
            end
          end
        end
        default: begin
          if (tracked_freed) begin
            place    <= AT_FREE;
            position <= (drop_valid ? (RXP_CHUNK_W + 1)'(verdict_count) : '0) +
                (RXP_CHUNK_W + 1)'(index);
          end
        end
      endcase
    end
  end

  // Chunks out of the free list, and how often the tracked one was taken
  logic [15:0] tracked_takes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken         <= '0;
      returned      <= '0;
      tracked_takes <= '0;
    end else begin
      taken    <= taken + (RXP_CHUNK_W + 1)'(pop);
      returned <= returned + spliced;
      if (tracked_popped) tracked_takes <= tracked_takes + 1'b1;
    end
  end

`ifdef FORMAL
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  logic [RXP_CHUNK_W-1:0] track_chunk_first;

  always_ff @(posedge clk) track_chunk_first <= track_chunk;

  always_comb if (started) assume (track_chunk == track_chunk_first);

  // Parser side: frames of first to last beat, chunks asked at the first beat only, a kept
  // frame's beats matching its chunks, and one handle per free
  always_comb begin
    if (beat_valid) assume (beat_first == !in_frame);
    if (alloc_request) assume (beat_valid && beat_first);
    assume (alloc_chunks != 0 && alloc_chunks <= 5'd4);
    if (keep_valid) begin
      assume (keep_beats != 0 && keep_beats[RXP_BEATS_W-1:2] + 7'(keep_beats[1:0] != 0) ==
          7'(verdict_count));
    end
    if (capture) assume (pending - 3'(take) < PENDING);
    if (verdict_keep && take && pending_whole[0]) assume (keep_room);
  end

  a_pop_tracked :
  assert property (@(posedge clk) !rst_n || !pop || ((popped == track_chunk) == tracked_popped));

  a_free_count :
  assert property (@(posedge clk) !rst_n ||
      free_count == (RXP_CHUNK_W + 1)'(CHUNKS - taken + returned));

  a_free_splices :
  assert property (@(posedge clk) !rst_n || free_s2 == dut.splice_valid);

  a_handle_unique :
  assert property (@(posedge clk) !rst_n || !keep_valid || !handle_live);

  a_handle_is_chunk :
  assert property (@(posedge clk) !rst_n ||
      !(keep_valid && place == AT_VERDICT && frames_ahead == 0 && index == 0) ||
      verdict_head == track_chunk);
`endif

endmodule
