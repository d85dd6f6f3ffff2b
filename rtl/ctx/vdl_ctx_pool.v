// Bitmap pool: two banks of 128 blocks, free lists and per-class accounting.
// Each block holds the receive marks of 128 PSNs and beside them a bit per PSN that ends a
// SEND or WRITE-with-immediate message. Blocks are read in modify 1 and arrive in modify 2,
// where we forward the two writes that the RAM has not yet shown. Each bank's free list is a
// bitmap with one bit per block, and the lowest free block is handed out. Allocation is decided
// in modify 2 and frees are applied at write-back, so a freed block is only handed out again
// after the freeing op has written back.
module vdl_ctx_pool (
    clk,
    rst_n,
    cfg_resv,
    cfg_limit,
    rd_en_s3,
    rd_index_even_s3,
    rd_index_odd_s3,
    index_even_s4,
    index_odd_s4,
    block_even_s4,
    block_odd_s4,
    end_even_s4,
    end_odd_s4,
    alloc_class_s4,
    alloc_allowed_s4,
    alloc_index_even_s4,
    alloc_index_odd_s4,
    alloc_en_s4,
    alloc_bank_s4,
    wr_en_s4,
    wr_bank_s4,
    wr_index_s4,
    wr_data_s4,
    wr_end_s4,
    free_en_s5,
    free_index_even_s5,
    free_index_odd_s5,
    free_class_s5,
    evt_valid,
    evt_count
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INDEX_W = VDL_POOL_BLOCK_W - 1;
  localparam BANK_SIZE = VDL_NUM_POOL_BLOCK / 2;
  localparam COUNT_W = VDL_POOL_BLOCK_W;
  localparam WORD_W = 2 * VDL_POOL_BITS;

  input wire clk;
  input wire rst_n;
  input wire [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] cfg_resv;
  input wire [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] cfg_limit;

  // Block reads
  input wire rd_en_s3;
  input wire [INDEX_W-1:0] rd_index_even_s3;
  input wire [INDEX_W-1:0] rd_index_odd_s3;
  input wire [INDEX_W-1:0] index_even_s4;
  input wire [INDEX_W-1:0] index_odd_s4;
  output wire [VDL_POOL_BITS-1:0] block_even_s4;
  output wire [VDL_POOL_BITS-1:0] block_odd_s4;
  output wire [VDL_POOL_BITS-1:0] end_even_s4;
  output wire [VDL_POOL_BITS-1:0] end_odd_s4;

  // Allocation
  input wire [VDL_CLASS_W-1:0] alloc_class_s4;
  output wire [1:0] alloc_allowed_s4;
  output wire [INDEX_W-1:0] alloc_index_even_s4;
  output wire [INDEX_W-1:0] alloc_index_odd_s4;
  input wire alloc_en_s4;
  input wire alloc_bank_s4;

  // Block write, applied at write-back
  input wire wr_en_s4;
  input wire wr_bank_s4;
  input wire [INDEX_W-1:0] wr_index_s4;
  input wire [VDL_POOL_BITS-1:0] wr_data_s4;
  input wire [VDL_POOL_BITS-1:0] wr_end_s4;

  // Frees at write-back
  input wire [1:0] free_en_s5;
  input wire [INDEX_W-1:0] free_index_even_s5;
  input wire [INDEX_W-1:0] free_index_odd_s5;
  input wire [VDL_CLASS_W-1:0] free_class_s5;

  // High-water event, aligned with write-back
  output reg evt_valid;
  output reg [COUNT_W:0] evt_count;

  reg                            wr_en_s5;
  reg                            wr_bank_s5;
  reg     [         INDEX_W-1:0] wr_index_s5;
  reg     [          WORD_W-1:0] wr_word_s5;
  reg                            wr_en_s6;
  reg                            wr_bank_s6;
  reg     [         INDEX_W-1:0] wr_index_s6;
  reg     [          WORD_W-1:0] wr_word_s6;

  wire    [          WORD_W-1:0] ram_even;
  wire    [          WORD_W-1:0] ram_odd;
  wire    [          WORD_W-1:0] word_even;
  wire    [          WORD_W-1:0] word_odd;

  reg     [       BANK_SIZE-1:0] free_map       [                0:1];
  reg     [         COUNT_W-1:0] free_count     [                0:1];
  reg     [         COUNT_W-1:0] used           [0:2*VDL_NUM_CLASS-1];
  reg     [VDL_POOL_BLOCK_W-1:0] resv           [  0:VDL_NUM_CLASS-1];
  reg     [  VDL_POOL_BLOCK_W:0] limit          [  0:VDL_NUM_CLASS-1];
  reg     [         COUNT_W+2:0] unused_resv    [                0:1];
  reg     [         COUNT_W-1:0] free_count_next[                0:1];
  reg     [         COUNT_W-1:0] used_next      [0:2*VDL_NUM_CLASS-1];

  wire    [                 1:0] free_found;
  wire    [         INDEX_W-1:0] free_first     [                0:1];

  integer                        class_index;
  integer                        bank;

  // Block RAMs
  vdl_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_SIZE),
      .ADDR_W(INDEX_W)
  ) u_even_ram (
      .clk    (clk),
      .wr_en  (wr_en_s5 && !wr_bank_s5),
      .wr_addr(wr_index_s5),
      .wr_data(wr_word_s5),
      .rd_en  (rd_en_s3),
      .rd_addr(rd_index_even_s3),
      .rd_data(ram_even)
  );

  vdl_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_SIZE),
      .ADDR_W(INDEX_W)
  ) u_odd_ram (
      .clk    (clk),
      .wr_en  (wr_en_s5 && wr_bank_s5),
      .wr_addr(wr_index_s5),
      .wr_data(wr_word_s5),
      .rd_en  (rd_en_s3),
      .rd_addr(rd_index_odd_s3),
      .rd_data(ram_odd)
  );

  // Write history for forwarding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s5 <= 1'b0;
      wr_en_s6 <= 1'b0;
    end else begin
      wr_en_s5 <= wr_en_s4;
      wr_en_s6 <= wr_en_s5;
    end
  end

  always @(posedge clk) begin
    wr_bank_s5  <= wr_bank_s4;
    wr_index_s5 <= wr_index_s4;
    wr_word_s5  <= {wr_end_s4, wr_data_s4};
    wr_bank_s6  <= wr_bank_s5;
    wr_index_s6 <= wr_index_s5;
    wr_word_s6  <= wr_word_s5;
  end

  // The read was issued a cycle ago, so the write-back of this cycle and of the last one are
  // not in the RAM data yet.
  assign word_even = wr_en_s5 && !wr_bank_s5 && wr_index_s5 == index_even_s4 ? wr_word_s5 :
      wr_en_s6 && !wr_bank_s6 && wr_index_s6 == index_even_s4 ? wr_word_s6 : ram_even;

  assign word_odd = wr_en_s5 && wr_bank_s5 && wr_index_s5 == index_odd_s4 ? wr_word_s5 :
      wr_en_s6 && wr_bank_s6 && wr_index_s6 == index_odd_s4 ? wr_word_s6 : ram_odd;

  assign block_even_s4 = word_even[VDL_POOL_BITS-1:0];
  assign block_odd_s4 = word_odd[VDL_POOL_BITS-1:0];
  assign end_even_s4 = word_even[WORD_W-1:VDL_POOL_BITS];
  assign end_odd_s4 = word_odd[WORD_W-1:VDL_POOL_BITS];

  // Class configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < VDL_NUM_CLASS; class_index = class_index + 1) begin
        resv[class_index]  <= {VDL_POOL_BLOCK_W{1'b0}};
        limit[class_index] <= {(VDL_POOL_BLOCK_W + 1) {1'b0}};
      end
    end else begin
      for (class_index = 0; class_index < VDL_NUM_CLASS; class_index = class_index + 1) begin
        resv[class_index]  <= cfg_resv[class_index*VDL_POOL_BLOCK_W+:VDL_POOL_BLOCK_W];
        limit[class_index] <= cfg_limit[class_index*(VDL_POOL_BLOCK_W+1)+:VDL_POOL_BLOCK_W+1];
      end
    end
  end

  // Lowest free block per bank
  vdl_pri_enc #(
      .N    (BANK_SIZE),
      .IDX_W(INDEX_W)
  ) u_even_free (
      .vec  (free_map[0]),
      .found(free_found[0]),
      .index(free_first[0])
  );

  vdl_pri_enc #(
      .N    (BANK_SIZE),
      .IDX_W(INDEX_W)
  ) u_odd_free (
      .vec  (free_map[1]),
      .found(free_found[1]),
      .index(free_first[1])
  );

  assign alloc_index_even_s4 = free_first[0];
  assign alloc_index_odd_s4  = free_first[1];

  // Counts after this cycle's allocation and frees
  always @(*) begin
    for (bank = 0; bank < 2; bank = bank + 1) begin
      free_count_next[bank] = free_count[bank] -
          {{(COUNT_W - 1) {1'b0}}, alloc_en_s4 && alloc_bank_s4 == bank[0]} +
          {{(COUNT_W - 1) {1'b0}}, free_en_s5[bank]};
      for (class_index = 0; class_index < VDL_NUM_CLASS; class_index = class_index + 1) begin
        used_next[2*class_index+bank] = used[2*class_index+bank] +
            {{(COUNT_W - 1) {1'b0}}, alloc_en_s4 && alloc_bank_s4 == bank[0] &&
             alloc_class_s4 == class_index[VDL_CLASS_W-1:0]} -
            {{(COUNT_W - 1) {1'b0}}, free_en_s5[bank] &&
             free_class_s5 == class_index[VDL_CLASS_W-1:0]};
      end
    end
  end

  // Unused reservations per bank, summed as a tree from the next counts so that the
  // allocation check only compares registers.
  genvar bank_gen;
  genvar class_gen;
  generate
    for (bank_gen = 0; bank_gen < 2; bank_gen = bank_gen + 1) begin : g_unused
      wire [COUNT_W-1:0] spare_resv[0:VDL_NUM_CLASS-1];
      wire [COUNT_W:0] pair_sum[0:VDL_NUM_CLASS/2-1];
      wire [COUNT_W+1:0] quad_sum[0:1];

      for (class_gen = 0; class_gen < VDL_NUM_CLASS; class_gen = class_gen + 1) begin : g_class
        wire [COUNT_W-1:0] class_resv = cfg_resv[class_gen*VDL_POOL_BLOCK_W+:VDL_POOL_BLOCK_W];
        wire [COUNT_W-1:0] class_used = used_next[2*class_gen+bank_gen];
        assign spare_resv[class_gen] = class_used < class_resv ? class_resv - class_used :
            {COUNT_W{1'b0}};
      end
      for (class_gen = 0; class_gen < VDL_NUM_CLASS / 2; class_gen = class_gen + 1) begin : g_pair
        assign pair_sum[class_gen] = {1'b0, spare_resv[2*class_gen]} +
            {1'b0, spare_resv[2*class_gen+1]};
      end
      assign quad_sum[0] = {1'b0, pair_sum[0]} + {1'b0, pair_sum[1]};
      assign quad_sum[1] = {1'b0, pair_sum[2]} + {1'b0, pair_sum[3]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          unused_resv[bank_gen] <= {(COUNT_W + 3) {1'b0}};
        end else begin
          unused_resv[bank_gen] <= {1'b0, quad_sum[0]} + {1'b0, quad_sum[1]};
        end
      end
    end
  endgenerate

  // A class above its reservation has no unused reservation of its own, so the comparison
  // against the total of every class is the same as against the other classes.
  generate
    for (bank_gen = 0; bank_gen < 2; bank_gen = bank_gen + 1) begin : g_allowed
      wire [COUNT_W-1:0] class_used = used[2*alloc_class_s4+bank_gen];
      wire within_resv = class_used < resv[alloc_class_s4];
      wire within_limit = {1'b0, class_used} < limit[alloc_class_s4];
      wire spare = {3'd0, free_count[bank_gen]} > unused_resv[bank_gen];

      assign alloc_allowed_s4[bank_gen] = free_found[bank_gen] &&
          (within_resv || (within_limit && spare));
    end
  endgenerate

  // Free lists and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        free_map[bank]   <= {BANK_SIZE{1'b1}};
        free_count[bank] <= BANK_SIZE[COUNT_W-1:0];
      end
      for (class_index = 0; class_index < 2 * VDL_NUM_CLASS; class_index = class_index + 1) begin
        used[class_index] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        if (alloc_en_s4 && alloc_bank_s4 == bank[0]) begin
          free_map[bank][free_first[bank]] <= 1'b0;
        end
        if (free_en_s5[bank]) begin
          free_map[bank][bank==0?free_index_even_s5 : free_index_odd_s5] <= 1'b1;
        end
        free_count[bank] <= free_count_next[bank];
      end
      for (class_index = 0; class_index < 2 * VDL_NUM_CLASS; class_index = class_index + 1) begin
        used[class_index] <= used_next[class_index];
      end
    end
  end

  // High-water event: the class total after an allocation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_count <= {(COUNT_W + 1) {1'b0}};
    end else begin
      evt_valid <= alloc_en_s4;
      if (alloc_en_s4) begin
        evt_count <= {1'b0, used[2*alloc_class_s4]} + {1'b0, used[2*alloc_class_s4+1]} + 1'b1;
      end
    end
  end

endmodule
