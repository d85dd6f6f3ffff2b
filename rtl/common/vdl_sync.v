// Multi-flop synchronizer wrapper
module vdl_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // Each bit is synchronized on its own, so a multi-bit d must be a level that is stable while
  // it crosses (a handshake or Gray-coded value), never a bus sampled mid-change.

  genvar stage;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      reg [WIDTH-1:0] value;

      if (stage == 0) begin : g_first
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) value <= {WIDTH{1'b0}};
          else value <= d;
        end
      end else begin : g_next
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) value <= {WIDTH{1'b0}};
          else value <= g_stage[stage-1].value;
        end
      end
    end
  endgenerate

  assign q = g_stage[STAGES-1].value;

endmodule
