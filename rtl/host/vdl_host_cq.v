// Completion queues. CQEs from vdl_sq and vdl_rxo wait at the input until their fence write is
// complete, then enter one in-order pipeline: the CQ's ring setup and the QP's WQE ring size are
// read, the ring is checked for room, the address is formed and the 32-byte CQE is written
// through vdl_dma. CQ_PI moves on when that write is complete, and the same event drives the
// interrupt moderation. While a QP is being reset, its receive CQEs are taken and dropped, and
// the command is told once every other CQE of the QP in the path has been written.
module vdl_host_cq (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_addr,
    rd_data,
    tick,
    cfg_valid,
    cfg_cq,
    cfg_base,
    cfg_log,
    cfg_mod_count,
    cfg_mod_time,
    cfg_irq_enable,
    cfg_done,
    qp_wr_valid,
    qp_wr_qpn,
    qp_wr_mask,
    qp_wr_state,
    qp_sq_log,
    qp_rq_log,
    sq_valid,
    sq_cq,
    sq_qpn,
    sq_opcode,
    sq_status,
    sq_wqe_index,
    sq_byte_len,
    sq_imm,
    sq_fence,
    sq_ready,
    rxo_valid,
    rxo_cq,
    rxo_qpn,
    rxo_opcode,
    rxo_status,
    rxo_wqe_index,
    rxo_byte_len,
    rxo_imm,
    rxo_fence,
    rxo_ready,
    err_valid,
    err_qpn,
    err_cause,
    err_ready,
    cw_valid,
    cw_addr,
    cw_len,
    cw_qpn,
    cw_ready,
    cw_seq,
    cw_data_valid,
    cw_data,
    cw_data_last,
    cw_data_ready,
    done_seq,
    overflow,
    irq_cq,
    hold_valid,
    hold_qpn,
    hold_clear
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Register access
  input wire wr_en;
  input wire [VDL_AXIL_ADDR_W-1:0] wr_addr;
  input wire [VDL_AXIL_DATA_W-1:0] wr_data;
  input wire [VDL_AXIL_ADDR_W-1:0] rd_addr;
  output reg [VDL_AXIL_DATA_W-1:0] rd_data;
  input wire tick;

  // CQ setup
  input wire cfg_valid;
  input wire [VDL_CQ_W-1:0] cfg_cq;
  // Rings are 32-byte aligned, so the low address bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_ADDR_W-1:0] cfg_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_RING_LOG_W-1:0] cfg_log;
  input wire [VDL_TICK_W-1:0] cfg_mod_count;
  input wire [VDL_TICK_W-1:0] cfg_mod_time;
  input wire cfg_irq_enable;
  output reg cfg_done;

  // QP ring sizes
  input wire qp_wr_valid;
  input wire [VDL_QPN_W-1:0] qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] qp_wr_mask;
  input wire [VDL_QPS_W-1:0] qp_wr_state;
  input wire [VDL_RING_LOG_W-1:0] qp_sq_log;
  input wire [VDL_RING_LOG_W-1:0] qp_rq_log;

  // Completions from sq
  input wire sq_valid;
  input wire [VDL_CQ_W-1:0] sq_cq;
  input wire [VDL_QPN_W-1:0] sq_qpn;
  input wire [VDL_COP_W-1:0] sq_opcode;
  input wire [VDL_ST_W-1:0] sq_status;
  input wire [VDL_WQE_IDX_W-1:0] sq_wqe_index;
  input wire [VDL_LEN_W-1:0] sq_byte_len;
  input wire [VDL_IMM_W-1:0] sq_imm;
  input wire [VDL_WSEQ_W-1:0] sq_fence;
  output wire sq_ready;

  // Completions from rxo
  input wire rxo_valid;
  input wire [VDL_CQ_W-1:0] rxo_cq;
  input wire [VDL_QPN_W-1:0] rxo_qpn;
  input wire [VDL_COP_W-1:0] rxo_opcode;
  input wire [VDL_ST_W-1:0] rxo_status;
  input wire [VDL_WQE_IDX_W-1:0] rxo_wqe_index;
  input wire [VDL_LEN_W-1:0] rxo_byte_len;
  input wire [VDL_IMM_W-1:0] rxo_imm;
  input wire [VDL_WSEQ_W-1:0] rxo_fence;
  output wire rxo_ready;

  // Error requests
  output wire err_valid;
  output wire [VDL_QPN_W-1:0] err_qpn;
  output wire [VDL_ST_W-1:0] err_cause;
  input wire err_ready;

  // CQE writes
  output wire cw_valid;
  output wire [VDL_ADDR_W-1:0] cw_addr;
  output wire [VDL_DMA_LEN_W-1:0] cw_len;
  output wire [VDL_QPN_W-1:0] cw_qpn;
  input wire cw_ready;
  input wire [VDL_WSEQ_W-1:0] cw_seq;
  output wire cw_data_valid;
  output wire [VDL_DATA_W-1:0] cw_data;
  output wire cw_data_last;
  input wire cw_data_ready;
  input wire [VDL_WSEQ_W-1:0] done_seq;

  // Events
  output reg overflow;
  output wire [VDL_NUM_CQ-1:0] irq_cq;

  // QP reset
  input wire hold_valid;
  input wire [VDL_QPN_W-1:0] hold_qpn;
  output reg hold_clear;

  localparam IDX_W = VDL_WQE_IDX_W;
  localparam MOD_W = VDL_TICK_W;
  localparam SLOT_W = (1 << VDL_RING_LOG_W) - 1;
  localparam LINE_W = $clog2(VDL_CQE_BYTES);
  localparam BASE_W = VDL_ADDR_W - LINE_W;
  localparam CFG_W = MOD_W + MOD_W + VDL_RING_LOG_W + BASE_W;
  localparam CQE_W = VDL_CQ_W + VDL_QPN_W + VDL_COP_W + VDL_ST_W + IDX_W + VDL_LEN_W + VDL_IMM_W;
  localparam BODY_W = CQE_W - VDL_CQ_W + 1;
  localparam FLIGHT_W = VDL_CQ_W + VDL_WSEQ_W + MOD_W + MOD_W;
  localparam FLIGHT_DEPTH = 16;
  localparam FLIGHT_ADDR_W = $clog2(FLIGHT_DEPTH);
  localparam DATA_DEPTH = 4;
  localparam DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam [VDL_DMA_LEN_W-1:0] CQE_LEN = VDL_CQE_BYTES;
  localparam [VDL_AXIL_ADDR_W-1:0] CQ_END = VDL_REG_CQ_BASE + VDL_NUM_CQ * VDL_REG_CQ_STRIDE;
  localparam CQ_INDEX_LSB = $clog2(VDL_REG_CQ_STRIDE);

  reg alive;

  // Fence check, a write numbered s is complete once (done - s - 1) mod 2^16 < 2^15
  function automatic write_complete;
    input [VDL_WSEQ_W-1:0] done;
    input [VDL_WSEQ_W-1:0] seq;
    reg [VDL_WSEQ_W-1:0] distance;
    begin
      distance = done - seq - 1'b1;
      write_complete = !distance[VDL_WSEQ_W-1];
    end
  endfunction

  // Source selection
  wire [1:0] eligible;
  wire [1:0] grant;
  wire grant_index;
  wire intake_open;
  wire take;
  wire [CQE_W-1:0] sq_cqe = {
    sq_cq, sq_qpn, sq_opcode, sq_status, sq_wqe_index, sq_byte_len, sq_imm
  };
  wire [CQE_W-1:0] rxo_cqe = {
    rxo_cq, rxo_qpn, rxo_opcode, rxo_status, rxo_wqe_index, rxo_byte_len, rxo_imm
  };
  wire [CQE_W-1:0] take_cqe = grant_index ? rxo_cqe : sq_cqe;
  wire [VDL_CQ_W-1:0] take_cq = take_cqe[CQE_W-1-:VDL_CQ_W];

  assign eligible[0] = sq_valid && write_complete(done_seq, sq_fence);
  assign eligible[1] = rxo_valid && write_complete(done_seq, rxo_fence);
  assign take = intake_open && |eligible;
  assign sq_ready = intake_open && grant[0];
  assign rxo_ready = intake_open && grant[1];

  vdl_rr_arb #(
      .N(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // Ring setup
  wire cfg_apply;
  wire [CFG_W-1:0] cfg_word = {cfg_mod_time, cfg_mod_count, cfg_log, cfg_base[VDL_ADDR_W-1:LINE_W]};
  wire [CFG_W-1:0] ring_s1;

  vdl_ram_1r1w #(
      .WIDTH (CFG_W),
      .DEPTH (VDL_NUM_CQ),
      .ADDR_W(VDL_CQ_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (cfg_apply),
      .wr_addr(cfg_cq),
      .wr_data(cfg_word),
      .rd_en  (take),
      .rd_addr(take_cq),
      .rd_data(ring_s1)
  );

  // WQE ring sizes
  // Both tables are read for every CQE at the head of each source, so the read address does not
  // wait for the grant. Stage 1 then keeps the size of the ring its CQE came from.
  wire [VDL_RING_LOG_W-1:0] sq_log_s1;
  wire [VDL_RING_LOG_W-1:0] rq_log_s1;

  vdl_ram_1r1w #(
      .WIDTH (VDL_RING_LOG_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_sq_log (
      .clk    (clk),
      .wr_en  (qp_wr_valid && qp_wr_mask[VDL_MQ_SQ]),
      .wr_addr(qp_wr_qpn),
      .wr_data(qp_sq_log),
      .rd_en  (take),
      .rd_addr(sq_qpn),
      .rd_data(sq_log_s1)
  );

  vdl_ram_1r1w #(
      .WIDTH (VDL_RING_LOG_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_rq_log (
      .clk    (clk),
      .wr_en  (qp_wr_valid && qp_wr_mask[VDL_MQ_RQ]),
      .wr_addr(qp_wr_qpn),
      .wr_data(qp_rq_log),
      .rd_en  (take),
      .rd_addr(rxo_qpn),
      .rd_data(rq_log_s1)
  );

  // Per-CQ state
  wire [IDX_W-1:0] pi_all[0:VDL_NUM_CQ-1];
  wire [IDX_W-1:0] alloc_all[0:VDL_NUM_CQ-1];
  wire [IDX_W-1:0] ci_all[0:VDL_NUM_CQ-1];
  wire [VDL_NUM_CQ-1:0] overflow_all;
  wire [VDL_NUM_CQ-1:0] configured_all;

  // Stage 1, room check
  reg s1_valid;
  reg s1_receive;
  reg [CQE_W-1:0] s1_cqe;
  wire [VDL_CQ_W-1:0] s1_cq = s1_cqe[CQE_W-1-:VDL_CQ_W];
  wire [VDL_QPN_W-1:0] s1_qpn = s1_cqe[CQE_W-VDL_CQ_W-1-:VDL_QPN_W];
  wire [BASE_W-1:0] s1_base = ring_s1[BASE_W-1:0];
  wire [VDL_RING_LOG_W-1:0] s1_log = ring_s1[BASE_W+:VDL_RING_LOG_W];
  wire [MOD_W+MOD_W-1:0] s1_mod = ring_s1[CFG_W-1-:MOD_W+MOD_W];
  wire ci_write = wr_en && wr_addr >= VDL_REG_CQ_BASE && wr_addr < CQ_END &&
      wr_addr[CQ_INDEX_LSB-1:0] == VDL_CQ_CI;
  wire [VDL_CQ_W-1:0] wr_cq = wr_addr[CQ_INDEX_LSB+:VDL_CQ_W];
  wire [IDX_W-1:0] s1_alloc = alloc_all[s1_cq];
  wire [IDX_W-1:0] s1_ci = ci_write && wr_cq == s1_cq ? wr_data[IDX_W-1:0] : ci_all[s1_cq];
  wire [IDX_W-1:0] s1_used = s1_alloc - s1_ci;
  wire [IDX_W:0] s1_size = {{IDX_W{1'b0}}, 1'b1} << s1_log;
  wire [SLOT_W-1:0] s1_mask = s1_size[SLOT_W-1:0] - 1'b1;
  reg s1_gone;
  reg rxo_drop;
  wire s1_skip = !configured_all[s1_cq] || s1_log == {VDL_RING_LOG_W{1'b0}};
  wire s1_full = {1'b0, s1_used} >= s1_size;
  wire [VDL_RING_LOG_W-1:0] s1_wqe_log = s1_receive ? rq_log_s1 : sq_log_s1;
  wire [IDX_W-1:0] s1_wqe_mask = ~({IDX_W{1'b1}} << s1_wqe_log);
  wire [IDX_W-1:0] s1_wqe_index = s1_cqe[VDL_IMM_W+VDL_LEN_W+:IDX_W] & s1_wqe_mask;
  wire err_in_ready;
  wire s1_advance;
  wire s1_write;
  wire s1_drop;

  // Stage 2, address
  reg s2_valid;
  reg [BODY_W-1:0] s2_body;
  reg [VDL_CQ_W-1:0] s2_cq;
  reg [BASE_W-1:0] s2_base;
  reg [SLOT_W-1:0] s2_slot;
  reg [MOD_W+MOD_W-1:0] s2_mod;
  wire s2_advance;

  // Stage 3, write request
  reg s3_valid;
  reg [BODY_W-1:0] s3_body;
  reg [VDL_CQ_W-1:0] s3_cq;
  reg [BASE_W-1:0] s3_line;
  reg [MOD_W+MOD_W-1:0] s3_mod;
  wire s3_advance;
  wire data_in_ready;
  wire flight_in_ready;

  // Writes in flight
  wire flight_valid;
  wire [FLIGHT_W-1:0] flight_head;
  wire [FLIGHT_ADDR_W:0] flight_count;
  wire [VDL_CQ_W-1:0] land_cq = flight_head[FLIGHT_W-1-:VDL_CQ_W];
  wire [VDL_WSEQ_W-1:0] land_seq = flight_head[MOD_W+MOD_W+:VDL_WSEQ_W];
  wire [MOD_W-1:0] land_mod_count = flight_head[0+:MOD_W];
  wire [MOD_W-1:0] land_mod_time = flight_head[MOD_W+:MOD_W];
  wire land = flight_valid && write_complete(done_seq, land_seq);
  wire pipe_empty = !s1_valid && !s2_valid && !s3_valid && flight_count == {(FLIGHT_ADDR_W + 1) {1'b0}};

  // A CQ is set up only with the pipeline drained, so no CQE in flight sees a half-changed ring.
  assign cfg_apply = cfg_valid && !cfg_done && pipe_empty;
  assign intake_open = alive && !cfg_valid && (!s1_valid || s1_advance);

  // A dropped CQE moves on like one that is written, which keeps it off the path to the port
  // readies, and neither takes a slot nor counts as an overflow.
  assign s1_drop = s1_valid && !s1_skip && s1_full && !s1_gone;
  assign s1_write = s1_valid && !s1_skip && !s1_full && !s1_gone;
  assign s1_advance = s1_valid && (s1_skip || (s1_full ? err_in_ready : !s2_valid || s2_advance));
  // Stage 3 is refilled only once empty, which keeps the DMA ready off the path to the sources.
  assign s2_advance = s2_valid && !s3_valid;
  assign s3_advance = cw_valid && cw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      cfg_done <= 1'b0;
      overflow <= 1'b0;
    end else begin
      alive <= 1'b1;
      cfg_done <= cfg_apply;
      overflow <= s1_advance && s1_drop;
    end
  end

  // Pipeline valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (take) s1_valid <= 1'b1;
      else if (s1_advance) s1_valid <= 1'b0;

      if (s1_advance && s1_write) s2_valid <= 1'b1;
      else if (s2_advance) s2_valid <= 1'b0;

      if (s2_advance) s3_valid <= 1'b1;
      else if (s3_advance) s3_valid <= 1'b0;
    end
  end

  // Pipeline data
  // The CQE body keeps everything but the CQ number, with the phase bit on top.
  always @(posedge clk) begin
    if (take) begin
      s1_cqe <= take_cqe;
      s1_receive <= grant_index;
      s1_gone <= grant_index && rxo_drop;
    end

    if (s1_advance && s1_write) begin
      s2_body <= {
        ~s1_alloc[s1_log],
        s1_cqe[CQE_W-VDL_CQ_W-1:VDL_IMM_W+VDL_LEN_W+IDX_W],
        s1_wqe_index,
        s1_cqe[VDL_IMM_W+VDL_LEN_W-1:0]
      };
      s2_cq <= s1_cq;
      s2_base <= s1_base;
      s2_slot <= s1_alloc[SLOT_W-1:0] & s1_mask;
      s2_mod <= s1_mod;
    end

    if (s2_advance) begin
      s3_body <= s2_body;
      s3_cq   <= s2_cq;
      s3_line <= s2_base + {{(BASE_W - SLOT_W) {1'b0}}, s2_slot};
      s3_mod  <= s2_mod;
    end
  end

  // Write request
  assign cw_valid = s3_valid && data_in_ready && flight_in_ready;
  assign cw_addr  = {s3_line, {LINE_W{1'b0}}};
  assign cw_len   = CQE_LEN;
  assign cw_qpn   = s3_body[BODY_W-2-:VDL_QPN_W];

  // CQE data
  wire [BODY_W-1:0] data_body;
  wire [VDL_COP_W-1:0] data_opcode;
  wire [VDL_ST_W-1:0] data_status;
  wire [IDX_W-1:0] data_index;
  wire [VDL_QPN_W-1:0] data_qpn;
  wire [VDL_LEN_W-1:0] data_len;
  wire [VDL_IMM_W-1:0] data_imm;
  wire data_phase;
  // The FIFO readies are enough, so the occupancy counts are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_ADDR_W:0] data_count;
  wire [2:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {data_phase, data_qpn, data_opcode, data_status, data_index, data_len, data_imm} = data_body;

  vdl_fifo #(
      .WIDTH (BODY_W),
      .DEPTH (DATA_DEPTH),
      .ADDR_W(DATA_ADDR_W)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_advance),
      .in_ready (data_in_ready),
      .in_data  (s3_body),
      .out_valid(cw_data_valid),
      .out_ready(cw_data_ready),
      .out_data (data_body),
      .count    (data_count)
  );

  assign cw_data_last = 1'b1;
  assign cw_data[VDL_CQE_OPCODE*8+:8] = {{(8 - VDL_COP_W) {1'b0}}, data_opcode};
  assign cw_data[VDL_CQE_STATUS*8+:8] = {{(8 - VDL_ST_W) {1'b0}}, data_status};
  assign cw_data[VDL_CQE_WQE_INDEX*8+:IDX_W] = data_index;
  assign cw_data[VDL_CQE_QPN*8+:32] = {{(32 - VDL_QPN_W) {1'b0}}, data_qpn};
  assign cw_data[VDL_CQE_BYTE_LEN*8+:VDL_LEN_W] = data_len;
  assign cw_data[VDL_CQE_IMM*8+:VDL_IMM_W] = data_imm;
  assign cw_data[VDL_CQE_PHASE*8-1:(VDL_CQE_IMM+4)*8] = {((VDL_CQE_PHASE - VDL_CQE_IMM - 4) * 8) {1'b0}};
  assign cw_data[VDL_CQE_PHASE*8+:8] = {7'd0, data_phase};
  assign cw_data[VDL_DATA_W-1:VDL_CQE_BYTES*8] = {(VDL_DATA_W - VDL_CQE_BYTES * 8) {1'b0}};

  // Writes in flight, completed in issue order
  vdl_fifo #(
      .WIDTH (FLIGHT_W),
      .DEPTH (FLIGHT_DEPTH),
      .ADDR_W(FLIGHT_ADDR_W)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_advance),
      .in_ready (flight_in_ready),
      .in_data  ({s3_cq, cw_seq, s3_mod}),
      .out_valid(flight_valid),
      .out_ready(land),
      .out_data (flight_head),
      .count    (flight_count)
  );

  // Reset hold
  // A receive CQE of the QP that waits at the port when the reset is taken, or arrives while it
  // is held, belongs to the old connection. It still waits for its fence, so the port handshake
  // is unchanged, and is then taken and dropped. The flag is set from the port, and a CQE taken
  // in its first cycle is simply written before the command completes. Send CQEs of the QP are
  // written, and the hold ends once none is left before the write request and the newest write
  // of the QP has completed.
  reg hold_seen;
  reg hold_fence_wait;
  reg [VDL_WSEQ_W-1:0] hold_fence;
  reg [VDL_WSEQ_W-1:0] newest_seq;
  wire [VDL_QPN_W-1:0] s2_qpn = s2_body[BODY_W-2-:VDL_QPN_W];
  wire [VDL_QPN_W-1:0] take_qpn = take_cqe[CQE_W-VDL_CQ_W-1-:VDL_QPN_W];
  wire hold_left = (s1_valid && !s1_gone && s1_qpn == hold_qpn) ||
      (s2_valid && s2_qpn == hold_qpn) || (s3_valid && cw_qpn == hold_qpn) ||
      (take && take_qpn == hold_qpn) || (sq_valid && sq_qpn == hold_qpn);
  wire hold_written = !hold_fence_wait || write_complete(done_seq, hold_fence);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxo_drop <= 1'b0;
      hold_seen <= 1'b0;
      hold_fence_wait <= 1'b0;
      hold_fence <= {VDL_WSEQ_W{1'b0}};
      newest_seq <= {VDL_WSEQ_W{1'b0}};
      hold_clear <= 1'b0;
    end else begin
      rxo_drop <= !(rxo_valid && rxo_ready) &&
          (rxo_drop || (hold_valid && rxo_valid && rxo_qpn == hold_qpn));
      hold_seen <= hold_valid;
      if (s3_advance) newest_seq <= cw_seq;

      // Writes already requested when the hold starts are covered by the newest one.
      if (hold_valid && !hold_seen) begin
        hold_fence_wait <= flight_count != {(FLIGHT_ADDR_W + 1) {1'b0}} || s3_advance;
        hold_fence <= s3_advance ? cw_seq : newest_seq;
      end else if (s3_advance && cw_qpn == hold_qpn) begin
        hold_fence_wait <= 1'b1;
        hold_fence <= cw_seq;
      end

      hold_clear <= hold_valid && hold_seen && !hold_left && hold_written;
    end
  end

  // Overflow requests to the context
  // An overflow still queued when its QP is reset belongs to the old connection and is dropped
  // here, so it cannot reach a QP that software has set up again in the meantime.
  wire qp_reset = qp_wr_valid && qp_wr_mask[VDL_MQ_STATE] && qp_wr_state == VDL_QPS_RESET;
  wire err_head_valid;
  wire err_head_stale;

  vdl_fifo_mark #(
      .WIDTH (VDL_ST_W),
      .QPN_W (VDL_QPN_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (s1_advance && s1_drop),
      .in_ready  (err_in_ready),
      .in_data   (VDL_ST_CQ_OVERFLOW),
      .in_qpn    (s1_qpn),
      .in_stale  (1'b0),
      .out_valid (err_head_valid),
      .out_ready (err_ready || err_head_stale),
      .out_data  (err_cause),
      .out_qpn   (err_qpn),
      .out_stale (err_head_stale),
      .count     (err_count),
      .mark_valid(qp_reset),
      .mark_qpn  (qp_wr_qpn)
  );

  assign err_valid = err_head_valid && !err_head_stale;

  // Per-CQ indices and moderation
  genvar cq;
  generate
    for (cq = 0; cq < VDL_NUM_CQ; cq = cq + 1) begin : g_cq
      localparam [VDL_CQ_W-1:0] CQ = cq;

      reg [IDX_W-1:0] pi;
      reg [IDX_W-1:0] alloc;
      reg [IDX_W-1:0] ci;
      reg overflowed;
      reg configured;
      reg irq_enable;
      reg armed;
      reg fired;
      reg pending;
      reg [MOD_W-1:0] count;
      reg [MOD_W-1:0] time_left;
      reg irq;

      wire setup = cfg_apply && cfg_cq == CQ;
      wire landed = land && land_cq == CQ;
      wire rearm = ci_write && wr_cq == CQ && wr_data[VDL_CQ_ARM_BIT];

      // Moderation next state, a re-arm in the cycle of a landing CQE counts that CQE
      reg armed_next;
      reg pending_next;
      reg [MOD_W-1:0] count_next;
      reg [MOD_W-1:0] time_next;
      reg fire;

      always @(*) begin
        armed_next = armed || rearm;
        pending_next = pending && !rearm;
        count_next = rearm ? {MOD_W{1'b0}} : count;
        time_next = rearm ? {MOD_W{1'b0}} : time_left;
        if (landed) begin
          if (count_next != {MOD_W{1'b1}}) count_next = count_next + 1'b1;
          if (!pending_next) time_next = land_mod_time;
          pending_next = 1'b1;
        end else if (tick && pending_next && time_next != {MOD_W{1'b0}}) begin
          time_next = time_next - 1'b1;
        end
        fire = armed_next && pending_next &&
            (time_next == {MOD_W{1'b0}} || (landed && count_next >= land_mod_count));
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pi <= {IDX_W{1'b0}};
          alloc <= {IDX_W{1'b0}};
          ci <= {IDX_W{1'b0}};
          overflowed <= 1'b0;
          configured <= 1'b0;
          irq_enable <= 1'b0;
          armed <= 1'b0;
          fired <= 1'b0;
          pending <= 1'b0;
          count <= {MOD_W{1'b0}};
          time_left <= {MOD_W{1'b0}};
          irq <= 1'b0;
        end else if (setup) begin
          pi <= {IDX_W{1'b0}};
          alloc <= {IDX_W{1'b0}};
          ci <= {IDX_W{1'b0}};
          overflowed <= 1'b0;
          configured <= 1'b1;
          irq_enable <= cfg_irq_enable;
          armed <= 1'b1;
          fired <= 1'b0;
          pending <= 1'b0;
          count <= {MOD_W{1'b0}};
          time_left <= {MOD_W{1'b0}};
          irq <= 1'b0;
        end else begin
          if (landed) pi <= pi + 1'b1;
          if (s1_advance && s1_write && s1_cq == CQ) alloc <= alloc + 1'b1;
          if (ci_write && wr_cq == CQ) ci <= wr_data[IDX_W-1:0];
          if (s1_advance && s1_drop && s1_cq == CQ) overflowed <= 1'b1;

          armed <= armed_next && !fire;
          pending <= pending_next;
          count <= count_next;
          time_left <= time_next;
          if (rearm) fired <= 1'b0;
          if (fire) fired <= 1'b1;
          irq <= irq_enable && (fire || (fired && !rearm));
        end
      end

      assign pi_all[cq] = pi;
      assign alloc_all[cq] = alloc;
      assign ci_all[cq] = ci;
      assign overflow_all[cq] = overflowed;
      assign configured_all[cq] = configured;
      assign irq_cq[cq] = irq;
    end
  endgenerate

  // Read mux
  wire [VDL_CQ_W-1:0] rd_cq = rd_addr[CQ_INDEX_LSB+:VDL_CQ_W];

  always @(*) begin
    rd_data = {VDL_AXIL_DATA_W{1'b0}};
    if (rd_addr >= VDL_REG_CQ_BASE && rd_addr < CQ_END) begin
      if (rd_addr[CQ_INDEX_LSB-1:0] == VDL_CQ_CI) begin
        rd_data[IDX_W-1:0] = ci_all[rd_cq];
      end else begin
        rd_data[IDX_W-1:0] = pi_all[rd_cq];
        rd_data[VDL_CQ_OVERFLOW_BIT] = overflow_all[rd_cq];
      end
    end
  end

endmodule
