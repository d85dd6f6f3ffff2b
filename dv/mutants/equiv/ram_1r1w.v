// Proof stand-in for the RAM wrapper. The array is a black box shared by both designs, so its
// read word is the same on both sides as long as every access it sees is the same.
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

  // Array access, registered
  // The proof cuts the design at every array pin. The pins are registers, so the enable still
  // qualifies the address and data in the logic that drives them, which are zeroed while the
  // enable is low because the array ignores them then.
  reg              array_wr_en;
  reg [ADDR_W-1:0] array_wr_addr;
  reg [ WIDTH-1:0] array_wr_data;
  reg [ADDR_W-1:0] array_rd_addr;
  wire [WIDTH-1:0] array_word;

  always @(posedge clk) begin
    array_wr_en   <= wr_en;
    array_wr_addr <= wr_en ? wr_addr : {ADDR_W{1'b0}};
    array_wr_data <= wr_en ? wr_data : {WIDTH{1'b0}};
    array_rd_addr <= rd_addr;
  end

  vdl_ram_array #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk    (clk),
      .wr_en  (array_wr_en),
      .wr_addr(array_wr_addr),
      .wr_data(array_wr_data),
      .rd_addr(array_rd_addr),
      .rd_word(array_word)
  );

  always @(posedge clk) begin
    if (rd_en) rd_data <= array_word;
  end

endmodule
