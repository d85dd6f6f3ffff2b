// Init sweep: clears every context entry, then waits out the region table sweep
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
  output wire [VDL_QPN_W-1:0] wr_addr;
  output reg done;

  // The sweep counts one step per cycle over the 4,096 entries of the region table, the longest
  // table, and writes a context entry in each of the first 1,024 steps. The region table and the
  // other units' per-QP tables are cleared from the same reset at one entry per cycle, so every
  // table is clear when done rises.
  localparam [VDL_REGION_W-1:0] LAST_STEP = {VDL_REGION_W{1'b1}};

  reg [VDL_REGION_W-1:0] step;

  assign wr_en = !done && step[VDL_REGION_W-1:VDL_QPN_W] == {(VDL_REGION_W - VDL_QPN_W) {1'b0}};
  assign wr_addr = step[VDL_QPN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= {VDL_REGION_W{1'b0}};
      done <= 1'b0;
    end else if (!done) begin
      step <= step + 1'b1;
      if (step == LAST_STEP) begin
        done <= 1'b1;
      end
    end
  end

endmodule
