// Next set bit of a 1,024-bit vector at or after start, wrapping, in two levels of 32.
// We keep one bit per group of 32 and search the start group, the groups after it and, for
// the wrap, all groups, then resolve the bit inside the chosen group.
module vdl_sched_search (
    vec,
    start,
    found,
    index
);

  localparam N = 1024;
  localparam IDX_W = 10;
  localparam GROUP_W = 32;
  localparam GROUPS = 32;
  localparam SEL_W = 5;

  input wire [N-1:0] vec;
  input wire [IDX_W-1:0] start;
  output wire found;
  output wire [IDX_W-1:0] index;

  // Group summary
  wire [GROUPS-1:0] group_any;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_any[group] = |vec[group*GROUP_W+:GROUP_W];
    end
  endgenerate

  // Start group, bits at or after the start
  wire [SEL_W-1:0] start_group = start[IDX_W-1:SEL_W];
  wire [SEL_W-1:0] start_bit = start[SEL_W-1:0];
  wire [GROUP_W-1:0] head_word = vec[start_group*GROUP_W+:GROUP_W] & ({GROUP_W{1'b1}} << start_bit);
  wire head_found;
  wire [SEL_W-1:0] head_index;

  vdl_pri_enc #(
      .N    (GROUP_W),
      .IDX_W(SEL_W)
  ) u_head (
      .vec  (head_word),
      .found(head_found),
      .index(head_index)
  );

  // Groups after the start group, then any group for the wrap
  wire [GROUPS-1:0] after_mask = ({GROUPS{1'b1}} << start_group) << 1;
  wire [GROUPS-1:0] later_groups = group_any & after_mask;
  wire later_found;
  wire [SEL_W-1:0] later_group;
  wire [SEL_W-1:0] any_group;

  vdl_pri_enc #(
      .N    (GROUPS),
      .IDX_W(SEL_W)
  ) u_later (
      .vec  (later_groups),
      .found(later_found),
      .index(later_group)
  );

  vdl_pri_enc #(
      .N    (GROUPS),
      .IDX_W(SEL_W)
  ) u_any (
      .vec  (group_any),
      .found(found),
      .index(any_group)
  );

  // Bit inside the chosen group
  wire [  SEL_W-1:0] chosen_group = later_found ? later_group : any_group;
  wire [GROUP_W-1:0] chosen_word = vec[chosen_group*GROUP_W+:GROUP_W];
  wire [  SEL_W-1:0] chosen_bit;

  vdl_pri_enc #(
      .N    (GROUP_W),
      .IDX_W(SEL_W)
  ) u_chosen (
      .vec  (chosen_word),
      /* verilator lint_off PINCONNECTEMPTY */  // a chosen group always has a set bit
      .found(),
      /* verilator lint_on PINCONNECTEMPTY */
      .index(chosen_bit)
  );

  assign index = head_found ? {start_group, head_index} : {chosen_group, chosen_bit};

endmodule
