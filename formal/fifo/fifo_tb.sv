// Random traffic for fifo_check in the simulator
module fifo_tb #(
    parameter RAM    = 0,
    parameter WIDTH  = 4,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2,
    parameter CYCLES = 20000
);

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic [WIDTH-1:0] in_data;
  logic             out_ready;
  logic             track_select;
  int               push_rate;
  int               pop_rate;

  fifo_check #(
      .RAM   (RAM),
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .out_ready   (out_ready),
      .track_select(track_select)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  // Rates change every 500 cycles, from a trickle to full speed, with an occasional reset.
  initial begin
    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    track_select = 1'b0;
    push_rate    = 100;
    pop_rate     = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_rate = $urandom_range(100, 10);
        pop_rate  = $urandom_range(100, 10);
      end
      @(negedge clk);
      in_valid     = $urandom_range(99) < push_rate;
      in_data      = WIDTH'($urandom);
      out_ready    = $urandom_range(99) < pop_rate;
      track_select = $urandom_range(3) == 0;
      if ($urandom_range(2999) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    $display("fifo_tb: %0d cycles, RAM %0d, depth %0d", CYCLES, RAM, DEPTH);
    $finish;
  end

endmodule
