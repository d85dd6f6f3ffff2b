// Core side of the snapshot handshake. A request level from the TAP starts one snapshot op on
// the context, whose result is held here and acknowledged by a level that stays high until the
// request falls. A request that falls while the op is out is abandoned: the op still completes,
// since a valid may not be withdrawn, but its result is never acknowledged. After a core reset
// we keep ready low until the request is seen low, because a request that was high through the
// reset may already have taken its acknowledge. The TAP sees ready low and asks again.
module vdl_obs_snap (
    clk,
    rst_n,
    req_tck,
    qpn_tck,
    ack,
    held,
    ready,
    data,
    snap_valid,
    snap_qpn,
    snap_ready,
    snap_done,
    snap_data
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // TAP side
  input wire req_tck;
  input wire [VDL_QPN_W-1:0] qpn_tck;
  output reg ack;
  output reg held;
  output reg ready;
  output reg [VDL_SNAP_W-1:0] data;

  // Context snapshot port
  output reg snap_valid;
  output reg [VDL_QPN_W-1:0] snap_qpn;
  input wire snap_ready;
  input wire snap_done;
  input wire [VDL_SNAP_W-1:0] snap_data;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_REQ = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT = 3'd2;
  localparam [STATE_W-1:0] ST_ACK = 3'd3;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd4;

  localparam SYNC_STAGES = 2;
  localparam SETTLE_W = 2;

  wire req;
  reg [STATE_W-1:0] state;
  reg dropped;
  reg [SETTLE_W-1:0] settle_count;
  wire acked = state == ST_WAIT && snap_done && req && !dropped;

  vdl_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_tck),
      .q    (req)
  );

  // The TAP loads the QPN at least one tck cycle before the request rises and holds it while the
  // request is high, and the SDC bounds its paths to one core period. It has therefore settled
  // long before the synchronized request appears, so it is sampled here without a synchronizer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_SETTLE;
      settle_count <= {SETTLE_W{1'b0}};
      dropped <= 1'b0;
      ack <= 1'b0;
      held <= 1'b0;
      ready <= 1'b0;
      snap_valid <= 1'b0;
      snap_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      case (state)
        // The synchronizer shows the request only once its stages have refilled.
        ST_SETTLE: begin
          if (settle_count != SYNC_STAGES[SETTLE_W-1:0]) begin
            settle_count <= settle_count + 1'b1;
          end else if (!req) begin
            state <= ST_IDLE;
            ready <= 1'b1;
          end
        end

        ST_IDLE: begin
          if (req) begin
            state <= ST_REQ;
            dropped <= 1'b0;
            held <= 1'b0;
            snap_valid <= 1'b1;
            snap_qpn <= qpn_tck;
          end
        end

        ST_REQ: begin
          if (!req) dropped <= 1'b1;
          if (snap_ready) begin
            state <= ST_WAIT;
            snap_valid <= 1'b0;
          end
        end

        ST_WAIT: begin
          if (!req) dropped <= 1'b1;
          if (acked) begin
            state <= ST_ACK;
            ack   <= 1'b1;
            held  <= 1'b1;
          end else if (snap_done) begin
            state <= ST_IDLE;
          end
        end

        default: begin
          if (!req) begin
            state <= ST_IDLE;
            ack   <= 1'b0;
          end
        end
      endcase
    end
  end

  // Snapshot data
  // Not reset, because the TAP sees held fall only two tck cycles after a core reset and may
  // capture in between. It changes only for an acknowledged op.
  always @(posedge clk) begin
    if (acked) data <= snap_data;
  end

endmodule
