// Valid/ready FIFO held in a 1R1W RAM, with a four-word flop queue in front of the output.
// Words are read from the RAM into the queue ahead of demand, so out_data comes from flops
// and a push and a pop can happen in every cycle. A push skips the RAM while the RAM and its
// read stage are empty.
module vdl_fifo_ram #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [ ADDR_W:0] count
);

  localparam integer DEPTH_VALUE = DEPTH;
  localparam [ADDR_W:0] FULL_COUNT = DEPTH_VALUE[ADDR_W:0];
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_ADDR_W = 2;
  localparam [PREFETCH_ADDR_W:0] PREFETCH_FULL = PREFETCH_DEPTH;

  reg  [       ADDR_W-1:0] write_ptr;
  reg  [       ADDR_W-1:0] read_ptr;
  reg  [         ADDR_W:0] ram_count;
  reg                      read_pending;
  wire [        WIDTH-1:0] ram_rd_data;
  wire                     push;
  wire                     pop;
  wire                     bypass;
  wire                     ram_write;
  wire                     ram_read;
  wire                     prefetch_in_valid;
  wire                     prefetch_in_ready;
  wire [        WIDTH-1:0] prefetch_in_data;
  wire [PREFETCH_ADDR_W:0] prefetch_count;
  wire [PREFETCH_ADDR_W:0] prefetch_claimed;
  reg  [         ADDR_W:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Push routing
  // A push may skip the RAM only when nothing older is in it or being read from it.
  assign bypass = push && ram_count == {(ADDR_W + 1) {1'b0}} && !read_pending && prefetch_in_ready;
  assign ram_write = push && !bypass;

  // Prefetch read
  // Reads are issued on credit from flops only, so out_ready never reaches the RAM. Four
  // entries cover the three cycles a credit takes to come back.
  assign prefetch_claimed = prefetch_count + {{PREFETCH_ADDR_W{1'b0}}, read_pending};
  assign ram_read = ram_count != {(ADDR_W + 1) {1'b0}} && prefetch_claimed != PREFETCH_FULL;

  assign prefetch_in_valid = read_pending || bypass;
  assign prefetch_in_data = read_pending ? ram_rd_data : in_data;

  // Occupancy
  always @(*) begin
    count_next = count;
    if (push && !pop) count_next = count + 1'b1;
    else if (pop && !push) count_next = count - 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= {ADDR_W{1'b0}};
      read_ptr     <= {ADDR_W{1'b0}};
      ram_count    <= {(ADDR_W + 1) {1'b0}};
      read_pending <= 1'b0;
      count        <= {(ADDR_W + 1) {1'b0}};
      in_ready     <= 1'b0;
    end else begin
      if (ram_write) write_ptr <= write_ptr + 1'b1;
      if (ram_read) read_ptr <= read_ptr + 1'b1;
      if (ram_write && !ram_read) ram_count <= ram_count + 1'b1;
      else if (ram_read && !ram_write) ram_count <= ram_count - 1'b1;
      read_pending <= ram_read;
      count        <= count_next;
      in_ready     <= count_next != FULL_COUNT;
    end
  end

  // Storage
  vdl_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(write_ptr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(read_ptr),
      .rd_data(ram_rd_data)
  );

  // Prefetch queue
  vdl_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (PREFETCH_DEPTH),
      .ADDR_W(PREFETCH_ADDR_W)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefetch_in_valid),
      .in_ready (prefetch_in_ready),
      .in_data  (prefetch_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (prefetch_count)
  );

endmodule
