// Checker for vdl_txb, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_txb_sva #(
    parameter DATA_W = 512,
    parameter KEEP_W = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tx_axis_tready,
    input logic              tx_axis_tvalid,
    input logic              tx_axis_tlast,
    input logic [KEEP_W-1:0] tx_axis_tkeep,
    input logic [DATA_W-1:0] tx_axis_tdata,
    input logic              dma_txb_pl_rd_valid,
    input logic [DATA_W-1:0] dma_txb_pl_rd_data,
    input logic              dma_txb_pl_rd_first,
    input logic              dma_txb_pl_rd_last,
    input logic              dma_txb_pl_rd_err,
    input logic [       7:0] dma_txb_pl_rd_tag,
    input logic              txb_dma_pl_rd_ready,
    input logic              sq_txb_desc_valid,
    input logic [       9:0] sq_txb_desc_qpn,
    input logic [       7:0] sq_txb_desc_opcode,
    input logic [      23:0] sq_txb_desc_psn,
    input logic [      12:0] sq_txb_desc_pay_len,
    input logic [       1:0] sq_txb_desc_seg_count,
    input logic [      12:0] sq_txb_desc_seg0_len,
    input logic              txb_sq_desc_ready,
    input logic              loss_txb_ack_valid,
    input logic [       9:0] loss_txb_ack_qpn,
    input logic [       7:0] loss_txb_ack_opcode,
    input logic [      23:0] loss_txb_ack_psn,
    input logic              txb_loss_ack_ready,
    input logic              txb_obs_evt_valid,
    input logic [       5:0] txb_obs_evt_id,
    input logic              beat_valid,
    input logic              beat_in_ready,
    input logic              crc_out_valid,
    input logic              crc_in_ready,
    input logic              crc_pop,
    input logic              frame_head_valid
);

  localparam logic [7:0] OPC_READ_REQ = 8'h0C;
  localparam logic [7:0] OPC_ACK = 8'h11;
  localparam logic [7:0] OPC_NAK = 8'h12;
  localparam logic [5:0] EVT_TX_PACKET = 6'd0;
  localparam logic [5:0] EVT_ACK_SENT = 6'd10;
  localparam logic [5:0] EVT_NAK_SENT = 6'd11;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !tx_axis_tvalid && !txb_dma_pl_rd_ready && !txb_sq_desc_ready && !txb_loss_ack_ready &&
      !txb_obs_evt_valid);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tx_axis_tvalid,
        txb_dma_pl_rd_ready,
        txb_sq_desc_ready,
        txb_loss_ack_ready,
        txb_obs_evt_valid
      }
  ));

  // Line output
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_axis_tvalid && !tx_axis_tready |=> tx_axis_tvalid && $stable(
      tx_axis_tdata
  ) && $stable(
      tx_axis_tkeep
  ) && $stable(
      tx_axis_tlast
  ));

  a_tx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_axis_tvalid && !tx_axis_tlast |-> &tx_axis_tkeep);

  a_tx_keep_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_axis_tvalid |-> tx_axis_tkeep[0] && (tx_axis_tkeep & (tx_axis_tkeep + 1'b1)) == '0);

  a_evt_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_obs_evt_valid |-> txb_obs_evt_id inside {EVT_TX_PACKET, EVT_ACK_SENT, EVT_NAK_SENT});

  // Inputs keep the handshake rules
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_txb_desc_valid && !txb_sq_desc_ready |=> sq_txb_desc_valid && $stable(
      {sq_txb_desc_qpn, sq_txb_desc_opcode, sq_txb_desc_psn, sq_txb_desc_pay_len}
  ));

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_txb_ack_valid && !txb_loss_ack_ready |=> loss_txb_ack_valid && $stable(
      {loss_txb_ack_qpn, loss_txb_ack_opcode, loss_txb_ack_psn}
  ));

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_txb_pl_rd_valid && !txb_dma_pl_rd_ready |=> dma_txb_pl_rd_valid && $stable(
      {dma_txb_pl_rd_data, dma_txb_pl_rd_first, dma_txb_pl_rd_last, dma_txb_pl_rd_err,
       dma_txb_pl_rd_tag}
  ));

  // Descriptor contents the merger depends on
  a_desc_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_txb_desc_valid |-> sq_txb_desc_pay_len <= 13'd4096 && sq_txb_desc_seg_count <= 2'd2 &&
      (sq_txb_desc_pay_len == '0) == (sq_txb_desc_seg_count == '0));

  a_desc_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_txb_desc_valid && sq_txb_desc_seg_count == 2'd2 |->
      sq_txb_desc_seg0_len != '0 && sq_txb_desc_seg0_len < sq_txb_desc_pay_len);

  a_desc_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_txb_desc_valid |-> sq_txb_desc_opcode <= 8'h10 &&
      (sq_txb_desc_opcode != OPC_READ_REQ || sq_txb_desc_pay_len == '0));

  a_ack_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_txb_ack_valid |-> loss_txb_ack_opcode inside {OPC_ACK, OPC_NAK});

  // Queues never overflow
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_in_ready);

  a_crc_room :
  assert property (@(posedge clk) disable iff (!rst_n) crc_out_valid |-> crc_in_ready);

  a_frame_known :
  assert property (@(posedge clk) disable iff (!rst_n) crc_pop |-> frame_head_valid);

  // Coverage
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) tx_axis_tvalid && !tx_axis_tready);

  c_ack_between_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      loss_txb_ack_valid && txb_loss_ack_ready && sq_txb_desc_valid);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      dma_txb_pl_rd_valid && txb_dma_pl_rd_ready && dma_txb_pl_rd_err);

