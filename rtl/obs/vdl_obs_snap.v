// Core side of the snapshot handshake. A request level from the TAP starts one snapshot op on
// the context, whose result is held here and acknowledged by a level that stays high until the
// request falls. A request that falls while the op is out is abandoned: the op still completes,
// since a valid may not be withdrawn, but its result is never acknowledged.
module vdl_obs_snap (
    clk,
    rst_n,
    req_tck,
    qpn_tck,
    ack,
    held,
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
  output reg [VDL_SNAP_W-1:0] data;

  // Context snapshot port
  output reg snap_valid;
  output reg [VDL_QPN_W-1:0] snap_qpn;
  input wire snap_ready;
  input wire snap_done;
  input wire [VDL_SNAP_W-1:0] snap_data;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQ = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;
  localparam [STATE_W-1:0] ST_ACK = 2'd3;

  wire req;
  reg [STATE_W-1:0] state;
  reg dropped;

  vdl_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_tck),
      .q    (req)
  );

  // The QPN was set in the TAP before its request rose and is held while it stays high, so it
  // is sampled here without a synchronizer once the request has been seen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      dropped <= 1'b0;
      ack <= 1'b0;
      held <= 1'b0;
      snap_valid <= 1'b0;
      snap_qpn <= {VDL_QPN_W{1'b0}};
    end else begin
      case (state)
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
          if (snap_done) begin
            if (dropped || !req) begin
              state <= ST_IDLE;
            end else begin
              state <= ST_ACK;
              ack   <= 1'b1;
              held  <= 1'b1;
            end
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

  // Snapshot data, stable from the acknowledge until the next request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data <= {VDL_SNAP_W{1'b0}};
    end else if (state == ST_WAIT && snap_done) begin
      data <= snap_data;
    end
  end

endmodule
