// Checker for one counter bank
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_obs_bank_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       class_clear,
    input logic [3:0] use_ram,
    input logic       rd_issue,
    input logic [1:0] rd_ram,
    input logic       rd_req,
    input logic       rd_ack,
    input logic       upd_valid
);

  // A read port serves either the event or the host
  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !use_ram[rd_ram]);

  a_no_update_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> use_ram == 4'd0);

  // The context sends class updates only after its own sweep, which outlasts the clearing of
  // the class table but not the whole counter sweep
  a_no_class_update_in_clear :
  assume property (@(posedge clk) disable iff (!rst_n) class_clear |-> !upd_valid);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_req);

  c_host_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ack);

  c_update_in_counter_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear && !class_clear && upd_valid);

  c_busy_read :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req && !rd_issue && use_ram != 4'd0);

endmodule

bind vdl_obs_bank vdl_obs_bank_sva u_vdl_obs_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .class_clear(class_clear),
    .use_ram(use_ram),
    .rd_issue(rd_issue),
    .rd_ram(rd_ram),
    .rd_req(rd_req),
    .rd_ack(rd_ack),
    .upd_valid(upd_valid)
);
