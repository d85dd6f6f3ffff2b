// Random writes and responses for dma_write_check in the simulator
module dma_write_tb #(
    parameter CYCLES = 20000
);

  `include "vdl_params.vh"

  localparam REACH_W = 22;

  logic clk;
  logic rst_n;
  logic pw_valid;
  logic [REACH_W-1:0] pw_addr;
  logic [VDL_DMA_LEN_W-1:0] pw_len;
  logic pw_data_valid;
  logic cw_valid;
  logic [REACH_W-1:0] cw_addr;
  logic [VDL_DMA_LEN_W-1:0] cw_len;
  logic cw_data_valid;
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [1:0] b_resp;
  logic err_ready;

  dma_write_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .pw_valid     (pw_valid),
      .pw_addr      (pw_addr),
      .pw_len       (pw_len),
      .pw_data_valid(pw_data_valid),
      .cw_valid     (cw_valid),
      .cw_addr      (cw_addr),
      .cw_len       (cw_len),
      .cw_data_valid(cw_data_valid),
      .aw_ready     (aw_ready),
      .w_ready      (w_ready),
      .b_valid      (b_valid),
      .b_resp       (b_resp),
      .err_ready    (err_ready)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  // Placement writes of any size and short CQE writes, some across a 4 KB boundary, with a
  // response only for a burst whose address and last beat were taken
  initial begin
    rst_n         = 1'b0;
    pw_valid      = 1'b0;
    cw_valid      = 1'b0;
    pw_data_valid = 1'b0;
    cw_data_valid = 1'b0;
    aw_ready      = 1'b0;
    w_ready       = 1'b0;
    b_valid       = 1'b0;
    b_resp        = '0;
    err_ready     = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (!pw_valid || u_check.pw_ready) begin
        pw_valid = $urandom_range(3) == 0;
        pw_addr  = $urandom_range(1) ? REACH_W'($urandom) :
            REACH_W'(4096 * $urandom_range(8) - $urandom_range(300));
        pw_len   = $urandom_range(3) == 0 ? VDL_DMA_LEN_W'($urandom_range(4096, 1)) :
            VDL_DMA_LEN_W'($urandom_range(300, 1));
      end
      if (!cw_valid || u_check.cw_ready) begin
        cw_valid = $urandom_range(5) == 0;
        cw_addr  = REACH_W'(32 * $urandom);
        cw_len   = 13'd32;
      end
      pw_data_valid = $urandom_range(3) != 0;
      cw_data_valid = $urandom_range(3) != 0;
      aw_ready      = $urandom_range(1);
      w_ready       = $urandom_range(3) != 0;
      b_valid       = u_check.b_count != u_check.aw_count && u_check.b_count != u_check.w_count &&
          $urandom_range(1);
      b_resp        = $urandom_range(29) == 0 ? 2'b10 : 2'b00;
      err_ready     = $urandom_range(3) != 0;
    end

    $display("dma_write_tb: %0d cycles, %0d writes accepted, %0d done", CYCLES,
             u_check.accepted, u_check.done_seq);
    $finish;
  end

endmodule
