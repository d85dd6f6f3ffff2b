// Per-QP translation lines, one pair for each QP and direction, looked up beside the cache.
// A line sits in the slot given by its lowest line bit, so the line a stream is in and the
// line after it never share a slot and both can be held at once. Lines arrive only from
// page-list fetches that a QP started for itself, and any region rewrite drops every line.
module vdl_mpt_lines (
    clk,
    rst_n,
    lookup_valid_s2,
    lookup_owner_s2,
    lookup_tag_s3,
    lookup_word_s3,
    lookup_valid_s3,
    hit_a_s4,
    hit_b_s4,
    page_a_s4,
    page_b_s4,
    fill_valid,
    fill_owner,
    fill_tag,
    fill_data,
    inval_valid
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
  localparam OWNER_W = VDL_QPN_W + 1;
  localparam NUM_OWNER = 2 * VDL_NUM_QP;
  localparam WORD_W = 3;
  localparam SLOT_W = TAG_W + VDL_DATA_W;

  input wire clk;
  input wire rst_n;

  // Lookup, read in stage 2 and compared in stage 3
  input wire lookup_valid_s2;
  input wire [OWNER_W-1:0] lookup_owner_s2;
  input wire [TAG_W-1:0] lookup_tag_s3;
  input wire [WORD_W-1:0] lookup_word_s3;
  input wire lookup_valid_s3;

  // Result, stage 4
  output reg hit_a_s4;
  output reg hit_b_s4;
  output reg [VDL_ADDR_W-1:0] page_a_s4;
  output reg [VDL_ADDR_W-1:0] page_b_s4;

  // Fill and invalidate
  input wire fill_valid;
  input wire [OWNER_W-1:0] fill_owner;
  input wire [TAG_W-1:0] fill_tag;
  input wire [VDL_DATA_W-1:0] fill_data;
  input wire inval_valid;

  reg [NUM_OWNER-1:0] even_valid;
  reg [NUM_OWNER-1:0] odd_valid;
  reg even_valid_s3;
  reg odd_valid_s3;
  wire fill_odd;
  wire [SLOT_W-1:0] even_s3;
  wire [SLOT_W-1:0] odd_s3;
  wire lookup_odd_s3;
  wire [SLOT_W-1:0] this_s3;
  wire [TAG_W-1:0] other_tag_s3;
  wire this_valid_s3;
  wire other_valid_s3;
  wire [TAG_W-1:0] next_tag_s3;
  wire [WORD_W-1:0] word_next_s3;
  wire [VDL_DATA_W-1:0] this_data_s3;
  wire [VDL_ADDR_W-1:0] other_first_s3;

  assign fill_odd = fill_tag[0];

  // Slot valid bits
  // They sit in flops, so a rewrite can clear all of them in one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid <= {NUM_OWNER{1'b0}};
      odd_valid  <= {NUM_OWNER{1'b0}};
    end else if (inval_valid) begin
      even_valid <= {NUM_OWNER{1'b0}};
      odd_valid  <= {NUM_OWNER{1'b0}};
    end else if (fill_valid) begin
      if (fill_odd) odd_valid[fill_owner] <= 1'b1;
      else even_valid[fill_owner] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid_s3 <= 1'b0;
      odd_valid_s3  <= 1'b0;
    end else if (lookup_valid_s2) begin
      even_valid_s3 <= even_valid[lookup_owner_s2];
      odd_valid_s3  <= odd_valid[lookup_owner_s2];
    end
  end

  // Slot RAMs
  vdl_ram_1r1w #(
      .WIDTH (SLOT_W),
      .DEPTH (NUM_OWNER),
      .ADDR_W(OWNER_W)
  ) u_even (
      .clk    (clk),
      .wr_en  (fill_valid && !fill_odd),
      .wr_addr(fill_owner),
      .wr_data({fill_tag, fill_data}),
      .rd_en  (lookup_valid_s2),
      .rd_addr(lookup_owner_s2),
      .rd_data(even_s3)
  );

  vdl_ram_1r1w #(
      .WIDTH (SLOT_W),
      .DEPTH (NUM_OWNER),
      .ADDR_W(OWNER_W)
  ) u_odd (
      .clk    (clk),
      .wr_en  (fill_valid && fill_odd),
      .wr_addr(fill_owner),
      .wr_data({fill_tag, fill_data}),
      .rd_en  (lookup_valid_s2),
      .rd_addr(lookup_owner_s2),
      .rd_data(odd_s3)
  );

  // Compare and word select
  // A fill in the read cycle is missed here, and the request then finds the line in the
  // cache, which was filled in the same cycle.
  assign lookup_odd_s3 = lookup_tag_s3[0];
  assign this_s3 = lookup_odd_s3 ? odd_s3 : even_s3;
  assign other_tag_s3 = lookup_odd_s3 ? even_s3[VDL_DATA_W+:TAG_W] : odd_s3[VDL_DATA_W+:TAG_W];
  assign this_valid_s3 = lookup_odd_s3 ? odd_valid_s3 : even_valid_s3;
  assign other_valid_s3 = lookup_odd_s3 ? even_valid_s3 : odd_valid_s3;
  assign next_tag_s3 = {lookup_tag_s3[TAG_W-1:LINE_W], lookup_tag_s3[LINE_W-1:0] + 1'b1};
  assign word_next_s3 = lookup_word_s3 + 1'b1;
  assign this_data_s3 = this_s3[VDL_DATA_W-1:0];
  assign other_first_s3 = lookup_odd_s3 ? even_s3[VDL_ADDR_W-1:0] : odd_s3[VDL_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_a_s4 <= 1'b0;
      hit_b_s4 <= 1'b0;
    end else if (lookup_valid_s3) begin
      hit_a_s4 <= this_valid_s3 && this_s3[VDL_DATA_W+:TAG_W] == lookup_tag_s3;
      hit_b_s4 <= other_valid_s3 && other_tag_s3 == next_tag_s3;
    end
  end

  // The second page is word 0 of the next line after word 7, else the next word of this line.
  always @(posedge clk) begin
    if (lookup_valid_s3) begin
      page_a_s4 <= this_data_s3[lookup_word_s3*VDL_ADDR_W+:VDL_ADDR_W];
      page_b_s4 <= &lookup_word_s3 ? other_first_s3 :
          this_data_s3[word_next_s3*VDL_ADDR_W+:VDL_ADDR_W];
    end
  end

endmodule
