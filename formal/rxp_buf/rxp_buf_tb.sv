// Random frames, verdicts and frees for rxp_buf_check in the simulator
module rxp_buf_tb #(
    parameter CYCLES = 20000
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"

  logic clk;
  logic rst_n;
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic alloc_request;
  logic [RXP_CHUNK_COUNT_W-1:0] alloc_chunks;
  logic verdict;
  logic verdict_keep;
  logic [RXP_BEATS_W-1:0] keep_beats;
  logic free_valid;
  logic [1:0] free_slot;
  logic [RXP_CHUNK_W-1:0] track_chunk;

  rxp_buf_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .alloc_request(alloc_request),
      .alloc_chunks (alloc_chunks),
      .verdict      (verdict),
      .verdict_keep (verdict_keep),
      .keep_beats   (keep_beats),
      .free_valid   (free_valid),
      .free_slot    (free_slot),
      .track_chunk  (track_chunk)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  // Frames of one to eighteen beats claim one to four chunks, and some end early. Verdicts
  // keep or drop whole chains in order, and kept handles are freed in any order.
  initial begin
    int beats_left;

    rst_n         = 1'b0;
    beat_valid    = 1'b0;
    beat_first    = 1'b0;
    beat_last     = 1'b0;
    alloc_request = 1'b0;
    alloc_chunks  = 5'd1;
    verdict       = 1'b0;
    verdict_keep  = 1'b0;
    keep_beats    = '0;
    free_valid    = 1'b0;
    free_slot     = '0;
    track_chunk   = RXP_CHUNK_W'($urandom_range(7));
    beats_left    = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      alloc_request = 1'b0;
      beat_valid    = $urandom_range(3) != 0;
      if (beat_valid) begin
        beat_first = beats_left == 0;
        if (beat_first) begin
          alloc_chunks  = RXP_CHUNK_COUNT_W'($urandom_range(4, 1));
          alloc_request = $urandom_range(9) != 0;
          beats_left    = $urandom_range(3) == 0 ? $urandom_range(18, 1) :
              4 * int'(alloc_chunks) + 2;
        end
        beats_left = beats_left - 1;
        beat_last  = beats_left == 0;
      end

      verdict      = u_check.pending != 0 && ($urandom_range(2) == 0 ||
          u_check.capture && u_check.pending == 3'd4);
      verdict_keep = $urandom_range(1) && u_check.keep_room;
      keep_beats   = RXP_BEATS_W'(4 * (int'(u_check.verdict_count) - 1) + $urandom_range(4, 1));
      free_valid   = $urandom_range(3) == 0;
      free_slot    = 2'($urandom);
    end

    $display("rxp_buf_tb: %0d cycles, chunk %0d taken %0d times", CYCLES, track_chunk,
             u_check.tracked_takes);
    $finish;
  end

endmodule
