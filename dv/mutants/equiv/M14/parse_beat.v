// The parser as vdl_rxp_buf sees it, which uses the beat, its byte count and the chunk claim
// only in terms that also hold beat_valid
module parse_beat (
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
    beat,
    beat_first,
    beat_last,
    beat_index,
    prev_tail,
    alloc_request,
    chain_head,
    chain_tail,
    chain_count,
    chain_fail,
    frame_valid,
    frame_info,
    crc_valid,
    crc_value
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxp_info.vh"

  input wire clk;
  input wire rst_n;
  output wire rx_axis_tready;
  input wire rx_axis_tvalid;
  input wire rx_axis_tuser;
  input wire rx_axis_tlast;
  input wire [VDL_KEEP_W-1:0] rx_axis_tkeep;
  input wire [VDL_DATA_W-1:0] rx_axis_tdata;
  input wire ctx_init_done;
  input wire [VDL_MAC_W-1:0] host_cfg_mac;
  input wire [VDL_IP_W-1:0] host_cfg_ip;
  input wire [VDL_PORT_W-1:0] host_cfg_udp_port;
  input wire host_cfg_rx_enable;
  output wire [VDL_DATA_W+RXP_BEATS_W+RXP_CHUNK_COUNT_W:0] beat;
  output wire beat_first;
  output wire beat_last;
  output wire [RXP_BEATS_W-1:0] beat_index;
  output wire [VDL_DATA_W-8*VDL_THDR_OFS-1:0] prev_tail;
  output wire alloc_request;
  input wire [RXP_CHUNK_W-1:0] chain_head;
  input wire [RXP_CHUNK_W-1:0] chain_tail;
  input wire [RXP_CHUNK_COUNT_W-1:0] chain_count;
  input wire chain_fail;
  output wire frame_valid;
  output wire [RXP_INFO_W-1:0] frame_info;
  output wire crc_valid;
  output wire [31:0] crc_value;

  wire beat_valid;
  wire [RXP_BEATS_W-1:0] parse_bytes;
  wire [VDL_DATA_W-1:0] parse_data;
  wire [RXP_CHUNK_COUNT_W-1:0] parse_chunks;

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
      .beat_bytes        (parse_bytes),
      .beat_data         (parse_data),
      .prev_tail         (prev_tail),
      .alloc_request     (alloc_request),
      .alloc_chunks      (parse_chunks),
      .chain_head        (chain_head),
      .chain_tail        (chain_tail),
      .chain_count       (chain_count),
      .chain_fail        (chain_fail),
      .frame_valid       (frame_valid),
      .frame_info        (frame_info),
      .crc_valid         (crc_valid),
      .crc_value         (crc_value)
  );

  // The valid leaves in the same port as what it qualifies, so that the proof does not cut it
  assign beat = beat_valid ? {1'b1, parse_data, parse_bytes, parse_chunks} :
      {(VDL_DATA_W + RXP_BEATS_W + RXP_CHUNK_COUNT_W + 1) {1'b0}};

endmodule
