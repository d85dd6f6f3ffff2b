// Checker for vdl_rxp, bound to every instance
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_rxp_sva #(
    parameter DATA_W   = 512,
    parameter HANDLE_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rx_axis_tready,
    input logic                rx_axis_tvalid,
    input logic                rx_axis_tlast,
    input logic [        63:0] rx_axis_tkeep,
    input logic                rxp_rxo_pkt_valid,
    input logic                rxo_rxp_pkt_ready,
    input logic [         9:0] rxp_rxo_pkt_qpn,
    input logic [        23:0] rxp_rxo_pkt_psn,
    input logic [        12:0] rxp_rxo_pkt_pay_len,
    input logic [HANDLE_W-1:0] rxp_rxo_pkt_handle,
    input logic                rxp_loss_pkt_valid,
    input logic                loss_rxp_pkt_ready,
    input logic [         9:0] rxp_loss_pkt_qpn,
    input logic [        23:0] rxp_loss_pkt_psn,
    input logic                rxo_rxp_rd_valid,
    input logic [HANDLE_W-1:0] rxo_rxp_rd_handle,
    input logic                rxp_rxo_rd_ready,
    input logic                rxo_rxp_free_valid,
    input logic [HANDLE_W-1:0] rxo_rxp_free_handle,
    input logic                rxp_rxo_data_valid,
    input logic                rxo_rxp_data_ready,
    input logic [  DATA_W-1:0] rxp_rxo_data,
    input logic                rxp_rxo_data_last,
    input logic                rxp_obs_evt_valid,
    input logic                frame_valid,
    input logic                frame_in_ready,
    input logic                crc_valid,
    input logic                crc_in_ready,
    input logic                v_valid,
    input logic                rxo_offer,
    input logic                rxo_in_ready,
    input logic                main_in_ready,
    input logic                ecn_push,
    input logic                ecn_in_ready,
    input logic                keep_valid,
    input logic [HANDLE_W-1:0] keep_handle
);

  localparam int NUM_HANDLES = 1 << HANDLE_W;

  // Handles owned downstream, and reads whose data has not all been taken, in order
  localparam int READS = 8;

  logic [NUM_HANDLES-1:0] live;
  logic [   HANDLE_W-1:0] read_queue     [READS];
  logic [            2:0] read_head;
  logic [            2:0] read_tail;
  logic [            3:0] reads_open;
  logic                   read_taken;
  logic                   read_done;
  logic                   free_hits_read;

  assign read_taken = rxo_rxp_rd_valid && rxp_rxo_rd_ready;
  assign read_done  = rxp_rxo_data_valid && rxo_rxp_data_ready && rxp_rxo_data_last;

  // A free may come with the last beat of its read, because every beat has then left the RAM
  // and the chunks go back on the free list two cycles later.
  always_comb begin
    free_hits_read = 1'b0;
    for (int k = 0; k < READS; k++) begin
      if (k < reads_open && !(k == 0 && read_done) &&
          read_queue[3'(read_head+k)] == rxo_rxp_free_handle) begin
        free_hits_read = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live       <= '0;
      read_head  <= '0;
      read_tail  <= '0;
      reads_open <= '0;
    end else begin
      if (keep_valid) live[keep_handle] <= 1'b1;
      if (rxo_rxp_free_valid) live[rxo_rxp_free_handle] <= 1'b0;
      if (read_taken) begin
        read_queue[read_tail] <= rxo_rxp_rd_handle;
        read_tail <= read_tail + 1'b1;
      end
      if (read_done) read_head <= read_head + 1'b1;
      reads_open <= reads_open + 4'(read_taken) - 4'(read_done);
    end
  end

  // Reset, and the MAC is never stalled after it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !rx_axis_tready && !rxp_rxo_pkt_valid && !rxp_loss_pkt_valid && !rxp_rxo_rd_ready &&
      !rxp_rxo_data_valid && !rxp_obs_evt_valid);

  a_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rx_axis_tready);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rx_axis_tready,
        rxp_rxo_pkt_valid,
        rxp_loss_pkt_valid,
        rxp_rxo_rd_ready,
        rxp_rxo_data_valid,
        rxp_obs_evt_valid
      }
  ));

  a_keep_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_axis_tvalid && rx_axis_tlast |-> (rx_axis_tkeep & (rx_axis_tkeep + 1'b1)) == '0);

  // Output handshakes
  a_rxo_pkt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_rxo_pkt_valid && !rxo_rxp_pkt_ready |=> rxp_rxo_pkt_valid && $stable(
      {rxp_rxo_pkt_qpn, rxp_rxo_pkt_psn, rxp_rxo_pkt_pay_len, rxp_rxo_pkt_handle}
  ));

  a_loss_pkt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_loss_pkt_valid && !loss_rxp_pkt_ready |=> rxp_loss_pkt_valid && $stable(
      {rxp_loss_pkt_qpn, rxp_loss_pkt_psn}
  ));

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxp_rxo_data_valid && !rxo_rxp_data_ready |=> rxp_rxo_data_valid && $stable(
      {rxp_rxo_data, rxp_rxo_data_last}
  ));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_rxp_rd_valid && !rxp_rxo_rd_ready |=> rxo_rxp_rd_valid && $stable(
      rxo_rxp_rd_handle
  ));

  // Handle ownership
  a_handle_unique :
  assert property (@(posedge clk) disable iff (!rst_n) keep_valid |-> !live[keep_handle]);

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_rxp_free_valid |-> live[rxo_rxp_free_handle]);

  a_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_rxp_rd_valid && rxp_rxo_rd_ready |-> live[rxo_rxp_rd_handle]);

  a_no_free_while_read :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_rxp_free_valid |-> !free_hits_read);

  a_data_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_rxo_data_valid |-> reads_open != '0);

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 4'(READS));

  // Internal queues never overflow
  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> frame_in_ready);

  a_crc_room :
  assert property (@(posedge clk) disable iff (!rst_n) crc_valid |-> crc_in_ready);

  a_rxo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rxo_offer |-> rxo_in_ready);

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) v_valid |-> main_in_ready);

  a_ecn_room :
  assert property (@(posedge clk) disable iff (!rst_n) ecn_push |-> ecn_in_ready);

  // Coverage
  c_back_to_back_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_axis_tvalid && rx_axis_tlast ##1 rx_axis_tvalid ##1 rx_axis_tvalid && rx_axis_tlast);

  c_rxo_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) rxp_rxo_pkt_valid && !rxo_rxp_pkt_ready);

