// The pacer as vdl_sched sees it, which reads release_qpn only while release_valid is high
module pacer_release (
    clk,
    rst_n,
    tmr_now_ts,
    cfg_valid,
    cfg_qpn,
    cfg_rate,
    cfg_burst,
    charge_valid,
    charge_qpn,
    charge_bytes,
    release,
    pacer_vec
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"

  input wire clk;
  input wire rst_n;
  input wire [VDL_TS_W-1:0] tmr_now_ts;
  input wire cfg_valid;
  input wire [VDL_QPN_W-1:0] cfg_qpn;
  input wire [VDL_RATE_W-1:0] cfg_rate;
  input wire [VDL_RATE_W-1:0] cfg_burst;
  input wire charge_valid;
  input wire [VDL_QPN_W-1:0] charge_qpn;
  input wire [VDL_CHARGE_W-1:0] charge_bytes;
  output wire [VDL_QPN_W:0] release;
  output wire [VDL_NUM_QP-1:0] pacer_vec;

  wire release_valid;
  wire [VDL_QPN_W-1:0] release_qpn;

  vdl_sched_pacer u_pacer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tmr_now_ts   (tmr_now_ts),
      .cfg_valid    (cfg_valid),
      .cfg_qpn      (cfg_qpn),
      .cfg_rate     (cfg_rate),
      .cfg_burst    (cfg_burst),
      .charge_valid (charge_valid),
      .charge_qpn   (charge_qpn),
      .charge_bytes (charge_bytes),
      .release_valid(release_valid),
      .release_qpn  (release_qpn),
      .pacer_vec    (pacer_vec)
  );

  // The valid leaves in the same port as the QPN, so that the proof does not cut it
  assign release = {release_valid, release_valid ? release_qpn : {VDL_QPN_W{1'b0}}};

endmodule
