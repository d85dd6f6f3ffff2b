// Valid/ready FIFO in flops whose entries each name a QP and carry a stale mark.
// A mark request sets the stale flag of every entry of its QPN at once, and an entry pushed in
// the same cycle as a mark of its own QPN is marked too. The stale flag leaves with the entry,
// so the reader decides what a stale entry is still good for. Storage and flags behave as in
// vdl_fifo, and the QPN compare costs one comparator per entry.
module vdl_fifo_mark #(
    parameter WIDTH  = 32,
    parameter QPN_W  = 10,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    input  wire [QPN_W-1:0] in_qpn,
    input  wire             in_stale,
    output reg              out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [QPN_W-1:0] out_qpn,
    output wire             out_stale,
    output reg  [ ADDR_W:0] count,
    input  wire             mark_valid,
    input  wire [QPN_W-1:0] mark_qpn
);

  localparam integer DEPTH_VALUE = DEPTH;
  localparam [ADDR_W:0] FULL_COUNT = DEPTH_VALUE[ADDR_W:0];

  reg  [ WIDTH-1:0] storage    [0:DEPTH-1];
  reg  [ QPN_W-1:0] qpn_store  [0:DEPTH-1];
  reg  [ DEPTH-1:0] stale;
  reg  [ADDR_W-1:0] write_ptr;
  reg  [ADDR_W-1:0] read_ptr;
  wire              push;
  wire              pop;
  reg  [  ADDR_W:0] count_next;
  wire [ DEPTH-1:0] mark_hit;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = storage[read_ptr];
  assign out_qpn = qpn_store[read_ptr];
  assign out_stale = stale[read_ptr];

  // Occupancy
  always @(*) begin
    count_next = count;
    if (push && !pop) count_next = count + 1'b1;
    else if (pop && !push) count_next = count - 1'b1;
  end

  // Pointers and flags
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

  // Stale marks
  // Free entries are compared too. Their flags are rewritten by the push that fills them.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_hit
      assign mark_hit[entry] = mark_valid && qpn_store[entry] == mark_qpn;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= {DEPTH{1'b0}};
    end else begin
      stale <= stale | mark_hit;
      if (push) stale[write_ptr] <= in_stale || (mark_valid && in_qpn == mark_qpn);
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      storage[write_ptr]   <= in_data;
      qpn_store[write_ptr] <= in_qpn;
    end
  end

endmodule