endmodule

bind vdl_rxp vdl_rxp_sva u_vdl_rxp_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_axis_tready     (rx_axis_tready),
    .rx_axis_tvalid     (rx_axis_tvalid),
    .rx_axis_tlast      (rx_axis_tlast),
    .rx_axis_tkeep      (rx_axis_tkeep),
    .rxp_rxo_pkt_valid  (rxp_rxo_pkt_valid),
    .rxo_rxp_pkt_ready  (rxo_rxp_pkt_ready),
    .rxp_rxo_pkt_qpn    (rxp_rxo_pkt_qpn),
    .rxp_rxo_pkt_psn    (rxp_rxo_pkt_psn),
    .rxp_rxo_pkt_pay_len(rxp_rxo_pkt_pay_len),
    .rxp_rxo_pkt_handle (rxp_rxo_pkt_handle),
    .rxp_loss_pkt_valid (rxp_loss_pkt_valid),
    .loss_rxp_pkt_ready (loss_rxp_pkt_ready),
    .rxp_loss_pkt_qpn   (rxp_loss_pkt_qpn),
    .rxp_loss_pkt_psn   (rxp_loss_pkt_psn),
    .rxo_rxp_rd_valid   (rxo_rxp_rd_valid),
    .rxo_rxp_rd_handle  (rxo_rxp_rd_handle),
    .rxp_rxo_rd_ready   (rxp_rxo_rd_ready),
    .rxo_rxp_free_valid (rxo_rxp_free_valid),
    .rxo_rxp_free_handle(rxo_rxp_free_handle),
    .rxp_rxo_data_valid (rxp_rxo_data_valid),
    .rxo_rxp_data_ready (rxo_rxp_data_ready),
    .rxp_rxo_data       (rxp_rxo_data),
    .rxp_rxo_data_last  (rxp_rxo_data_last),
    .rxp_obs_evt_valid  (rxp_obs_evt_valid),
    .frame_valid        (frame_valid),
    .frame_in_ready     (frame_in_ready),
    .crc_valid          (crc_valid),
    .crc_in_ready       (crc_in_ready),
    .v_valid            (v_valid),
    .rxo_offer          (rxo_offer),
    .rxo_in_ready       (rxo_in_ready),
    .main_in_ready      (main_in_ready),
    .ecn_push           (ecn_push),
    .ecn_in_ready       (ecn_in_ready),
    .keep_valid         (keep_valid),
    .keep_handle        (v_chain_head)
);
