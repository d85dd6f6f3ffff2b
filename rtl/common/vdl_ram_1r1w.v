// Simple dual-port RAM wrapper, one read port and one write port
module vdl_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // A read of the address written in the same cycle returns the old word. Callers that can
  // read what they have just written must forward the write data themselves.

`ifdef VDL_RAM_BEHAVIOURAL
  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) memory[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en) rd_data <= memory[rd_addr];
  end
`else
  // Macro tiling is selected by the synthesis configuration and is not mapped yet.
  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) memory[wr_addr] <= wr_data;
  end

  always @(posedge clk) begin
    if (rd_en) rd_data <= memory[rd_addr];
  end
`endif

endmodule
