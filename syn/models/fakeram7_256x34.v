// Simulation model of the fakeram7_256x34 one-port SRAM macro
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  // The Liberty model has only timing, so we assume that rd_out holds while ce_in is low and
  // that a write leaves rd_out unknown until the next read.

  reg [33:0] memory[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {34{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
