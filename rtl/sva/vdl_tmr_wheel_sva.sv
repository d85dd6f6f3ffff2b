// Checker for the timer wheel, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_tmr_wheel_sva #(
    parameter NODE_W = 12
) (
    input logic            clk,
    input logic            rst_n,
    input logic            valid_c1,
    input logic            alloc_free,
    input logic            free_out_valid,
    input logic            free_push,
    input logic            free_in_ready,
    input logic            fire,
    input logic            expiry_in_ready,
    input logic [NODE_W:0] stale_count,
    input logic [NODE_W:0] stale_limit,
    input logic            expiry_valid,
    input logic            enable
);

  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) valid_c1 |=> !valid_c1);

  a_idle_before_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !valid_c1);

  // Pool
  a_free_node_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free |-> free_out_valid);

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_in_ready);

  a_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stale_count <= stale_limit);

  // Queues
  a_expiry_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> expiry_in_ready);

  a_expiry_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(expiry_valid));

endmodule

bind vdl_tmr_wheel vdl_tmr_wheel_sva #(
    .NODE_W(NODE_W)
) u_vdl_tmr_wheel_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_c1       (valid_c1),
    .alloc_free     (valid_c2 && take_free),
    .free_out_valid (free_out_valid),
    .free_push      (free_c3),
    .free_in_ready  (free_in_ready),
    .fire           (fire_c3),
    .expiry_in_ready(expiry_in_ready),
    .stale_count    (stale_count),
    .stale_limit    (STALE_LIMIT),
    .expiry_valid   (expiry_valid),
    .enable         (enable)
);

