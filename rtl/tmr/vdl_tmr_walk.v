// Slot walker of the timer wheel.
// A walk starts from the head of a slot and follows the node links, one node read every second
// cycle, queuing each node with its timer for a visit job. The level 0 slot of the present tick
// and the level 1 slot being cascaded have a pointer each, and the level 0 walk goes first.
module vdl_tmr_walk #(
    parameter TIMER_W  = 11,
    parameter NODE_W   = 12,
    parameter NUM_NODE = 4096
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start0,
    input  wire                      start1,
    input  wire                      start_valid,
    input  wire [        NODE_W-1:0] start_node,
    input  wire                      link_write,
    input  wire [        NODE_W-1:0] link_node,
    input  wire [  TIMER_W+NODE_W:0] link_data,
    output wire                      active0,
    output wire                      active1,
    output wire                      visit_valid,
    input  wire                      visit_ready,
    output wire [NODE_W+TIMER_W-1:0] visit_data
);

  localparam LINK_W = TIMER_W + 1 + NODE_W;
  localparam VISIT_DEPTH = 4;
  localparam VISIT_ADDR_W = 2;

  reg walk0_valid;
  reg [NODE_W-1:0] walk0_ptr;
  reg walk1_valid;
  reg [NODE_W-1:0] walk1_ptr;
  reg read_busy;
  reg read_walk1;
  reg [NODE_W-1:0] read_node;
  wire [VISIT_ADDR_W:0] visit_count;
  wire [LINK_W-1:0] link_read;

  // Kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire visit_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign active0 = walk0_valid || read_busy && !read_walk1;
  assign active1 = walk1_valid || read_busy && read_walk1;

  // Node reads
  wire visit_room = {1'b0, visit_count} + {{VISIT_ADDR_W{1'b0}}, read_busy} < VISIT_DEPTH;
  wire read_start = !read_busy && visit_room && (walk0_valid || walk1_valid);
  wire [NODE_W-1:0] read_start_node = walk0_valid ? walk0_ptr : walk1_ptr;
  wire link_next_valid = link_read[NODE_W];
  wire [NODE_W-1:0] link_next = link_read[NODE_W-1:0];
  wire [TIMER_W-1:0] link_timer = link_read[LINK_W-1-:TIMER_W];

  vdl_ram_1r1w #(
      .WIDTH (LINK_W),
      .DEPTH (NUM_NODE),
      .ADDR_W(NODE_W)
  ) u_link (
      .clk    (clk),
      .wr_en  (link_write),
      .wr_addr(link_node),
      .wr_data(link_data),
      .rd_en  (read_start),
      .rd_addr(read_start_node),
      .rd_data(link_read)
  );

  vdl_fifo #(
      .WIDTH (NODE_W + TIMER_W),
      .DEPTH (VISIT_DEPTH),
      .ADDR_W(VISIT_ADDR_W)
  ) u_visit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_busy),
      .in_ready (visit_in_ready),
      .in_data  ({read_node, link_timer}),
      .out_valid(visit_valid),
      .out_ready(visit_ready),
      .out_data (visit_data),
      .count    (visit_count)
  );

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk0_valid <= 1'b0;
      walk0_ptr   <= {NODE_W{1'b0}};
      walk1_valid <= 1'b0;
      walk1_ptr   <= {NODE_W{1'b0}};
      read_busy   <= 1'b0;
      read_walk1  <= 1'b0;
      read_node   <= {NODE_W{1'b0}};
    end else begin
      read_busy <= read_start;
      if (read_start) begin
        read_walk1 <= !walk0_valid;
        read_node  <= read_start_node;
      end

      if (start0) begin
        walk0_valid <= start_valid;
        walk0_ptr   <= start_node;
      end else if (read_busy && !read_walk1) begin
        walk0_valid <= link_next_valid;
        walk0_ptr   <= link_next;
      end
      if (start1) begin
        walk1_valid <= start_valid;
        walk1_ptr   <= start_node;
      end else if (read_busy && read_walk1) begin
        walk1_valid <= link_next_valid;
        walk1_ptr   <= link_next;
      end
    end
  end

endmodule
