// Receive parser and buffer. Frames are written into the receive buffer as they arrive and
// parsed on the way, and a verdict stage then joins each frame record with its CRC result.
// Good ACK and NAK frames go to vdl_loss, every other good frame goes to vdl_rxo with the handle
// of its buffered payload, and a dropped frame returns its chunks and counts its reason. The
// MAC is never stalled. A request frame is dropped as buffer full only when its chunks cannot
// be had, and an ACK or NAK only when the queue to vdl_loss is full.
module vdl_rxp (
    clk,
    rst_n,
    rx_axis_tready,
    rx_axis_tvalid,
    rx_axis_tuser,
    rx_axis_tlast,
    rx_axis_tkeep,
    rx_axis_tdata,
    ctx_init_done,
    host_cfg_mac,
    host_cfg_ip,
    host_cfg_udp_port,
    host_cfg_rx_enable,
    rxp_rxo_pkt_valid,
    rxp_rxo_pkt_qpn,
    rxp_rxo_pkt_opcode,
    rxp_rxo_pkt_flags,
    rxp_rxo_pkt_psn,
    rxp_rxo_pkt_msn,
    rxp_rxo_pkt_offset,
    rxp_rxo_pkt_msg_len,
    rxp_rxo_pkt_raddr,
    rxp_rxo_pkt_rkey,
    rxp_rxo_pkt_imm,
    rxp_rxo_pkt_ts,
    rxp_rxo_pkt_sink_addr,
    rxp_rxo_pkt_sink_key,
    rxp_rxo_pkt_pay_len,
    rxp_rxo_pkt_handle,
    rxo_rxp_pkt_ready,
    rxp_loss_pkt_valid,
    rxp_loss_pkt_qpn,
    rxp_loss_pkt_opcode,
    rxp_loss_pkt_syndrome,
    rxp_loss_pkt_psn,
    rxp_loss_pkt_msn,
    rxp_loss_pkt_echo_ts,
    rxp_loss_pkt_sack,
    loss_rxp_pkt_ready,
    rxo_rxp_rd_valid,
    rxo_rxp_rd_handle,
    rxo_rxp_free_valid,
    rxo_rxp_free_handle,
    rxp_rxo_rd_ready,
    rxp_rxo_data_valid,
    rxp_rxo_data,
    rxp_rxo_data_last,
    rxo_rxp_data_ready,
    rxp_obs_evt_valid,
    rxp_obs_evt_id,
    rxp_obs_evt_qpn,
    rxp_obs_evt_bytes
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Top-level ports
  output wire rx_axis_tready;
  input wire rx_axis_tvalid;
  input wire rx_axis_tuser;
  input wire rx_axis_tlast;
  input wire [VDL_KEEP_W-1:0] rx_axis_tkeep;
  input wire [VDL_DATA_W-1:0] rx_axis_tdata;

  // Init sweep
  input wire ctx_init_done;

  // Global configuration
  input wire [VDL_MAC_W-1:0] host_cfg_mac;
  input wire [VDL_IP_W-1:0] host_cfg_ip;
  input wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  input wire host_cfg_rx_enable;

  // Received requests
  output wire rxp_rxo_pkt_valid;
  output wire [VDL_QPN_W-1:0] rxp_rxo_pkt_qpn;
  output wire [VDL_OPC_W-1:0] rxp_rxo_pkt_opcode;
  output wire [VDL_FLAGS_W-1:0] rxp_rxo_pkt_flags;
  output wire [VDL_PSN_W-1:0] rxp_rxo_pkt_psn;
  output wire [VDL_MSN_W-1:0] rxp_rxo_pkt_msn;
  output wire [VDL_LEN_W-1:0] rxp_rxo_pkt_offset;
  output wire [VDL_LEN_W-1:0] rxp_rxo_pkt_msg_len;
  output wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_raddr;
  output wire [VDL_KEY_W-1:0] rxp_rxo_pkt_rkey;
  output wire [VDL_IMM_W-1:0] rxp_rxo_pkt_imm;
  output wire [VDL_TS_W-1:0] rxp_rxo_pkt_ts;
  output wire [VDL_ADDR_W-1:0] rxp_rxo_pkt_sink_addr;
  output wire [VDL_KEY_W-1:0] rxp_rxo_pkt_sink_key;
  output wire [VDL_DMA_LEN_W-1:0] rxp_rxo_pkt_pay_len;
  output wire [VDL_BUF_HANDLE_W-1:0] rxp_rxo_pkt_handle;
  input wire rxo_rxp_pkt_ready;

  // Received ACKs
  output wire rxp_loss_pkt_valid;
  output wire [VDL_QPN_W-1:0] rxp_loss_pkt_qpn;
  output wire [VDL_OPC_W-1:0] rxp_loss_pkt_opcode;
  output wire [VDL_SYN_W-1:0] rxp_loss_pkt_syndrome;
  output wire [VDL_PSN_W-1:0] rxp_loss_pkt_psn;
  output wire [VDL_MSN_W-1:0] rxp_loss_pkt_msn;
  output wire [VDL_TS_W-1:0] rxp_loss_pkt_echo_ts;
  output wire [VDL_WINDOW-1:0] rxp_loss_pkt_sack;
  input wire loss_rxp_pkt_ready;

  // Receive buffer reads
  input wire rxo_rxp_rd_valid;
  input wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_rd_handle;
  input wire rxo_rxp_free_valid;
  input wire [VDL_BUF_HANDLE_W-1:0] rxo_rxp_free_handle;
  output wire rxp_rxo_rd_ready;
  output wire rxp_rxo_data_valid;
  output wire [VDL_DATA_W-1:0] rxp_rxo_data;
  output wire rxp_rxo_data_last;
  input wire rxo_rxp_data_ready;

  // Counter events
  output reg rxp_obs_evt_valid;
  output reg [VDL_EVT_W-1:0] rxp_obs_evt_id;
  output reg [VDL_QPN_W-1:0] rxp_obs_evt_qpn;
  output reg [VDL_CHARGE_W-1:0] rxp_obs_evt_bytes;

  localparam FRAME_DEPTH = 16;
  localparam FRAME_ADDR_W = 4;
  localparam CRC_DEPTH = 8;
  localparam CRC_ADDR_W = 3;
  localparam RXO_DEPTH = 1 << RXP_CHUNK_W;
  localparam RXO_ADDR_W = RXP_CHUNK_W;
  localparam LOSS_DEPTH = 16;
  localparam LOSS_ADDR_W = 4;
  localparam EVT_DEPTH = 8;
  localparam EVT_ADDR_W = 3;
  localparam RXO_W = VDL_QPN_W + VDL_OPC_W + VDL_FLAGS_W + VDL_PSN_W + VDL_MSN_W + 2 * VDL_LEN_W +
      VDL_ADDR_W + VDL_KEY_W + VDL_IMM_W + VDL_TS_W + VDL_ADDR_W + VDL_KEY_W + VDL_DMA_LEN_W +
      VDL_BUF_HANDLE_W;
  localparam LOSS_W = VDL_QPN_W + VDL_OPC_W + VDL_SYN_W + VDL_PSN_W + VDL_MSN_W + VDL_TS_W +
      VDL_WINDOW;
  localparam EVT_REC_W = VDL_EVT_W + VDL_QPN_W + VDL_FRAME_LEN_W;

  integer i;

  /* verilator lint_off UNUSEDSIGNAL */  // queue flags and free count checked by the bound assertions
  wire frame_in_ready;
  wire crc_in_ready;
  wire main_in_ready;
  wire ecn_in_ready;
  wire [RXP_CHUNK_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Parser
  wire beat_valid;
  wire beat_first;
  wire beat_last;
  wire [RXP_BEATS_W-1:0] beat_index;
  wire [RXP_BEATS_W-1:0] beat_bytes;
  wire [VDL_DATA_W-1:0] beat_data;
  wire [VDL_DATA_W-8*VDL_THDR_OFS-1:0] prev_tail;
  wire alloc_request;
  wire [RXP_CHUNK_COUNT_W-1:0] alloc_chunks;
  wire [RXP_CHUNK_W-1:0] chain_head;
  wire [RXP_CHUNK_W-1:0] chain_tail;
  wire [RXP_CHUNK_COUNT_W-1:0] chain_count;
  wire chain_fail;
  wire frame_valid;
  wire [RXP_INFO_W-1:0] frame_info;
  wire crc_valid;
  wire [31:0] crc_value;

  vdl_rxp_parse u_parse (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_axis_tready    (rx_axis_tready),
      .rx_axis_tvalid    (rx_axis_tvalid),
      .rx_axis_tuser     (rx_axis_tuser),
      .rx_axis_tlast     (rx_axis_tlast),
      .rx_axis_tkeep     (rx_axis_tkeep),
      .rx_axis_tdata     (rx_axis_tdata),
      .ctx_init_done     (ctx_init_done),
      .host_cfg_mac      (host_cfg_mac),
      .host_cfg_ip       (host_cfg_ip),
      .host_cfg_udp_port (host_cfg_udp_port),
      .host_cfg_rx_enable(host_cfg_rx_enable),
      .beat_valid        (beat_valid),
      .beat_first        (beat_first),
      .beat_last         (beat_last),
      .beat_index        (beat_index),
      .beat_bytes        (beat_bytes),
      .beat_data         (beat_data),
      .prev_tail         (prev_tail),
      .alloc_request     (alloc_request),
      .alloc_chunks      (alloc_chunks),
      .chain_head        (chain_head),
      .chain_tail        (chain_tail),
      .chain_count       (chain_count),
      .chain_fail        (chain_fail),
      .frame_valid       (frame_valid),
      .frame_info        (frame_info),
      .crc_valid         (crc_valid),
      .crc_value         (crc_value)
  );

  // Frame records and CRC results wait here for each other
  wire head_valid;
  wire head_pop;
  wire [RXP_INFO_W-1:0] head;
  wire crc_head_valid;
  wire crc_pop;
  wire [31:0] crc_head;

  vdl_fifo_ram #(
      .WIDTH (RXP_INFO_W),
      .DEPTH (FRAME_DEPTH),
      .ADDR_W(FRAME_ADDR_W)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_valid),
      .in_ready (frame_in_ready),
      .in_data  (frame_info),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vdl_fifo #(
      .WIDTH (32),
      .DEPTH (CRC_DEPTH),
      .ADDR_W(CRC_ADDR_W)
  ) u_crcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_valid),
      .in_ready (crc_in_ready),
      .in_data  (crc_value),
      .out_valid(crc_head_valid),
      .out_ready(crc_pop),
      .out_data (crc_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Verdict, first stage: every check
  wire head_crc_used;
  wire head_crc_bad;
  reg head_fail;
  reg [VDL_DROP_W-1:0] head_reason;

  assign head_crc_used = head[RXP_CRC_USED];
  assign head_pop = head_valid && (!head_crc_used || crc_head_valid);
  assign crc_pop = head_pop && head_crc_used;
  assign head_crc_bad = head_crc_used && crc_head != head[RXP_TRAILER_LSB+:32];

  always @(*) begin
    head_fail   = 1'b1;
    head_reason = head[RXP_EARLY_REASON_LSB+:VDL_DROP_W];
    if (head[RXP_EARLY_FAIL]) head_reason = head[RXP_EARLY_REASON_LSB+:VDL_DROP_W];
    else if (head_crc_bad) head_reason = VDL_DROP_CRC;
    else if (head[RXP_LATE_FAIL]) head_reason = head[RXP_LATE_REASON_LSB+:VDL_DROP_W];
    else head_fail = 1'b0;
  end

  reg v_valid;
  reg v_fail;
  reg [VDL_DROP_W-1:0] v_reason;
  reg [RXP_INFO_W-1:0] v_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_valid <= 1'b0;
    else v_valid <= head_pop;
  end

  always @(posedge clk) begin
    if (head_pop) begin
      v_fail   <= head_fail;
      v_reason <= head_reason;
      v_info   <= head;
    end
  end

  // Verdict, second stage: hand on or drop
  wire [VDL_QPN_W-1:0] v_qpn;
  wire [VDL_OPC_W-1:0] v_opcode;
  wire [RXP_TAIL_W-1:0] v_tail;
  wire v_to_loss;
  wire [RXP_CHUNK_W-1:0] v_chain_head;
  wire [RXP_CHUNK_COUNT_W-1:0] v_chain_count;
  wire rxo_in_ready;
  wire loss_in_ready;
  wire rxo_offer;
  wire rxo_push;
  wire loss_push;
  wire v_drop;
  wire [VDL_DROP_W-1:0] v_drop_reason;
  reg [VDL_WINDOW-1:0] v_sack;

  assign v_qpn = v_info[RXP_QPN_LSB+:VDL_QPN_W];
  assign v_opcode = v_info[RXP_OPCODE_LSB+:VDL_OPC_W];
  assign v_tail = v_info[RXP_TAIL_LSB+:RXP_TAIL_W];
  assign v_to_loss = v_info[RXP_TO_LOSS];
  assign v_chain_head = v_info[RXP_CHAIN_HEAD_LSB+:RXP_CHUNK_W];
  assign v_chain_count = v_info[RXP_CHAIN_COUNT_LSB+:RXP_CHUNK_COUNT_W];

  // A READ response hands on its echo timestamp in place of its own.
  wire v_rdresp = v_opcode >= VDL_OPC_READ_RESP_FIRST && v_opcode <= VDL_OPC_READ_RESP_ONLY;
  wire [VDL_TS_W-1:0] v_ts = v_rdresp ? v_tail[VDL_TS_W-1:0] : v_info[RXP_TS_LSB+:VDL_TS_W];

  // Every frame queued for vdl_rxo holds at least one chunk until vdl_rxo frees it, so a queue
  // with an entry per chunk always has room. A small request behind a translation miss then
  // waits in the buffer instead of being dropped.
  assign rxo_offer = v_valid && !v_fail && !v_to_loss;
  assign rxo_push = rxo_offer && rxo_in_ready;
  assign loss_push = v_valid && !v_fail && v_to_loss && loss_in_ready;
  assign v_drop = v_valid && !rxo_push && !loss_push;
  assign v_drop_reason = v_fail ? v_reason : VDL_DROP_BUFFER_FULL;

  // SACK bit i travels in bit i%8 of header byte 44 + i/8.
  always @(*) begin
    for (i = 0; i < VDL_WINDOW / 8; i = i + 1) begin
      v_sack[8*i+:8] = v_tail[RXP_TAIL_W-8-8*i+:8];
    end
  end

  vdl_fifo_ram #(
      .WIDTH (RXO_W),
      .DEPTH (RXO_DEPTH),
      .ADDR_W(RXO_ADDR_W)
  ) u_rxo_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rxo_push),
      .in_ready(rxo_in_ready),
      .in_data({
        v_qpn,
        v_opcode,
        v_info[RXP_FLAGS_LSB+:VDL_FLAGS_W],
        v_info[RXP_PSN_LSB+:VDL_PSN_W],
        v_info[RXP_MSN_LSB+:VDL_MSN_W],
        v_info[RXP_OFFSET_LSB+:VDL_LEN_W],
        v_info[RXP_MSG_LEN_LSB+:VDL_LEN_W],
        v_info[RXP_RADDR_LSB+:VDL_ADDR_W],
        v_info[RXP_RKEY_LSB+:VDL_KEY_W],
        v_info[RXP_IMM_LSB+:VDL_IMM_W],
        v_ts,
        v_tail[RXP_TAIL_W-1-:VDL_ADDR_W+VDL_KEY_W],
        v_info[RXP_PAY_LEN_LSB+:VDL_DMA_LEN_W],
        v_chain_head
      }),
      .out_valid(rxp_rxo_pkt_valid),
      .out_ready(rxo_rxp_pkt_ready),
      .out_data({
        rxp_rxo_pkt_qpn,
        rxp_rxo_pkt_opcode,
        rxp_rxo_pkt_flags,
        rxp_rxo_pkt_psn,
        rxp_rxo_pkt_msn,
        rxp_rxo_pkt_offset,
        rxp_rxo_pkt_msg_len,
        rxp_rxo_pkt_raddr,
        rxp_rxo_pkt_rkey,
        rxp_rxo_pkt_imm,
        rxp_rxo_pkt_ts,
        rxp_rxo_pkt_sink_addr,
        rxp_rxo_pkt_sink_key,
        rxp_rxo_pkt_pay_len,
        rxp_rxo_pkt_handle
      }),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vdl_fifo_ram #(
      .WIDTH (LOSS_W),
      .DEPTH (LOSS_DEPTH),
      .ADDR_W(LOSS_ADDR_W)
  ) u_loss_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(loss_push),
      .in_ready(loss_in_ready),
      .in_data({
        v_qpn,
        v_opcode,
        v_info[RXP_SYNDROME_LSB+:VDL_SYN_W],
        v_info[RXP_PSN_LSB+:VDL_PSN_W],
        v_info[RXP_MSN_LSB+:VDL_MSN_W],
        v_tail[VDL_TS_W-1:0],
        v_sack
      }),
      .out_valid(rxp_loss_pkt_valid),
      .out_ready(loss_rxp_pkt_ready),
      .out_data({
        rxp_loss_pkt_qpn,
        rxp_loss_pkt_opcode,
        rxp_loss_pkt_syndrome,
        rxp_loss_pkt_psn,
        rxp_loss_pkt_msn,
        rxp_loss_pkt_echo_ts,
        rxp_loss_pkt_sack
      }),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Receive buffer
  wire keep_valid;
  wire drop_valid;

  assign keep_valid = rxo_push;
  assign drop_valid = v_drop && v_chain_count != {RXP_CHUNK_COUNT_W{1'b0}};

  vdl_rxp_buf u_buf (
      .clk                (clk),
      .rst_n              (rst_n),
      .beat_valid         (beat_valid),
      .beat_first         (beat_first),
      .beat_last          (beat_last),
      .beat_index         (beat_index),
      .beat_bytes         (beat_bytes),
      .beat_data          (beat_data),
      .prev_tail          (prev_tail),
      .alloc_request      (alloc_request),
      .alloc_chunks       (alloc_chunks),
      .chain_head         (chain_head),
      .chain_tail         (chain_tail),
      .chain_count        (chain_count),
      .chain_fail         (chain_fail),
      .keep_valid         (keep_valid),
      .keep_head          (v_chain_head),
      .keep_tail          (v_info[RXP_CHAIN_TAIL_LSB+:RXP_CHUNK_W]),
      .keep_beats         (v_info[RXP_BEATS_LSB+:RXP_BEATS_W]),
      .drop_valid         (drop_valid),
      .drop_head          (v_chain_head),
      .drop_tail          (v_info[RXP_CHAIN_TAIL_LSB+:RXP_CHUNK_W]),
      .drop_count         (v_chain_count),
      .rxo_rxp_rd_valid   (rxo_rxp_rd_valid),
      .rxo_rxp_rd_handle  (rxo_rxp_rd_handle),
      .rxo_rxp_free_valid (rxo_rxp_free_valid),
      .rxo_rxp_free_handle(rxo_rxp_free_handle),
      .rxp_rxo_rd_ready   (rxp_rxo_rd_ready),
      .rxp_rxo_data_valid (rxp_rxo_data_valid),
      .rxp_rxo_data       (rxp_rxo_data),
      .rxp_rxo_data_last  (rxp_rxo_data_last),
      .rxo_rxp_data_ready (rxo_rxp_data_ready),
      .free_count         (free_count)
  );

  // Count events
  // A good frame with an ECN mark makes two events, so marks wait in their own queue.
  wire [VDL_QPN_W-1:0] evt_qpn;
  wire main_valid;
  wire [EVT_REC_W-1:0] main_head;
  wire ecn_push;
  wire ecn_valid;
  wire [EVT_REC_W-1:0] ecn_head;

  assign evt_qpn  = !v_drop || v_drop_reason == VDL_DROP_BUFFER_FULL ? v_qpn : {VDL_QPN_W{1'b0}};
  assign ecn_push = v_valid && !v_drop && v_info[RXP_CE];

  vdl_fifo #(
      .WIDTH (EVT_REC_W),
      .DEPTH (EVT_DEPTH),
      .ADDR_W(EVT_ADDR_W)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v_valid),
      .in_ready(main_in_ready),
      .in_data({
        v_drop ? VDL_EVT_DROP_BASE + {2'b00, v_drop_reason} : VDL_EVT_RX_PACKET,
        evt_qpn,
        v_info[RXP_FRAME_LEN_LSB+:VDL_FRAME_LEN_W]
      }),
      .out_valid(main_valid),
      .out_ready(main_valid),
      .out_data(main_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vdl_fifo #(
      .WIDTH (EVT_REC_W),
      .DEPTH (EVT_DEPTH),
      .ADDR_W(EVT_ADDR_W)
  ) u_ecn_events (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ecn_push),
      .in_ready(ecn_in_ready),
      .in_data({VDL_EVT_ECN, v_qpn, {VDL_FRAME_LEN_W{1'b0}}}),
      .out_valid(ecn_valid),
      .out_ready(ecn_valid && !main_valid),
      .out_data(ecn_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_obs_evt_valid <= 1'b0;
      rxp_obs_evt_id    <= {VDL_EVT_W{1'b0}};
      rxp_obs_evt_qpn   <= {VDL_QPN_W{1'b0}};
      rxp_obs_evt_bytes <= {VDL_CHARGE_W{1'b0}};
    end else begin
      rxp_obs_evt_valid <= main_valid || ecn_valid;
      if (main_valid || ecn_valid) begin
        {rxp_obs_evt_id, rxp_obs_evt_qpn} <= main_valid ? main_head[EVT_REC_W-1:VDL_FRAME_LEN_W] :
            ecn_head[EVT_REC_W-1:VDL_FRAME_LEN_W];
        rxp_obs_evt_bytes <= {
          {(VDL_CHARGE_W - VDL_FRAME_LEN_W) {1'b0}},
          main_valid ? main_head[VDL_FRAME_LEN_W-1:0] : ecn_head[VDL_FRAME_LEN_W-1:0]
        };
      end
    end
  end
endmodule
