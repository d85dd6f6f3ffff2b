// Single-port RAM wrapper
module vdl_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output reg  [ WIDTH-1:0] rd_data
);

  // A write leaves rd_data undefined for the next cycle. The model holds the previous word,
  // but the macros do not, so callers must not use rd_data after a write.

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (wr_en) memory[addr] <= wr_data;
      else rd_data <= memory[addr];
    end
  end

endmodule
