// Two-entry register slice that registers both valid and ready
module vdl_skid #(
    parameter WIDTH = 32,
    parameter RESET_OUT = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg              skid_valid;
  reg  [WIDTH-1:0] skid_data;
  wire             push;
  wire             load_out;

  assign push = in_valid && in_ready;
  assign load_out = out_ready || !out_valid;

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (load_out) begin
        out_valid  <= skid_valid || push;
        skid_valid <= 1'b0;
        in_ready   <= 1'b1;
      end else if (push) begin
        skid_valid <= 1'b1;
        in_ready   <= 1'b0;
      end
    end
  end

  // Data
  // RESET_OUT clears the output word in reset and loads it only with a transfer, so a slice
  // that drives a port of the block shows known values while idle.
  generate
    if (RESET_OUT != 0) begin : g_out_reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_data <= {WIDTH{1'b0}};
        else if (load_out && (skid_valid || push)) out_data <= skid_valid ? skid_data : in_data;
      end
    end else begin : g_out_plain
      always @(posedge clk) begin
        if (load_out) out_data <= skid_valid ? skid_data : in_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (push && !load_out) skid_data <= in_data;
  end

endmodule
