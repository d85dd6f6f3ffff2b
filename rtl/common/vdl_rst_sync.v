// Reset synchronizer, asynchronous assert and synchronous release
module vdl_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output reg  rst_n_out
);

  reg release_first;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_first <= 1'b0;
      rst_n_out     <= 1'b0;
    end else begin
      release_first <= 1'b1;
      rst_n_out     <= release_first;
    end
  end

endmodule
