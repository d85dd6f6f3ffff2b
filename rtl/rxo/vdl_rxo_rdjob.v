// READ jobs waiting for the fence of every placement write issued before them
module vdl_rxo_rdjob (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_ready,
    done_seq,
    job_valid,
    job_qpn,
    job_psn,
    job_count,
    job_addr,
    job_key,
    job_offset,
    job_msg_len,
    job_sink_addr,
    job_sink_key,
    job_ts
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RJ_W = VDL_QPN_W + VDL_PSN_W + VDL_COUNT_W + 2 * VDL_ADDR_W + 2 * VDL_KEY_W +
      2 * VDL_LEN_W + VDL_WSEQ_W + VDL_TS_W;
  localparam DEPTH = 4;
  localparam ADDR_W = 2;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [RJ_W-1:0] in_data;
  output wire in_ready;
  input wire [VDL_WSEQ_W-1:0] done_seq;

  output wire job_valid;
  output wire [VDL_QPN_W-1:0] job_qpn;
  output wire [VDL_PSN_W-1:0] job_psn;
  output wire [VDL_COUNT_W-1:0] job_count;
  output wire [VDL_ADDR_W-1:0] job_addr;
  output wire [VDL_KEY_W-1:0] job_key;
  output wire [VDL_LEN_W-1:0] job_offset;
  output wire [VDL_LEN_W-1:0] job_msg_len;
  output wire [VDL_ADDR_W-1:0] job_sink_addr;
  output wire [VDL_KEY_W-1:0] job_sink_key;
  output wire [VDL_TS_W-1:0] job_ts;

  wire head_valid;
  wire [RJ_W-1:0] head;
  wire [VDL_WSEQ_W-1:0] fence;
  wire [VDL_WSEQ_W-1:0] fence_gap;
  wire passed;
  wire [ADDR_W:0] count;

  vdl_fifo #(
      .WIDTH (RJ_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(head_valid),
      .out_ready(job_valid),
      .out_data (head),
      .count    (count)
  );

  // Write s is complete once done_seq - s - 1 is below half the sequence space.
  assign fence = head[RJ_W-1-:VDL_WSEQ_W];
  assign fence_gap = done_seq - fence - 1'b1;
  assign passed = !fence_gap[VDL_WSEQ_W-1];

  // Written as a conditional so that line coverage counts the fence hold, which it does not
  // do for a plain AND in a continuous assignment
  assign job_valid = passed ? head_valid : 1'b0;

  assign {job_ts, job_sink_key, job_sink_addr, job_msg_len, job_offset, job_key, job_addr, job_count,
          job_psn, job_qpn} = head[RJ_W-VDL_WSEQ_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_count;
  assign unused_count = |count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
