// Context pipeline arbiter, one grant per cycle
module vdl_ctx_arb (
    clk,
    rst_n,
    enable,
    rx_valid,
    ack_valid,
    tmr_valid,
    tx_valid,
    host_valid,
    snap_valid,
    dma_err_valid,
    sq_err_valid,
    host_err_valid,
    drain_valid,
    rx_ready,
    ack_ready,
    tmr_ready,
    tx_ready,
    host_ready,
    snap_ready,
    dma_err_ready,
    sq_err_ready,
    host_err_ready,
    drain_ready,
    grant_valid,
    grant_client
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CLIENT_W = 3;
  localparam [CLIENT_W-1:0] CLIENT_RX = VDL_CLIENT_RX;
  localparam [CLIENT_W-1:0] CLIENT_ACK = VDL_CLIENT_ACK;
  localparam [CLIENT_W-1:0] CLIENT_TMR = VDL_CLIENT_TMR;
  localparam [CLIENT_W-1:0] CLIENT_TX = VDL_CLIENT_TX;
  localparam [CLIENT_W-1:0] CLIENT_HOST = VDL_CLIENT_MAINT;
  localparam [CLIENT_W-1:0] CLIENT_SNAP = 3'd5;
  localparam [CLIENT_W-1:0] CLIENT_ERR = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire rx_valid;
  input wire ack_valid;
  input wire tmr_valid;
  input wire tx_valid;
  input wire host_valid;
  input wire snap_valid;
  input wire dma_err_valid;
  input wire sq_err_valid;
  input wire host_err_valid;
  input wire drain_valid;
  output wire rx_ready;
  output wire ack_ready;
  output wire tmr_ready;
  output wire tx_ready;
  output wire host_ready;
  output wire snap_ready;
  output wire dma_err_ready;
  output wire sq_err_ready;
  output wire host_err_ready;
  output wire drain_ready;
  output wire grant_valid;
  output reg [CLIENT_W-1:0] grant_client;

  wire [1:0] front_req;
  wire [1:0] front_grant;
  wire       front_index;
  wire [5:0] maint_req;
  wire [5:0] maint_grant;
  wire [2:0] maint_index;
  wire       front_win;
  wire       tmr_win;
  wire       tx_win;
  wire       maint_win;

  // Receive and ACK share the top level
  assign front_req = {ack_valid, rx_valid};

  vdl_rr_arb #(
      .N(2)
  ) u_front_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (front_req),
      .advance    (enable && front_win),
      .grant      (front_grant),
      .grant_index(front_index)
  );

  // Maintenance: host op, snapshot, the three error ports and the drained op
  assign maint_req = {
    drain_valid, host_err_valid, sq_err_valid, dma_err_valid, snap_valid, host_valid
  };

  vdl_rr_arb #(
      .N(6)
  ) u_maint_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (maint_req),
      .advance    (enable && maint_win),
      .grant      (maint_grant),
      .grant_index(maint_index)
  );

  // Fixed priority between levels
  assign front_win = |front_req;
  assign tmr_win = !front_win && tmr_valid;
  assign tx_win = !front_win && !tmr_valid && tx_valid;
  assign maint_win = !front_win && !tmr_valid && !tx_valid && |maint_req;

  assign grant_valid = enable && (front_win || tmr_valid || tx_valid || |maint_req);

  assign rx_ready = enable && front_win && front_grant[0];
  assign ack_ready = enable && front_win && front_grant[1];
  assign tmr_ready = enable && tmr_win;
  assign tx_ready = enable && tx_win;
  assign host_ready = enable && maint_win && maint_grant[0];
  assign snap_ready = enable && maint_win && maint_grant[1];
  assign dma_err_ready = enable && maint_win && maint_grant[2];
  assign sq_err_ready = enable && maint_win && maint_grant[3];
  assign host_err_ready = enable && maint_win && maint_grant[4];
  assign drain_ready = enable && maint_win && maint_grant[5];

  // Granted client
  always @(*) begin
    if (front_win) begin
      grant_client = front_index ? CLIENT_ACK : CLIENT_RX;
    end else if (tmr_valid) begin
      grant_client = CLIENT_TMR;
    end else if (tx_valid) begin
      grant_client = CLIENT_TX;
    end else begin
      case (maint_index)
        3'd0: grant_client = CLIENT_HOST;
        3'd1: grant_client = CLIENT_SNAP;
        default: grant_client = CLIENT_ERR;
      endcase
    end
  end

endmodule
