// Checker for the bitmap pool of vdl_ctx
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_ctx_pool_sva #(
    parameter BANK_SIZE = 128,
    parameter INDEX_W   = 7,
    parameter COUNT_W   = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BANK_SIZE-1:0] free_even,
    input logic [BANK_SIZE-1:0] free_odd,
    input logic [  COUNT_W-1:0] count_even,
    input logic [  COUNT_W-1:0] count_odd,
    input logic [          1:0] alloc_allowed,
    input logic                 alloc_en,
    input logic                 alloc_bank,
    input logic [          1:0] free_en,
    input logic [  INDEX_W-1:0] free_index_even,
    input logic [  INDEX_W-1:0] free_index_odd
);

  // Every block is either on its free list or held, so the counts follow the lists.
  a_count_even :
  assert property (@(posedge clk) disable iff (!rst_n) count_even == $countones(free_even));

  a_count_odd :
  assert property (@(posedge clk) disable iff (!rst_n) count_odd == $countones(free_odd));

  a_alloc_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en |-> alloc_allowed[alloc_bank]);

  // A block is freed only while it is held.
  a_no_double_free_even :
  assert property (@(posedge clk) disable iff (!rst_n) free_en[0] |-> !free_even[free_index_even]);

  a_no_double_free_odd :
  assert property (@(posedge clk) disable iff (!rst_n) free_en[1] |-> !free_odd[free_index_odd]);

endmodule

bind vdl_ctx_pool vdl_ctx_pool_sva #(
    .BANK_SIZE(BANK_SIZE),
    .INDEX_W  (INDEX_W),
    .COUNT_W  (COUNT_W)
) u_vdl_ctx_pool_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .free_even      (free_map[0]),
    .free_odd       (free_map[1]),
    .count_even     (free_count[0]),
    .count_odd      (free_count[1]),
    .alloc_allowed  (alloc_allowed_s4),
    .alloc_en       (alloc_en_s4),
    .alloc_bank     (alloc_bank_s4),
    .free_en        (free_en_s5),
    .free_index_even(free_index_even_s5),
    .free_index_odd (free_index_odd_s5)
);
