// Checker for the completion queue pipeline
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_host_cq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_apply,
    input logic        pipe_empty,
    input logic        take,
    input logic        cfg_valid,
    input logic        land,
    input logic        flight_valid,
    input logic [ 4:0] flight_count,
    input logic        s1_advance,
    input logic        s1_write,
    input logic        s2_valid,
    input logic        s3_valid,
    input logic [15:0] pi_all      [64],
    input logic [15:0] alloc_all   [64],
    input logic [63:0] irq_cq,
    input logic        s1_gone,
    input logic        hold_valid,
    input logic [ 9:0] hold_qpn,
    input logic        rxo_drop,
    input logic        rxo_valid,
    input logic [ 9:0] rxo_qpn
);

  // Setup only meets an empty pipeline
  a_setup_drained :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |-> pipe_empty);

  a_no_take_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> !take);

  // Every landing write was issued
  a_land_issued :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> flight_valid);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count <= 5'd16);

  // Slots handed out and not yet landed
  // A slot is taken when its CQE leaves stage 1, so stages 2 and 3 hold slots as well as the
  // 16 writes in flight, and one CQ can be 18 slots ahead of its producer index.
  logic [31:0] slots_taken;
  always_comb begin
    slots_taken = 32'd0;
    for (int index = 0; index < 64; index++) begin
      slots_taken += 32'(16'(alloc_all[index] - pi_all[index]));
    end
  end

  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slots_taken == 32'(s2_valid) + 32'(s3_valid) + 32'(flight_count));

  genvar cq;
  generate
    for (cq = 0; cq < 64; cq = cq + 1) begin : g_cq
      a_pi_behind_alloc :
      assert property (@(posedge clk) disable iff (!rst_n)
          16'(alloc_all[cq] - pi_all[cq]) <= 16'd18);
    end
  endgenerate

  // A receive CQE of a reset connection is dropped, and the flag set while the hold is on stays
  // with the CQE at the port until it is taken
  a_gone_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) s1_advance |-> !(s1_gone && s1_write));

  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_drop && rxo_valid && !take |=> rxo_drop);

  a_drop_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && rxo_valid && rxo_qpn == hold_qpn && !take |=> rxo_drop);

  c_rxo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) take && rxo_drop);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_cq != 64'd0);

  c_write_taken :
  cover property (@(posedge clk) disable iff (!rst_n) s1_advance && s1_write);

endmodule

bind vdl_host_cq vdl_host_cq_sva u_vdl_host_cq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_apply(cfg_apply),
    .pipe_empty(pipe_empty),
    .take(take),
    .cfg_valid(cfg_valid),
    .land(land),
    .flight_valid(flight_valid),
    .flight_count(flight_count),
    .s1_advance(s1_advance),
    .s1_write(s1_write),
    .s2_valid(s2_valid),
    .s3_valid(s3_valid),
    .pi_all(pi_all),
    .alloc_all(alloc_all),
    .irq_cq(irq_cq),
    .s1_gone(s1_gone),
    .hold_valid(hold_valid),
    .hold_qpn(hold_qpn),
    .rxo_drop(rxo_drop),
    .rxo_valid(rxo_valid),
    .rxo_qpn(rxo_qpn)
);
