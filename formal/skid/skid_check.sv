// Tracked-word check around vdl_skid
module skid_check #(
    parameter WIDTH = 4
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

  vdl_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reference occupancy
  logic [1:0] held;
  logic       settled;
  logic       drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= '0;
      settled <= 1'b0;
      drained <= 1'b0;
    end else begin
      held    <= held + 2'(push) - 2'(pop);
      settled <= 1'b1;
      drained <= out_ready;
    end
  end

  // Tracked word
  logic             tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [      1:0] ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else if (!tracking) begin
      if (push && track_select) begin
        tracking     <= 1'b1;
        tracked_data <= in_data;
        ahead        <= held - 2'(pop);
      end
    end else if (pop) begin
      if (ahead == 0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // Streaming from empty
  logic stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stream <= 1'b0;
    else if (!(in_valid && out_ready)) stream <= 1'b0;
    else if (settled && held == 0) stream <= 1'b1;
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

  a_held_range :
  assert property (@(posedge clk) !rst_n || held <= 2'd2);

  a_out_valid :
  assert property (@(posedge clk) !rst_n || out_valid == (held != 0));

  a_in_ready :
  assert property (@(posedge clk) !rst_n || !settled || in_ready == (held != 2'd2));

  a_ready_after_drain :
  assert property (@(posedge clk) !rst_n || !(settled && drained) || in_ready);

  a_stream :
  assert property (@(posedge clk) !rst_n || !(stream && in_valid && out_ready) || (push && pop));
`endif

endmodule