endmodule

bind vdl_txb vdl_txb_sva u_vdl_txb_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tx_axis_tready       (tx_axis_tready),
    .tx_axis_tvalid       (tx_axis_tvalid),
    .tx_axis_tlast        (tx_axis_tlast),
    .tx_axis_tkeep        (tx_axis_tkeep),
    .tx_axis_tdata        (tx_axis_tdata),
    .dma_txb_pl_rd_valid  (dma_txb_pl_rd_valid),
    .dma_txb_pl_rd_data   (dma_txb_pl_rd_data),
    .dma_txb_pl_rd_first  (dma_txb_pl_rd_first),
    .dma_txb_pl_rd_last   (dma_txb_pl_rd_last),
    .dma_txb_pl_rd_err    (dma_txb_pl_rd_err),
    .dma_txb_pl_rd_tag    (dma_txb_pl_rd_tag),
    .txb_dma_pl_rd_ready  (txb_dma_pl_rd_ready),
    .sq_txb_desc_valid    (sq_txb_desc_valid),
    .sq_txb_desc_qpn      (sq_txb_desc_qpn),
    .sq_txb_desc_opcode   (sq_txb_desc_opcode),
    .sq_txb_desc_psn      (sq_txb_desc_psn),
    .sq_txb_desc_pay_len  (sq_txb_desc_pay_len),
    .sq_txb_desc_seg_count(sq_txb_desc_seg_count),
    .sq_txb_desc_seg0_len (sq_txb_desc_seg0_len),
    .txb_sq_desc_ready    (txb_sq_desc_ready),
    .loss_txb_ack_valid   (loss_txb_ack_valid),
    .loss_txb_ack_qpn     (loss_txb_ack_qpn),
    .loss_txb_ack_opcode  (loss_txb_ack_opcode),
    .loss_txb_ack_psn     (loss_txb_ack_psn),
    .txb_loss_ack_ready   (txb_loss_ack_ready),
    .txb_obs_evt_valid    (txb_obs_evt_valid),
    .txb_obs_evt_id       (txb_obs_evt_id),
    .beat_valid           (beat_valid),
    .beat_in_ready        (beat_in_ready),
    .crc_out_valid        (crc_out_valid),
    .crc_in_ready         (crc_in_ready),
    .crc_pop              (crc_pop),
    .frame_head_valid     (frame_head_valid)
);
