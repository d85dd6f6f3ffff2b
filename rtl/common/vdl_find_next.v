// First set bit at or after start, wrapping past the top to bit 0.
// We look for the lowest set bit among positions at or above start and, in parallel, the
// lowest set bit anywhere. The first wins if it exists, otherwise the search has wrapped.
// Both searches are log-depth trees, so N=1024 fits in one cycle. index is not meaningful
// while found is low.
module vdl_find_next #(
    parameter N     = 32,
    parameter IDX_W = 5
) (
    input  wire [    N-1:0] vec,
    input  wire [IDX_W-1:0] start,
    output wire             found,
    output wire [IDX_W-1:0] index
);

  wire [    N-1:0] at_or_after;
  wire [    N-1:0] upper_vec;
  wire             upper_found;
  wire [IDX_W-1:0] upper_index;
  wire [IDX_W-1:0] any_index;

  // Positions at or after start
  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_position
      localparam [IDX_W:0] POSITION = position;
      assign at_or_after[position] = {1'b0, start} <= POSITION;
    end
  endgenerate

  assign upper_vec = vec & at_or_after;

  vdl_pri_enc #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_upper (
      .vec  (upper_vec),
      .found(upper_found),
      .index(upper_index)
  );

  vdl_pri_enc #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_any (
      .vec  (vec),
      .found(found),
      .index(any_index)
  );

  assign index = upper_found ? upper_index : any_index;

endmodule
