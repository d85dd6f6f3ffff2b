// Round-robin arbiter. The grant is the first request at or after the priority pointer, and
// advance moves the pointer to the position just past the grant.
module vdl_rr_arb #(
    parameter N = 4
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] req,
    input  wire                 advance,
    output wire [        N-1:0] grant,
    output wire [$clog2(N)-1:0] grant_index
);

  localparam INDEX_W = $clog2(N);
  localparam integer LAST_POSITION = N - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_POSITION[INDEX_W-1:0];

  reg  [INDEX_W-1:0] pointer;
  wire               found;

  vdl_find_next #(
      .N    (N),
      .IDX_W(INDEX_W)
  ) u_find (
      .vec  (req),
      .start(pointer),
      .found(found),
      .index(grant_index)
  );

  // One-hot grant
  genvar position;
  generate
    for (position = 0; position < N; position = position + 1) begin : g_grant
      localparam [INDEX_W-1:0] POSITION = position;
      assign grant[position] = found && grant_index == POSITION;
    end
  endgenerate

  // Priority pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= {INDEX_W{1'b0}};
    end else if (advance && found) begin
      pointer <= grant_index == LAST_INDEX ? {INDEX_W{1'b0}} : grant_index + 1'b1;
    end
  end

endmodule
