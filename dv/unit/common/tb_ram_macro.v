// Macro-tiled RAM wrappers checked against plain arrays, one instance per tile shape
module tb_ram_macro (
    input  wire        clk,
    input  wire        wr_en,
    input  wire [11:0] wr_addr,
    input  wire [63:0] wr_seed,
    input  wire        rd_en,
    input  wire [11:0] rd_addr,
    output reg  [31:0] errors,
    output reg  [31:0] checks,
    output reg  [31:0] collisions
);

  localparam NUM_1R1W = 4;
  localparam NUM_1P = 10;
  localparam NUM_RAMS = NUM_1R1W + NUM_1P;
  localparam DATA_MAX = 256;

  // Shapes that pick each tile kind, with partial banks and padded columns among them
  function integer ram_width;
    input integer index;
    begin
      case (index)
        0: ram_width = 100;
        1: ram_width = 200;
        2: ram_width = 128;
        3: ram_width = 64;
        4: ram_width = 101;
        5: ram_width = 65;
        6: ram_width = 76;
        7: ram_width = 43;
        8: ram_width = 29;
        9: ram_width = 33;
        10: ram_width = 193;
        11: ram_width = 35;
        12: ram_width = 72;
        default: ram_width = 20;
      endcase
    end
  endfunction

  function integer ram_depth;
    input integer index;
    begin
      case (index)
        0: ram_depth = 300;
        1: ram_depth = 32;
        2, 4, 5, 6: ram_depth = 64;
        3, 11, 13: ram_depth = 1024;
        7: ram_depth = 96;
        8, 9, 10: ram_depth = 192;
        default: ram_depth = 512;
      endcase
    end
  endfunction

  function integer ram_addr_w;
    input integer index;
    begin
      case (index)
        0, 12: ram_addr_w = 9;
        1: ram_addr_w = 5;
        2, 4, 5, 6: ram_addr_w = 6;
        7: ram_addr_w = 7;
        8, 9, 10: ram_addr_w = 8;
        default: ram_addr_w = 10;
      endcase
    end
  endfunction

  // Every 64-bit lane of the write data differs
  wire [DATA_MAX-1:0] wr_data_wide;
  genvar lane;
  for (lane = 0; lane < DATA_MAX / 64; lane = lane + 1) begin : g_lane
    assign wr_data_wide[lane*64+:64] = wr_seed ^ (64'h9e3779b97f4a7c15 * (lane + 1));
  end

  wire [NUM_RAMS-1:0] mismatch;
  wire [NUM_RAMS-1:0] checked;

  genvar ram;
  for (ram = 0; ram < NUM_RAMS; ram = ram + 1) begin : g_ram
    localparam WIDTH = ram_width(ram);
    localparam DEPTH = ram_depth(ram);
    localparam ADDR_W = ram_addr_w(ram);

    wire    [      31:0] write_index = {20'd0, wr_addr} % DEPTH;
    wire    [      31:0] read_index = {20'd0, rd_addr} % DEPTH;
    wire    [ADDR_W-1:0] write_address = write_index[ADDR_W-1:0];
    wire    [ADDR_W-1:0] read_address = read_index[ADDR_W-1:0];
    wire    [ WIDTH-1:0] write_data = wr_data_wide[WIDTH-1:0];
    wire    [ WIDTH-1:0] rd_data;
    reg     [ WIDTH-1:0] model                                   [0:DEPTH-1];
    reg                  written                                 [0:DEPTH-1];
    reg     [ WIDTH-1:0] expect_data;
    reg                  expect_known;
    integer              entry;

    initial begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) written[entry] = 1'b0;
      expect_known = 1'b0;
    end

    assign checked[ram]  = expect_known;
    assign mismatch[ram] = expect_known && rd_data != expect_data;

    if (ram < NUM_1R1W) begin : g_1r1w
      vdl_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(write_address),
          .wr_data(write_data),
          .rd_en  (rd_en),
          .rd_addr(read_address),
          .rd_data(rd_data)
      );

      // Reads see the contents before this cycle's write, and the word holds until the next read
      always @(posedge clk) begin
        if (rd_en) begin
          expect_data  <= model[read_address];
          expect_known <= written[read_address];
        end
        if (wr_en) begin
          model[write_address]   <= write_data;
          written[write_address] <= 1'b1;
        end
      end
    end else begin : g_1p
      // The one-port RAM takes wr_en as the write select and rd_en as the port enable
      vdl_ram_1p #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .en     (rd_en),
          .wr_en  (wr_en),
          .addr   (write_address),
          .wr_data(write_data),
          .rd_data(rd_data)
      );

      // rd_data is undefined after a write until the next read
      always @(posedge clk) begin
        if (rd_en && wr_en) begin
          model[write_address]   <= write_data;
          written[write_address] <= 1'b1;
          expect_known           <= 1'b0;
        end else if (rd_en) begin
          expect_data  <= model[write_address];
          expect_known <= written[write_address];
        end
      end
    end
  end

  function [31:0] count_ones;
    input [NUM_RAMS-1:0] bits;
    integer index;
    begin
      count_ones = 0;
      for (index = 0; index < NUM_RAMS; index = index + 1) count_ones = count_ones + bits[index];
    end
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    collisions = 0;
  end

  always @(posedge clk) begin
    errors <= errors + count_ones(mismatch);
    checks <= checks + count_ones(checked);
    if (wr_en && rd_en && wr_addr == rd_addr) collisions <= collisions + 1;
  end

endmodule
