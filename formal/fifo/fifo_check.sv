// Tracked-word check around vdl_fifo or vdl_fifo_ram
module fifo_check #(
    parameter RAM    = 0,
    parameter WIDTH  = 4,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_select
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [ ADDR_W:0] count;

  generate
    if (RAM) begin : g_ram
      vdl_fifo_ram #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .count    (count)
      );
    end else begin : g_flops
      vdl_fifo #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_ready (in_ready),
          .in_data  (in_data),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (out_data),
          .count    (count)
      );
    end
  endgenerate

  localparam [ADDR_W:0] FULL = DEPTH;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reference occupancy
  logic [ADDR_W:0] held;
  logic            settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= '0;
      settled <= 1'b0;
    end else begin
      held    <= held + ADDR_W'(push) - ADDR_W'(pop);
      settled <= 1'b1;
    end
  end

  // Tracked word
  // Any push may be chosen while no word is tracked. We count the words ahead of it, and it
  // must be at the head, with its data, once they have all left.
  logic             tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [ ADDR_W:0] ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else if (!tracking) begin
      if (push && track_select) begin
        tracking     <= 1'b1;
        tracked_data <= in_data;
        ahead        <= held - ADDR_W'(pop);
      end
    end else if (pop) begin
      if (ahead == 0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // Output wait and streaming from empty
  logic [1:0] wait_cycles;
  logic [1:0] stream_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles   <= '0;
      stream_cycles <= '0;
    end else begin
      if (count != 0 && !out_valid) wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= '0;

      if (!(in_valid && out_ready)) stream_cycles <= '0;
      else if (stream_cycles != 0) stream_cycles <= stream_cycles == 2'd3 ? 2'd3 : stream_cycles + 1'b1;
      else if (settled && count == 0) stream_cycles <= 2'd1;
    end
  end

`ifdef FORMAL
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  a_tracked_head :
  assert property (@(posedge clk) !rst_n || !(tracking && ahead == 0 && out_valid) ||
      out_data == tracked_data);

  a_tracked_inside :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < held);

  a_count :
  assert property (@(posedge clk) !rst_n || count == held);

  a_count_range :
  assert property (@(posedge clk) !rst_n || held <= FULL);

  a_in_ready :
  assert property (@(posedge clk) !rst_n || !settled || in_ready == (count != FULL));

  a_out_valid_empty :
  assert property (@(posedge clk) !rst_n || !out_valid || count != 0);

  a_out_wait :
  assert property (@(posedge clk) !rst_n || wait_cycles <= (RAM ? 2'd2 : 2'd0));

  a_stream :
  assert property (@(posedge clk) !rst_n || !(stream_cycles != 0 && in_valid && out_ready) ||
      (push && pop));
`endif

endmodule
