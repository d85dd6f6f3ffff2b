// Observation unit: event counters per class and per selected QP, and the JTAG TAP that
// shifts out queue pair snapshots. Each event source has its own counter bank, so every source
// can send an event on every cycle, and a host read adds the six banks' values.
module vdl_obs #(
    parameter [31:0] IDCODE = 32'h0564C001
) (
    clk,
    rst_n,
    tdo_en,
    tdo,
    tdi,
    tms,
    trst_n,
    tck,
    ctx_init_done,
    host_cfg_cnt_qp_sel,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    obs_ctx_snap_valid,
    obs_ctx_snap_qpn,
    ctx_obs_snap_ready,
    ctx_obs_snap_done,
    ctx_obs_snap_data,
    ctx_upd_valid,
    ctx_upd_qpn,
    ctx_upd_state,
    ctx_upd_class,
    ctx_upd_window_open,
    ctx_upd_retx_pending,
    ctx_upd_una,
    ctx_upd_next_psn,
    ctx_upd_epsn,
    ctx_upd_to_error,
    ctx_upd_err_cause,
    txb_obs_evt_valid,
    txb_obs_evt_id,
    txb_obs_evt_qpn,
    txb_obs_evt_bytes,
    rxp_obs_evt_valid,
    rxp_obs_evt_id,
    rxp_obs_evt_qpn,
    rxp_obs_evt_bytes,
    rxo_obs_evt_valid,
    rxo_obs_evt_id,
    rxo_obs_evt_qpn,
    rxo_obs_evt_bytes,
    sq_obs_evt_valid,
    sq_obs_evt_id,
    sq_obs_evt_qpn,
    sq_obs_evt_bytes,
    tmr_obs_evt_valid,
    tmr_obs_evt_id,
    tmr_obs_evt_qpn,
    tmr_obs_evt_bytes,
    ctx_obs_evt_valid,
    ctx_obs_evt_id,
    ctx_obs_evt_qpn,
    ctx_obs_evt_bytes,
    loss_obs_mark_valid,
    loss_obs_mark_qpn,
    loss_obs_mark_cause,
    host_obs_rd_valid,
    host_obs_rd_index,
    obs_host_rd_done,
    obs_host_rd_data
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Top-level ports
  output wire tdo_en;
  output wire tdo;
  input wire tdi;
  input wire tms;
  input wire trst_n;
  input wire tck;

  // Init sweep
  input wire ctx_init_done;

  // Counter selection
  input wire [VDL_NUM_CNT_QP*VDL_QPN_W-1:0] host_cfg_cnt_qp_sel;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;

  // Snapshot
  output wire obs_ctx_snap_valid;
  output wire [VDL_QPN_W-1:0] obs_ctx_snap_qpn;
  input wire ctx_obs_snap_ready;
  input wire ctx_obs_snap_done;
  input wire [VDL_SNAP_W-1:0] ctx_obs_snap_data;

  // Context updates
  input wire ctx_upd_valid;
  input wire [VDL_QPN_W-1:0] ctx_upd_qpn;
  input wire [VDL_QPS_W-1:0] ctx_upd_state;
  input wire [VDL_CLASS_W-1:0] ctx_upd_class;
  input wire ctx_upd_window_open;
  input wire ctx_upd_retx_pending;
  input wire [VDL_PSN_W-1:0] ctx_upd_una;
  input wire [VDL_PSN_W-1:0] ctx_upd_next_psn;
  input wire [VDL_PSN_W-1:0] ctx_upd_epsn;
  input wire ctx_upd_to_error;
  input wire [VDL_ST_W-1:0] ctx_upd_err_cause;

  // Counter events
  input wire txb_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] txb_obs_evt_id;
  input wire [VDL_QPN_W-1:0] txb_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] txb_obs_evt_bytes;
  input wire rxp_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] rxp_obs_evt_id;
  input wire [VDL_QPN_W-1:0] rxp_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] rxp_obs_evt_bytes;
  input wire rxo_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] rxo_obs_evt_id;
  input wire [VDL_QPN_W-1:0] rxo_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] rxo_obs_evt_bytes;
  input wire sq_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] sq_obs_evt_id;
  input wire [VDL_QPN_W-1:0] sq_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] sq_obs_evt_bytes;
  input wire tmr_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] tmr_obs_evt_id;
  input wire [VDL_QPN_W-1:0] tmr_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] tmr_obs_evt_bytes;
  input wire ctx_obs_evt_valid;
  input wire [VDL_EVT_W-1:0] ctx_obs_evt_id;
  input wire [VDL_QPN_W-1:0] ctx_obs_evt_qpn;
  input wire [VDL_CHARGE_W-1:0] ctx_obs_evt_bytes;

  // Retransmission marks
  input wire loss_obs_mark_valid;
  input wire [VDL_QPN_W-1:0] loss_obs_mark_qpn;
  input wire [VDL_RETX_CAUSE_W-1:0] loss_obs_mark_cause;

  // Counter readout
  input wire host_obs_rd_valid;
  input wire [VDL_CNT_INDEX_W-1:0] host_obs_rd_index;
  output wire obs_host_rd_done;
  output wire [VDL_CNT_W-1:0] obs_host_rd_data;


  localparam NUM_SOURCE = 6;
  localparam CODE_W = 5;
  localparam SLOT_W = $clog2(VDL_NUM_CNT_QP);
  localparam ADDR_W = SLOT_W + CODE_W;
  localparam SWEEP_W = ADDR_W + 1;
  localparam KIND_LSB = 14;
  localparam ENTITY_LSB = 8;
  localparam [1:0] KIND_CLASS = 2'd0;
  localparam [1:0] KIND_SLOT = 2'd1;
  localparam [VDL_EVT_W-1:0] EVT_TX_BYTES = 6'd32;
  localparam [VDL_EVT_W-1:0] EVT_RX_BYTES = 6'd33;
  localparam [VDL_EVT_W-1:0] EVT_DUPLICATE = VDL_EVT_DUPLICATE;
  localparam [VDL_EVT_W-1:0] EVT_DROP_DUPLICATE = VDL_EVT_DROP_BASE + {2'b00, VDL_DROP_DUPLICATE};

  // Counter banks, cleared by a sweep after reset
  reg [SWEEP_W-1:0] sweep;
  wire clearing = !sweep[ADDR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep <= {SWEEP_W{1'b0}};
    else if (clearing) sweep <= sweep + 1'b1;
  end

  // The tables indexed by QPN are cleared in the first 1,024 cycles of the sweep.
  wire qp_clear = clearing && sweep[ADDR_W-1:VDL_QPN_W] == {(ADDR_W - VDL_QPN_W) {1'b0}};

  // Retransmission causes
  // vdl_sq raises event 2 for every retransmission it hands to vdl_txb, and it is counted under
  // the cause of the QP's last marking. An ACK or NAK result brings its cause, and an RTO
  // expiry, which is also the timeouts event, marks with RTO.
  wire rto_mark = tmr_obs_evt_valid && tmr_obs_evt_id == VDL_EVT_TIMEOUT;
  reg [VDL_NUM_QP-1:0] rto_last;
  wire [VDL_RETX_CAUSE_W-1:0] cause_stored;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rto_last <= {VDL_NUM_QP{1'b0}};
    end else begin
      if (loss_obs_mark_valid) rto_last[loss_obs_mark_qpn] <= 1'b0;
      if (rto_mark) rto_last[tmr_obs_evt_qpn] <= 1'b1;
    end
  end

  vdl_ram_1r1w #(
      .WIDTH (VDL_RETX_CAUSE_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_cause (
      .clk    (clk),
      .wr_en  (qp_clear || loss_obs_mark_valid),
      .wr_addr(qp_clear ? sweep[VDL_QPN_W-1:0] : loss_obs_mark_qpn),
      .wr_data(qp_clear ? {VDL_RETX_CAUSE_W{1'b0}} : loss_obs_mark_cause),
      .rd_en  (sq_obs_evt_valid),
      .rd_addr(sq_obs_evt_qpn),
      .rd_data(cause_stored)
  );

  // A mark in the cycle of the lookup is forwarded.
  wire mark_hit = loss_obs_mark_valid && loss_obs_mark_qpn == sq_obs_evt_qpn;
  wire rto_hit = rto_mark && tmr_obs_evt_qpn == sq_obs_evt_qpn;

  reg retx_rto;
  reg retx_forward;
  reg [VDL_RETX_CAUSE_W-1:0] retx_forward_cause;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_rto <= 1'b0;
      retx_forward <= 1'b0;
      retx_forward_cause <= {VDL_RETX_CAUSE_W{1'b0}};
    end else if (sq_obs_evt_valid) begin
      retx_rto <= rto_hit || (!mark_hit && rto_last[sq_obs_evt_qpn]);
      retx_forward <= mark_hit;
      retx_forward_cause <= loss_obs_mark_cause;
    end
  end

  // The cause reaches the bank with its event's first stage.
  wire [VDL_RETX_CAUSE_W-1:0] retx_cause = retx_rto ? VDL_RETX_RTO :
      retx_forward ? retx_forward_cause : cause_stored;
  wire [VDL_RETX_CAUSE_W-1:0] evt_cause[0:NUM_SOURCE-1];

  assign evt_cause[0] = {VDL_RETX_CAUSE_W{1'b0}};
  assign evt_cause[1] = {VDL_RETX_CAUSE_W{1'b0}};
  assign evt_cause[2] = {VDL_RETX_CAUSE_W{1'b0}};
  assign evt_cause[3] = retx_cause;
  assign evt_cause[4] = {VDL_RETX_CAUSE_W{1'b0}};
  assign evt_cause[5] = {VDL_RETX_CAUSE_W{1'b0}};

  // Host read decode
  wire [1:0] rd_kind = host_obs_rd_index[KIND_LSB+:2];
  wire [SLOT_W-1:0] rd_entity = host_obs_rd_index[ENTITY_LSB+:SLOT_W];
  wire [VDL_EVT_W-1:0] rd_event = host_obs_rd_index[VDL_EVT_W-1:0];
  wire rd_count_event = rd_event <= VDL_EVT_NAK_SENT ||
      (rd_event >= VDL_EVT_DROP_BASE && rd_event < VDL_NUM_EVT);
  wire rd_byte_event = rd_event == EVT_TX_BYTES || rd_event == EVT_RX_BYTES;
  wire rd_class_ok = rd_kind == KIND_CLASS && rd_entity < VDL_NUM_CLASS;
  wire rd_known = (rd_class_ok || rd_kind == KIND_SLOT) && (rd_count_event || rd_byte_event);
  wire [1:0] rd_ram_next = {rd_byte_event, rd_kind == KIND_SLOT};
  wire [ADDR_W-1:0] rd_addr_next = rd_byte_event ?
      {{(ADDR_W - SLOT_W - 1) {1'b0}}, rd_entity, rd_event[0]} : {rd_entity, rd_event[CODE_W-1:0]};

  reg rd_req;
  reg rd_max;
  reg [1:0] rd_ram;
  reg [ADDR_W-1:0] rd_addr;
  reg [NUM_SOURCE-1:0] rd_served;
  wire [NUM_SOURCE-1:0] rd_ack;
  wire [VDL_CNT_W-1:0] rd_part[0:NUM_SOURCE-1];
  reg rd_empty;
  reg rd_again;
  reg [VDL_CNT_W-1:0] rd_carry;
  reg sum_valid_b;
  wire [VDL_CNT_W-1:0] sum_total;

  // Events per source
  wire [NUM_SOURCE-1:0] evt_valid = {
    ctx_obs_evt_valid,
    tmr_obs_evt_valid,
    sq_obs_evt_valid,
    rxo_obs_evt_valid,
    rxp_obs_evt_valid,
    txb_obs_evt_valid
  };
  wire [VDL_EVT_W-1:0] evt_id[0:NUM_SOURCE-1];
  wire [VDL_QPN_W-1:0] evt_qpn[0:NUM_SOURCE-1];
  wire [VDL_CHARGE_W-1:0] evt_bytes[0:NUM_SOURCE-1];

  assign evt_id[0] = txb_obs_evt_id;
  assign evt_id[1] = rxp_obs_evt_id;
  assign evt_id[2] = rxo_obs_evt_id;
  assign evt_id[3] = sq_obs_evt_id;
  assign evt_id[4] = tmr_obs_evt_id;
  assign evt_id[5] = ctx_obs_evt_id;
  assign evt_qpn[0] = txb_obs_evt_qpn;
  assign evt_qpn[1] = rxp_obs_evt_qpn;
  assign evt_qpn[2] = rxo_obs_evt_qpn;
  assign evt_qpn[3] = sq_obs_evt_qpn;
  assign evt_qpn[4] = tmr_obs_evt_qpn;
  assign evt_qpn[5] = ctx_obs_evt_qpn;
  assign evt_bytes[0] = txb_obs_evt_bytes;
  assign evt_bytes[1] = rxp_obs_evt_bytes;
  assign evt_bytes[2] = rxo_obs_evt_bytes;
  assign evt_bytes[3] = sq_obs_evt_bytes;
  assign evt_bytes[4] = tmr_obs_evt_bytes;
  assign evt_bytes[5] = ctx_obs_evt_bytes;

  genvar source;
  generate
    for (source = 0; source < NUM_SOURCE; source = source + 1) begin : g_bank
      vdl_obs_bank u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clearing),
          .clear_addr(sweep[ADDR_W-1:0]),
          .evt_valid (evt_valid[source]),
          .evt_id    (evt_id[source]),
          .evt_qpn   (evt_qpn[source]),
          .evt_bytes (evt_bytes[source]),
          .evt_cause (evt_cause[source]),
          .cnt_qp_sel(host_cfg_cnt_qp_sel),
          .upd_valid (ctx_upd_valid),
          .upd_qpn   (ctx_upd_qpn),
          .upd_class (ctx_upd_class),
          .rd_req    (rd_req),
          .rd_ram    (rd_ram),
          .rd_addr   (rd_addr),
          .rd_ack    (rd_ack[source]),
          .rd_data   (rd_part[source])
      );
    end
  endgenerate

  // Host read, one at a time
  // A read waits for each bank to leave its port free for a cycle. The sources send at most one
  // event per frame or per context op, so the wait is a few cycles.
  // A duplicate request is sent by vdl_rxo as the duplicates event alone, so a read of the
  // DUPLICATE drops runs a second pass over the duplicates counter and adds it on.
  wire rd_all = &(rd_served | rd_ack);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req <= 1'b0;
      rd_max <= 1'b0;
      rd_ram <= 2'd0;
      rd_addr <= {ADDR_W{1'b0}};
      rd_served <= {NUM_SOURCE{1'b0}};
      rd_empty <= 1'b0;
      rd_again <= 1'b0;
      rd_carry <= {VDL_CNT_W{1'b0}};
    end else begin
      rd_empty <= host_obs_rd_valid && (!rd_known || clearing);
      if (host_obs_rd_valid && rd_known && !clearing) begin
        rd_req   <= 1'b1;
        rd_max   <= rd_event == VDL_EVT_POOL_HIGH;
        rd_ram   <= rd_ram_next;
        rd_addr  <= rd_addr_next;
        rd_again <= rd_event == EVT_DROP_DUPLICATE;
        rd_carry <= {VDL_CNT_W{1'b0}};
      end else if (rd_req && rd_all) begin
        rd_req <= 1'b0;
      end else if (sum_valid_b && rd_again) begin
        rd_req <= 1'b1;
        rd_addr <= {rd_addr[ADDR_W-1:CODE_W], EVT_DUPLICATE[CODE_W-1:0]};
        rd_again <= 1'b0;
        rd_carry <= sum_total;
      end

      if (rd_req && !rd_all) rd_served <= rd_served | rd_ack;
      else rd_served <= {NUM_SOURCE{1'b0}};
    end
  end

  // Sum of the banks, three adder stages
  // The pool high-water mark is a maximum in every bank, so the banks are combined by maximum too.
  function automatic [VDL_CNT_W-1:0] combine;
    input use_max;
    input [VDL_CNT_W-1:0] left;
    input [VDL_CNT_W-1:0] right;
    begin
      if (use_max) combine = left > right ? left : right;
      else combine = left + right;
    end
  endfunction

  reg sum_valid_a;
  reg max_a;
  reg max_b;
  reg [VDL_CNT_W-1:0] sum_a[0:2];
  reg [VDL_CNT_W-1:0] sum_b[0:1];
  reg done;
  reg [VDL_CNT_W-1:0] total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_a <= 1'b0;
      sum_valid_b <= 1'b0;
      max_a <= 1'b0;
      max_b <= 1'b0;
      done <= 1'b0;
      total <= {VDL_CNT_W{1'b0}};
      sum_a[0] <= {VDL_CNT_W{1'b0}};
      sum_a[1] <= {VDL_CNT_W{1'b0}};
      sum_a[2] <= {VDL_CNT_W{1'b0}};
      sum_b[0] <= {VDL_CNT_W{1'b0}};
      sum_b[1] <= {VDL_CNT_W{1'b0}};
    end else begin
      sum_valid_a <= rd_req && rd_all;
      max_a <= rd_max;
      sum_a[0] <= combine(rd_max, rd_part[0], rd_part[1]);
      sum_a[1] <= combine(rd_max, rd_part[2], rd_part[3]);
      sum_a[2] <= combine(rd_max, rd_part[4], rd_part[5]);
      sum_valid_b <= sum_valid_a;
      max_b <= max_a;
      sum_b[0] <= combine(max_a, sum_a[0], sum_a[1]);
      sum_b[1] <= sum_a[2] + rd_carry;
      done <= (sum_valid_b && !rd_again) || rd_empty;
      total <= rd_empty ? {VDL_CNT_W{1'b0}} : sum_total;
    end
  end

  assign sum_total = combine(max_b, sum_b[0], sum_b[1]);

  assign obs_host_rd_done = done;
  assign obs_host_rd_data = total;

  // Snapshot
  wire snap_req;
  wire [VDL_QPN_W-1:0] snap_qpn;
  wire snap_ack;
  wire snap_held;
  wire snap_ready;
  wire [VDL_SNAP_W-1:0] snap_data;

  vdl_obs_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .tck      (tck),
      .trst_n   (trst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (tdo),
      .tdo_en   (tdo_en),
      .req      (snap_req),
      .qpn      (snap_qpn),
      .ack_core (snap_ack),
      .held_core(snap_held),
      .ready_core(snap_ready),
      .data_core(snap_data)
  );

  vdl_obs_snap u_snap (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_tck   (snap_req),
      .qpn_tck   (snap_qpn),
      .ack       (snap_ack),
      .held      (snap_held),
      .ready     (snap_ready),
      .data      (snap_data),
      .snap_valid(obs_ctx_snap_valid),
      .snap_qpn  (obs_ctx_snap_qpn),
      .snap_ready(ctx_obs_snap_ready),
      .snap_done (ctx_obs_snap_done),
      .snap_data (ctx_obs_snap_data)
  );

  // The class of a QP comes from the context updates alone, and the counters start at the end
  // of this unit's own sweep.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    ctx_init_done,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg,
    ctx_upd_state,
    ctx_upd_window_open,
    ctx_upd_retx_pending,
    ctx_upd_una,
    ctx_upd_next_psn,
    ctx_upd_epsn,
    ctx_upd_to_error,
    ctx_upd_err_cause,
    host_obs_rd_index[7:6]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
