// Init sweep: clears every context entry after reset
module vdl_ctx_init (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    done
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  output wire wr_en;
  output reg [VDL_QPN_W-1:0] wr_addr;
  output reg done;

  localparam [VDL_QPN_W-1:0] LAST_QPN = {VDL_QPN_W{1'b1}};

  assign wr_en = !done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr <= {VDL_QPN_W{1'b0}};
      done <= 1'b0;
    end else if (!done) begin
      wr_addr <= wr_addr + 1'b1;
      if (wr_addr == LAST_QPN) begin
        done <= 1'b1;
      end
    end
  end

endmodule
