// Valid/ready FIFO in flops, first-word fall-through
module vdl_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [ ADDR_W:0] count
);

  localparam integer DEPTH_VALUE = DEPTH;
  localparam [ADDR_W:0] FULL_COUNT = DEPTH_VALUE[ADDR_W:0];

  reg  [ WIDTH-1:0] storage    [0:DEPTH-1];
  reg  [ADDR_W-1:0] write_ptr;
  reg  [ADDR_W-1:0] read_ptr;
  wire              push;
  wire              pop;
  reg  [  ADDR_W:0] count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = storage[read_ptr];

  // Occupancy
  always @(*) begin
    count_next = count;
    if (push && !pop) count_next = count + 1'b1;
    else if (pop && !push) count_next = count - 1'b1;
  end

  // Pointers and flags
  // in_ready stays low through reset and for the first cycle after it, so nothing is accepted
  // while the FIFO is in reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr  <= {ADDR_W{1'b0}};
      count     <= {(ADDR_W + 1) {1'b0}};
      in_ready  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      count     <= count_next;
      in_ready  <= count_next != FULL_COUNT;
      out_valid <= count_next != {(ADDR_W + 1) {1'b0}};
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) storage[write_ptr] <= in_data;
  end

endmodule
