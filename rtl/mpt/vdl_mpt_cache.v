// Translation cache: 64 lines of eight page addresses, tags in flops, data in eight word banks.
// Lookups compare two line tags in one cycle and hand the registered hit vectors to the next
// stage. Word w of a line sits in bank w, so the page of a packet and the page after it are
// always in different banks and both can be read in the same cycle.
module vdl_mpt_cache (
    clk,
    rst_n,
    lookup_tag_a,
    lookup_tag_b,
    hit_a_s4,
    way_a_s4,
    hit_b_s4,
    way_b_s4,
    read_valid_s4,
    read_word_a_s4,
    read_way_b_s4,
    page_a_s5,
    page_b_s5,
    fill_valid,
    fill_tag,
    fill_data,
    inval_valid,
    inval_region
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = 28;
  localparam TAG_W = VDL_REGION_W + LINE_W;
  localparam NUM_WAY = 64;
  localparam WAY_W = 6;
  localparam NUM_WORD = 8;
  localparam WORD_W = 3;

  input wire clk;
  input wire rst_n;

  // Lookup, stage 3
  input wire [TAG_W-1:0] lookup_tag_a;
  input wire [TAG_W-1:0] lookup_tag_b;

  // Hits, stage 4
  output wire hit_a_s4;
  output wire [WAY_W-1:0] way_a_s4;
  output wire hit_b_s4;
  output wire [WAY_W-1:0] way_b_s4;
  input wire read_valid_s4;
  input wire [WORD_W-1:0] read_word_a_s4;
  input wire [WAY_W-1:0] read_way_b_s4;

  // Pages, stage 5
  output wire [VDL_ADDR_W-1:0] page_a_s5;
  output wire [VDL_ADDR_W-1:0] page_b_s5;

  // Fill and invalidate
  input wire fill_valid;
  input wire [TAG_W-1:0] fill_tag;
  input wire [VDL_DATA_W-1:0] fill_data;
  input wire inval_valid;
  input wire [VDL_REGION_W-1:0] inval_region;

  reg  [              TAG_W-1:0] tag          [0:NUM_WAY-1];
  reg  [            NUM_WAY-1:0] line_valid;
  reg  [              WAY_W-1:0] rotate;
  reg  [            NUM_WAY-1:0] hit_vec_a_s4;
  reg  [            NUM_WAY-1:0] hit_vec_b_s4;
  reg  [             WORD_W-1:0] word_a_s5;
  wire [            NUM_WAY-1:0] match_a;
  wire [            NUM_WAY-1:0] match_b;
  wire [            NUM_WAY-1:0] inval_match;
  wire                           free_found;
  wire [              WAY_W-1:0] free_way;
  wire [              WAY_W-1:0] victim;
  wire [            NUM_WAY-1:0] victim_vec;
  wire [NUM_WORD*VDL_ADDR_W-1:0] bank_data;
  wire [             WORD_W-1:0] word_b_s4;
  wire [             WORD_W-1:0] word_b_s5;

  // Tag compare
  genvar way;
  generate
    for (way = 0; way < NUM_WAY; way = way + 1) begin : g_way
      assign match_a[way] = line_valid[way] && tag[way] == lookup_tag_a;
      assign match_b[way] = line_valid[way] && tag[way] == lookup_tag_b;
      assign inval_match[way] = line_valid[way] && tag[way][TAG_W-1:LINE_W] == inval_region;
      assign victim_vec[way] = fill_valid && victim == way;
    end
  endgenerate

  // Victim choice
  vdl_pri_enc #(
      .N(NUM_WAY),
      .IDX_W(WAY_W)
  ) u_free (
      .vec  (~line_valid),
      .found(free_found),
      .index(free_way)
  );

  assign victim = free_found ? free_way : rotate;

  // A line refilled in the compare cycle is dropped from the hit vector, because the bank read
  // one cycle later would already see the new line.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_vec_a_s4 <= {NUM_WAY{1'b0}};
      hit_vec_b_s4 <= {NUM_WAY{1'b0}};
    end else begin
      hit_vec_a_s4 <= match_a & ~victim_vec;
      hit_vec_b_s4 <= match_b & ~victim_vec;
    end
  end

  vdl_pri_enc #(
      .N(NUM_WAY),
      .IDX_W(WAY_W)
  ) u_hit_a (
      .vec  (hit_vec_a_s4),
      .found(hit_a_s4),
      .index(way_a_s4)
  );

  vdl_pri_enc #(
      .N(NUM_WAY),
      .IDX_W(WAY_W)
  ) u_hit_b (
      .vec  (hit_vec_b_s4),
      .found(hit_b_s4),
      .index(way_b_s4)
  );

  // Line state
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= {NUM_WAY{1'b0}};
      rotate     <= {WAY_W{1'b0}};
    end else begin
      if (inval_valid) line_valid <= line_valid & ~inval_match;
      if (fill_valid) begin
        line_valid[victim] <= 1'b1;
        if (!free_found) rotate <= rotate + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_WAY; index = index + 1) begin
      if (fill_valid && {26'd0, victim} == index) tag[index] <= fill_tag;
    end
  end

  // Word banks
  assign word_b_s4 = read_word_a_s4 + 1'b1;
  assign word_b_s5 = word_a_s5 + 1'b1;

  genvar word;
  generate
    for (word = 0; word < NUM_WORD; word = word + 1) begin : g_bank
      wire bank_read;
      wire [WAY_W-1:0] bank_addr;

      assign bank_read = read_valid_s4 && (read_word_a_s4 == word || word_b_s4 == word);
      assign bank_addr = read_word_a_s4 == word ? way_a_s4 : read_way_b_s4;

      vdl_ram_1r1w #(
          .WIDTH (VDL_ADDR_W),
          .DEPTH (NUM_WAY),
          .ADDR_W(WAY_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (fill_valid),
          .wr_addr(victim),
          .wr_data(fill_data[word*VDL_ADDR_W+:VDL_ADDR_W]),
          .rd_en  (bank_read),
          .rd_addr(bank_addr),
          .rd_data(bank_data[word*VDL_ADDR_W+:VDL_ADDR_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_a_s5 <= {WORD_W{1'b0}};
    else if (read_valid_s4) word_a_s5 <= read_word_a_s4;
  end

  assign page_a_s5 = bank_data[word_a_s5*VDL_ADDR_W+:VDL_ADDR_W];
  assign page_b_s5 = bank_data[word_b_s5*VDL_ADDR_W+:VDL_ADDR_W];

endmodule
