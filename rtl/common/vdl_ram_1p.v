// Single-port RAM wrapper.
// Arrays of up to 4,096 bits are flops. With VDL_RAM_MACROS defined, as synthesis does, a
// larger array is tiled onto the ASAP7 fakeram7 macros: the tile shape with the least placed
// footprint is chosen, the high address bits enable one bank of tiles, and the read data is
// muxed by the bank registered at read.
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

`ifdef VDL_RAM_MACROS
  localparam MAPPED = WIDTH * DEPTH > 4096;
`else
  localparam MAPPED = 0;
`endif

  // Tile shapes, 0 to 7: fakeram7 64x21, 64x25, 64x28, 128x64, 256x32, 256x34, 256x256 and
  // 2048x39. The 64x256 macro is left out because it never has the least footprint.
  localparam NUM_KINDS = 8;

  function integer tile_addr_w;
    input integer kind;
    begin
      case (kind)
        3: tile_addr_w = 7;
        4, 5, 6: tile_addr_w = 8;
        7: tile_addr_w = 11;
        default: tile_addr_w = 6;
      endcase
    end
  endfunction

  function integer tile_width;
    input integer kind;
    begin
      case (kind)
        0: tile_width = 21;
        1: tile_width = 25;
        2: tile_width = 28;
        3: tile_width = 64;
        4: tile_width = 32;
        5: tile_width = 34;
        6: tile_width = 256;
        default: tile_width = 39;
      endcase
    end
  endfunction

  // LEF outline grown by the 2 um halo on each side, in units of 0.01 um^2
  function integer tile_footprint;
    input integer kind;
    begin
      case (kind)
        0: tile_footprint = 14455;
        1: tile_footprint = 17110;
        2: tile_footprint = 18630;
        3: tile_footprint = 53043;
        4: tile_footprint = 56856;
        5: tile_footprint = 59478;
        6: tile_footprint = 327800;
        default: tile_footprint = 415070;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer kind;
    begin
      tile_count = ((DEPTH + (1 << tile_addr_w(kind)) - 1) >> tile_addr_w(kind)) *
          ((WIDTH + tile_width(kind) - 1) / tile_width(kind));
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    integer footprint;
    integer best_footprint;
    begin
      best_kind = NUM_KINDS - 1;
      best_footprint = tile_count(best_kind) * tile_footprint(best_kind);
      for (kind = NUM_KINDS - 2; kind >= 0; kind = kind - 1) begin
        footprint = tile_count(kind) * tile_footprint(kind);
        if (footprint < best_footprint) begin
          best_kind = kind;
          best_footprint = footprint;
        end
      end
    end
  endfunction

  generate
    if (MAPPED) begin : g_tiles
      localparam KIND = best_kind(0);
      localparam TILE_ADDR_W = tile_addr_w(KIND);
      localparam TILE_WIDTH = tile_width(KIND);
      localparam BANKS = (DEPTH + (1 << TILE_ADDR_W) - 1) >> TILE_ADDR_W;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = COLUMNS * TILE_WIDTH;
      localparam WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;

      wire    [WIDE_ADDR_W-1:0] addr_wide = {{TILE_ADDR_W{1'b0}}, addr};
      wire    [TILE_ADDR_W-1:0] row = addr_wide[TILE_ADDR_W-1:0];
      wire    [     ADDR_W-1:0] bank_select = addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      wire    [      ROW_W-1:0] wr_data_row;
      wire    [BANKS*ROW_W-1:0] tile_rd_data;
      wire    [      BANKS-1:0] hit;
      reg     [      BANKS-1:0] rd_hit_q;
      integer                   bank_index;

      if (ROW_W > WIDTH) begin : g_pad
        assign wr_data_row = {{(ROW_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_full
        assign wr_data_row = wr_data;
      end

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam [ADDR_W-1:0] BANK_NUMBER = bank;

        assign hit[bank] = en && bank_select == BANK_NUMBER;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam DATA_LSB = column * TILE_WIDTH;
          localparam READ_LSB = bank * ROW_W + DATA_LSB;
          wire [TILE_WIDTH-1:0] tile_wr_data = wr_data_row[DATA_LSB+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd_word;

          assign tile_rd_data[READ_LSB+:TILE_WIDTH] = tile_rd_word;

`ifdef VDL_RAM_MACROS
          if (KIND == 0) begin : g_64x21
            fakeram7_64x21 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 1) begin : g_64x25
            fakeram7_64x25 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 2) begin : g_64x28
            fakeram7_64x28 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 3) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 4) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 5) begin : g_256x34
            fakeram7_256x34 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else if (KIND == 6) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (hit[bank]),
                .we_in  (wr_en),
                .addr_in(row),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_word)
            );
          end
`endif
        end
      end

      // The tiles hold their read word between reads, so only the bank select is registered
      always @(posedge clk) begin
        if (en && !wr_en) rd_hit_q <= hit;
      end

      always @* begin
        rd_data = {WIDTH{1'b0}};
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          rd_data = rd_data |
              (tile_rd_data[bank_index*ROW_W+:WIDTH] & {WIDTH{rd_hit_q[bank_index]}});
        end
      end
    end else begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (wr_en) memory[addr] <= wr_data;
          else rd_data <= memory[addr];
        end
      end
    end
  endgenerate

endmodule
