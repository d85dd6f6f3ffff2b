// Values of the last formal step, for the multiclock proof only
module step_history (
    input  wire [5:0] now,
    output reg        started,
    output reg  [5:0] last,
    output reg  [2:0] held_steps
);

  initial begin
    started    = 1'b0;
    held_steps = 3'd1;
  end

  // Updated on every step, whichever clock moves. held_steps counts how long bit 0 has kept
  // its level.
  always @($global_clock) begin
    started    <= 1'b1;
    last       <= now;
    held_steps <= now[0] != last[0] ? 3'd1 : held_steps == 3'd7 ? 3'd7 : held_steps + 3'd1;
  end

endmodule
