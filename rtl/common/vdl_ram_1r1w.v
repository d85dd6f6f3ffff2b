// Simple dual-port RAM wrapper, one read port and one write port.
// Arrays of up to 4,096 bits are flops. With VDL_RAM_MACROS defined, as synthesis does, a
// larger array is tiled onto the ASAP7 fakeregfile macros: the tile shape with the least
// placed footprint is chosen, the low address bits select the word within a tile and the
// high bits select a bank of tiles, and the read data is muxed by the bank registered at read.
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

`ifdef VDL_RAM_MACROS
  localparam MAPPED = WIDTH * DEPTH > 4096;
`else
  localparam MAPPED = 0;
`endif

  // Tile shapes, 0 to 2: fakeregfile 32x46, 64x64 and 128x64
  localparam NUM_KINDS = 3;

  function integer tile_addr_w;
    input integer kind;
    begin
      case (kind)
        0: tile_addr_w = 5;
        1: tile_addr_w = 6;
        default: tile_addr_w = 7;
      endcase
    end
  endfunction

  function integer tile_width;
    input integer kind;
    begin
      case (kind)
        0: tile_width = 46;
        default: tile_width = 64;
      endcase
    end
  endfunction

  // LEF outline grown by the 2 um halo on each side, in units of 0.01 um^2
  function integer tile_footprint;
    input integer kind;
    begin
      case (kind)
        0: tile_footprint = 20966;
        1: tile_footprint = 39552;
        default: tile_footprint = 46474;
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

      wire    [WIDE_ADDR_W-1:0] wr_addr_wide = {{TILE_ADDR_W{1'b0}}, wr_addr};
      wire    [WIDE_ADDR_W-1:0] rd_addr_wide = {{TILE_ADDR_W{1'b0}}, rd_addr};
      wire    [TILE_ADDR_W-1:0] wr_row = wr_addr_wide[TILE_ADDR_W-1:0];
      wire    [TILE_ADDR_W-1:0] rd_row = rd_addr_wide[TILE_ADDR_W-1:0];
      wire    [     ADDR_W-1:0] wr_bank = wr_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      wire    [     ADDR_W-1:0] rd_bank = rd_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
      wire    [      ROW_W-1:0] wr_data_row;
      wire    [BANKS*ROW_W-1:0] tile_rd_data;
      wire    [      BANKS-1:0] rd_hit;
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
        wire write_bank = wr_en && wr_bank == BANK_NUMBER;

        assign rd_hit[bank] = rd_en && rd_bank == BANK_NUMBER;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam DATA_LSB = column * TILE_WIDTH;
          localparam READ_LSB = bank * ROW_W + DATA_LSB;
          wire [TILE_WIDTH-1:0] tile_wr_data = wr_data_row[DATA_LSB+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd_word;

          assign tile_rd_data[READ_LSB+:TILE_WIDTH] = tile_rd_word;

`ifdef VDL_RAM_MACROS
          if (KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (rd_hit[bank]),
                .raddr_in (rd_row),
                .rdata_out(tile_rd_word),
                .wclk     (clk),
                .wen_in   (write_bank),
                .waddr_in (wr_row),
                .wdata_in (tile_wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (rd_hit[bank]),
                .raddr_in (rd_row),
                .rdata_out(tile_rd_word),
                .wclk     (clk),
                .wen_in   (write_bank),
                .waddr_in (wr_row),
                .wdata_in (tile_wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (rd_hit[bank]),
                .raddr_in (rd_row),
                .rdata_out(tile_rd_word),
                .wclk     (clk),
                .wen_in   (write_bank),
                .waddr_in (wr_row),
                .wdata_in (tile_wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
`endif
        end
      end

      // The tiles hold their read word between reads, so only the bank select is registered
      always @(posedge clk) begin
        if (rd_en) rd_hit_q <= rd_hit;
      end

      always @* begin
        rd_data = {WIDTH{1'b0}};
        for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
          rd_data = rd_data |
              (tile_rd_data[bank_index*ROW_W+:WIDTH] & {WIDTH{rd_hit_q[bank_index]}});
        end
      end
    end else begin : g_flops
      // Sized to the whole address range, so a depth that is not a power of two still reads
      // inside the array for every address value; the words above DEPTH are never written.
      reg [WIDTH-1:0] memory[0:(1<<ADDR_W)-1];

      always @(posedge clk) begin
        if (wr_en) memory[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) rd_data <= memory[rd_addr];
      end
    end
  endgenerate

endmodule
