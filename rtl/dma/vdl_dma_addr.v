// AXI address channel that splits each command at its 4 KB crossing.
// A command covers 1 to 65 beats and crosses at most one 4 KB boundary, so it leaves as one or
// two INCR bursts with the same ID. The second burst is loaded as soon as the first is taken.
module vdl_dma_addr #(
    parameter INFO_W = 1
) (
    clk,
    rst_n,
    cmd_valid,
    cmd_ready,
    cmd_line,
    cmd_beats_m1,
    cmd_first_m1,
    cmd_cross,
    cmd_id,
    cmd_info,
    load_enable,
    load,
    load_last,
    load_info,
    ax_valid,
    ax_ready,
    ax_addr,
    ax_len,
    ax_id
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = VDL_ADDR_W - 6;
  localparam PAGE_W = VDL_ADDR_W - 12;
  localparam BEATS_W = 7;
  localparam BURST_W = 6;

  input wire clk;
  input wire rst_n;

  input wire cmd_valid;
  output wire cmd_ready;
  input wire [LINE_W-1:0] cmd_line;
  input wire [BEATS_W-1:0] cmd_beats_m1;
  input wire [BURST_W-1:0] cmd_first_m1;
  input wire cmd_cross;
  input wire [VDL_AXI_ID_W-1:0] cmd_id;
  input wire [INFO_W-1:0] cmd_info;

  input wire load_enable;
  output wire load;
  output wire load_last;
  output wire [INFO_W-1:0] load_info;

  output reg ax_valid;
  input wire ax_ready;
  output reg [VDL_ADDR_W-1:0] ax_addr;
  output reg [VDL_AXI_LEN_W-1:0] ax_len;
  output reg [VDL_AXI_ID_W-1:0] ax_id;

  reg                second_pending;
  reg  [ PAGE_W-1:0] second_page;
  reg  [BURST_W-1:0] second_m1;
  reg  [ INFO_W-1:0] info_q;
  wire               can_load;
  wire               load_first;
  wire               load_second;
  // The top bit is zero whenever a second burst exists, because a command never exceeds 65 beats.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEATS_W-1:0] second_beats_m1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign can_load = load_enable && (!ax_valid || ax_ready);
  assign cmd_ready = can_load && !second_pending;
  assign load_first = cmd_valid && cmd_ready;
  assign load_second = can_load && second_pending;

  assign load = load_first || load_second;
  assign load_last = second_pending || !cmd_cross;
  assign load_info = second_pending ? info_q : cmd_info;

  assign second_beats_m1 = cmd_beats_m1 - {1'b0, cmd_first_m1} - 1'b1;

  // Burst registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_valid       <= 1'b0;
      ax_addr        <= {VDL_ADDR_W{1'b0}};
      ax_len         <= {VDL_AXI_LEN_W{1'b0}};
      ax_id          <= {VDL_AXI_ID_W{1'b0}};
      second_pending <= 1'b0;
      second_page    <= {PAGE_W{1'b0}};
      second_m1      <= {BURST_W{1'b0}};
      info_q         <= {INFO_W{1'b0}};
    end else if (load_first) begin
      ax_valid       <= 1'b1;
      ax_addr        <= {cmd_line, 6'd0};
      ax_len         <= {{(VDL_AXI_LEN_W - BURST_W) {1'b0}}, cmd_first_m1};
      ax_id          <= cmd_id;
      second_pending <= cmd_cross;
      second_page    <= cmd_line[LINE_W-1:6] + 1'b1;
      second_m1      <= second_beats_m1[BURST_W-1:0];
      info_q         <= cmd_info;
    end else if (load_second) begin
      ax_valid       <= 1'b1;
      ax_addr        <= {second_page, 12'd0};
      ax_len         <= {{(VDL_AXI_LEN_W - BURST_W) {1'b0}}, second_m1};
      second_pending <= 1'b0;
    end else if (ax_ready) begin
      ax_valid <= 1'b0;
    end
  end

endmodule
