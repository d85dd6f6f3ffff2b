// Receive WQE lookup for SEND packets, with a small cache of fetched WQEs.
// SEND packets are served in arrival order. A packet whose WQE is not cached fetches it and
// waits, while WRITE packets keep passing through the rest of vdl_rxo. Entries are keyed by QP
// and the full 16-bit RQ index, so a reused ring slot never hits an old WQE.
module vdl_rxo_rwqe (
    clk,
    rst_n,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    req_valid,
    req_slot,
    req_qpn,
    req_msn,
    req_addr,
    req_pd,
    req_offset,
    req_pay_len,
    req_ready,
    send_valid,
    send_slot,
    send_ok,
    send_key,
    send_pd,
    send_va,
    send_len,
    send_ready,
    rwqe_valid,
    rwqe_addr,
    rwqe_len,
    rwqe_qpn,
    rwqe_tag,
    rwqe_ready,
    rwqe_rd_valid,
    rwqe_rd_data,
    rwqe_rd_err,
    rwqe_rd_ready,
    fetching,
    fetch_qpn,
    fetch_err
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  `include "vdl_rxo_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQ_W = RXO_SLOT_W + VDL_QPN_W + VDL_WQE_IDX_W + VDL_ADDR_W + VDL_PD_W +
      VDL_LEN_W + VDL_DMA_LEN_W;
  localparam NUM_ENTRY = 8;
  localparam ENTRY_W = 3;
  localparam WQE_W = VDL_ADDR_W + VDL_LEN_W + VDL_KEY_W;

  // States
  localparam ST_W = 3;
  localparam ST_LOOK = 3'd0;
  localparam ST_FETCH = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_CALC = 3'd3;
  localparam ST_SEND = 3'd4;

  input wire clk;
  input wire rst_n;

  // QP reset drops its cached WQEs
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;

  // SEND packets
  input wire req_valid;
  input wire [RXO_SLOT_W-1:0] req_slot;
  input wire [VDL_QPN_W-1:0] req_qpn;
  input wire [VDL_WQE_IDX_W-1:0] req_msn;
  input wire [VDL_ADDR_W-1:0] req_addr;
  input wire [VDL_PD_W-1:0] req_pd;
  input wire [VDL_LEN_W-1:0] req_offset;
  input wire [VDL_DMA_LEN_W-1:0] req_pay_len;
  output wire req_ready;

  // Resolved buffers
  output wire send_valid;
  output wire [RXO_SLOT_W-1:0] send_slot;
  output reg send_ok;
  output wire [VDL_KEY_W-1:0] send_key;
  output wire [VDL_PD_W-1:0] send_pd;
  output reg [VDL_ADDR_W-1:0] send_va;
  output wire [VDL_DMA_LEN_W-1:0] send_len;
  input wire send_ready;

  // Receive WQE reads
  output wire rwqe_valid;
  output wire [VDL_ADDR_W-1:0] rwqe_addr;
  output wire [VDL_DMA_LEN_W-1:0] rwqe_len;
  output wire [VDL_QPN_W-1:0] rwqe_qpn;
  output wire [VDL_TAG_W-1:0] rwqe_tag;
  input wire rwqe_ready;
  input wire rwqe_rd_valid;
  input wire [VDL_DATA_W-1:0] rwqe_rd_data;
  input wire rwqe_rd_err;
  output wire rwqe_rd_ready;

  // Fetch in flight, and the error flag of the QP at the head
  output wire fetching;
  output wire [VDL_QPN_W-1:0] fetch_qpn;
  input wire fetch_err;

  reg [ST_W-1:0] state;
  reg [NUM_ENTRY-1:0] entry_valid;
  reg [VDL_QPN_W-1:0] entry_qpn[0:NUM_ENTRY-1];
  reg [VDL_WQE_IDX_W-1:0] entry_msn[0:NUM_ENTRY-1];
  reg [WQE_W-1:0] entry_wqe[0:NUM_ENTRY-1];
  reg [ENTRY_W-1:0] rotate;
  reg [WQE_W-1:0] wqe;
  reg wqe_err;

  wire head_valid;
  wire [REQ_W-1:0] head;
  wire [RXO_SLOT_W-1:0] head_slot;
  wire [VDL_QPN_W-1:0] head_qpn;
  wire [VDL_WQE_IDX_W-1:0] head_msn;
  wire [VDL_ADDR_W-1:0] head_addr;
  wire [VDL_PD_W-1:0] head_pd;
  wire [VDL_LEN_W-1:0] head_offset;
  wire [VDL_DMA_LEN_W-1:0] head_pay_len;
  wire [NUM_ENTRY-1:0] match;
  wire [NUM_ENTRY-1:0] qp_match;
  wire hit;
  wire [ENTRY_W-1:0] hit_index;
  // A receive WQE has 16 bytes of fields in its 32 bytes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VDL_DATA_W/2-1:0] half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WQE_W-1:0] fetched;
  wire [VDL_LEN_W:0] end_offset;
  wire [2:0] count;

  vdl_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  ({req_pay_len, req_offset, req_pd, req_addr, req_msn, req_qpn, req_slot}),
      .out_valid(head_valid),
      .out_ready(send_valid && send_ready),
      .out_data (head),
      .count    (count)
  );

  assign {head_pay_len, head_offset, head_pd, head_addr, head_msn, head_qpn, head_slot} = head;

  // Cache compare
  genvar entry;
  generate
    for (entry = 0; entry < NUM_ENTRY; entry = entry + 1) begin : g_entry
      assign match[entry] = entry_valid[entry] && entry_qpn[entry] == head_qpn &&
          entry_msn[entry] == head_msn;
      assign qp_match[entry] = entry_valid[entry] && entry_qpn[entry] == host_qp_wr_qpn;
    end
  endgenerate

  vdl_pri_enc #(
      .N(NUM_ENTRY),
      .IDX_W(ENTRY_W)
  ) u_hit (
      .vec  (match),
      .found(hit),
      .index(hit_index)
  );

  // A 32-byte WQE is one half of the beat, chosen by address bit 5.
  assign half = head_addr[5] ? rwqe_rd_data[VDL_DATA_W-1:VDL_DATA_W/2] :
      rwqe_rd_data[VDL_DATA_W/2-1:0];
  assign fetched = {
    half[VDL_RWQE_LKEY*8+:VDL_KEY_W],
    half[VDL_RWQE_LENGTH*8+:VDL_LEN_W],
    half[VDL_RWQE_ADDR*8+:VDL_ADDR_W]
  };

  assign end_offset = {1'b0, head_offset} + {{(VDL_LEN_W - VDL_DMA_LEN_W + 1) {1'b0}}, head_pay_len};

  // Lookup sequence
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_LOOK;
      entry_valid <= {NUM_ENTRY{1'b0}};
      rotate <= {ENTRY_W{1'b0}};
      wqe <= {WQE_W{1'b0}};
      wqe_err <= 1'b0;
      send_ok <= 1'b0;
      send_va <= {VDL_ADDR_W{1'b0}};
    end else begin
      if (host_qp_wr_valid) entry_valid <= entry_valid & ~qp_match;
      case (state)
        ST_LOOK: begin
          // A QP in error fetches nothing more, so no read of it is left once it is flushed.
          if (head_valid) begin
            wqe_err <= !hit && fetch_err;
            wqe <= entry_wqe[hit_index];
            state <= hit || fetch_err ? ST_CALC : ST_FETCH;
          end
        end
        ST_FETCH: if (rwqe_ready) state <= ST_WAIT;
        ST_WAIT: begin
          if (rwqe_rd_valid) begin
            wqe <= fetched;
            wqe_err <= rwqe_rd_err;
            if (!rwqe_rd_err) begin
              entry_valid[rotate] <= 1'b1;
              rotate <= rotate + 1'b1;
            end
            state <= ST_CALC;
          end
        end
        ST_CALC: begin
          send_va <= wqe[VDL_ADDR_W-1:0] + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, head_offset};
          send_ok <= !wqe_err && end_offset <= {1'b0, wqe[VDL_ADDR_W+:VDL_LEN_W]};
          state   <= ST_SEND;
        end
        default:  if (send_ready) state <= ST_LOOK;
      endcase
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_ENTRY; index = index + 1) begin
      if (state == ST_WAIT && rwqe_rd_valid && !rwqe_rd_err && {29'd0, rotate} == index) begin
        entry_qpn[index] <= head_qpn;
        entry_msn[index] <= head_msn;
        entry_wqe[index] <= fetched;
      end
    end
  end

  assign send_valid = state == ST_SEND;
  assign send_slot = head_slot;
  assign send_key = wqe[VDL_ADDR_W+VDL_LEN_W+:VDL_KEY_W];
  assign send_pd = head_pd;
  assign send_len = head_pay_len;

  assign rwqe_valid = state == ST_FETCH;
  assign rwqe_addr = head_addr;
  assign rwqe_len = 13'd32;
  assign rwqe_qpn = head_qpn;
  assign rwqe_tag = {VDL_TAG_W{1'b0}};
  assign rwqe_rd_ready = 1'b1;

  assign fetching = state == ST_FETCH || state == ST_WAIT;
  assign fetch_qpn = head_qpn;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_count;
  assign unused_count = |count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
