// Placement of resolved packets in op order: payload writes, then completions and READ work.
// An item first issues its receive-buffer read, its one or two placement writes and its data
// job. Only then does it push its completion event or READ job, so the fence it carries is the
// newest placement write, its own or an earlier one. Dropped packets just return their handle.
// Once its QP is reported in error an item raises no further write, and its data job discards
// the beats of the writes it never raised.
module vdl_rxo_place (
    clk,
    rst_n,
    idle,
    done_seq,
    fence,
    pq_valid,
    pq_data,
    pq_ready,
    item_qpn,
    halt,
    window_rd_en,
    window_rd_qpn,
    window_una,
    window_span,
    place_rd_en,
    place_rd_slot,
    place_fields,
    seg_slot,
    seg_pa0,
    seg_len0,
    seg_pa1,
    seg_ok,
    rd_valid,
    rd_handle,
    rd_ready,
    pw_valid,
    pw_addr,
    pw_len,
    pw_qpn,
    pw_ready,
    pw_seq,
    job_valid,
    job_data,
    job_ready,
    engine_free,
    free_valid,
    free_handle,
    rec_done_valid,
    rec_done_index,
    rec_done_arm,
    ev_valid,
    ev_qpn,
    ev_epsn,
    ev_fence,
    ev_ready,
    rj_valid,
    rj_data,
    rj_ready,
    rj_release,
    rdresp_valid,
    rdresp_qpn,
    rdresp_psn,
    rdresp_echo_ts,
    rdresp_ready,
    report_done,
    rdfence_valid,
    rdfence_qpn,
    rdfence_psn,
    rdfence_seq,
    rderr_valid,
    rderr_qpn,
    obs_valid,
    obs_id,
    obs_qpn,
    obs_bytes,
    slot_free_valid,
    slot_free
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

  localparam JOB_W = VDL_BUF_HANDLE_W + 2 * VDL_DMA_LEN_W + 3;
  localparam REPORTS = 4;
  localparam REPORT_W = 2;
  localparam RJ_W = VDL_QPN_W + VDL_PSN_W + VDL_COUNT_W + 2 * VDL_ADDR_W + 2 * VDL_KEY_W +
      2 * VDL_LEN_W + VDL_WSEQ_W + VDL_TS_W;

  input wire clk;
  input wire rst_n;
  output wire idle;

  // Write fence
  input wire [VDL_WSEQ_W-1:0] done_seq;
  output wire [VDL_WSEQ_W-1:0] fence;

  // Placement queue
  input wire pq_valid;
  input wire [RXO_PQ_W-1:0] pq_data;
  output wire pq_ready;

  // Error flag of the item's QP
  output wire [VDL_QPN_W-1:0] item_qpn;
  input wire halt;

  // Requester window of the next item's QP
  output wire window_rd_en;
  output wire [VDL_QPN_W-1:0] window_rd_qpn;
  input wire [VDL_PSN_W-1:0] window_una;
  input wire [VDL_PSN_W-1:0] window_span;

  // Slot contents
  output wire place_rd_en;
  output wire [RXO_SLOT_W-1:0] place_rd_slot;
  input wire [RXO_PLF_W-1:0] place_fields;
  output wire [RXO_SLOT_W-1:0] seg_slot;
  input wire [VDL_ADDR_W-1:0] seg_pa0;
  input wire [VDL_DMA_LEN_W-1:0] seg_len0;
  input wire [VDL_ADDR_W-1:0] seg_pa1;
  input wire seg_ok;

  // Receive buffer read
  output wire rd_valid;
  output wire [VDL_BUF_HANDLE_W-1:0] rd_handle;
  input wire rd_ready;

  // Placement writes
  output wire pw_valid;
  output wire [VDL_ADDR_W-1:0] pw_addr;
  output wire [VDL_DMA_LEN_W-1:0] pw_len;
  output wire [VDL_QPN_W-1:0] pw_qpn;
  input wire pw_ready;
  input wire [VDL_WSEQ_W-1:0] pw_seq;

  // Data job
  output wire job_valid;
  output wire [JOB_W-1:0] job_data;
  input wire job_ready;

  // Buffer handle return, shared with the data engine
  input wire engine_free;
  output wire free_valid;
  output wire [VDL_BUF_HANDLE_W-1:0] free_handle;

  // Completion records and events
  output wire rec_done_valid;
  output wire [RXO_REC_W-1:0] rec_done_index;
  output wire rec_done_arm;
  output wire ev_valid;
  output wire [VDL_QPN_W-1:0] ev_qpn;
  output wire [VDL_PSN_W-1:0] ev_epsn;
  output wire [VDL_WSEQ_W-1:0] ev_fence;
  input wire ev_ready;

  // READ jobs
  output wire rj_valid;
  output wire [RJ_W-1:0] rj_data;
  input wire rj_ready;
  output wire rj_release;

  // READ responses
  output wire rdresp_valid;
  output wire [VDL_QPN_W-1:0] rdresp_qpn;
  output wire [VDL_PSN_W-1:0] rdresp_psn;
  output wire [VDL_TS_W-1:0] rdresp_echo_ts;
  input wire rdresp_ready;
  input wire report_done;
  output wire rdfence_valid;
  output wire [VDL_QPN_W-1:0] rdfence_qpn;
  output wire [VDL_PSN_W-1:0] rdfence_psn;
  output wire [VDL_WSEQ_W-1:0] rdfence_seq;
  output wire rderr_valid;
  output wire [VDL_QPN_W-1:0] rderr_qpn;

  // Counter events
  output wire obs_valid;
  output wire [VDL_EVT_W-1:0] obs_id;
  output wire [VDL_QPN_W-1:0] obs_qpn;
  output wire [VDL_CHARGE_W-1:0] obs_bytes;

  // Slot return
  output wire slot_free_valid;
  output wire [RXO_SLOT_W-1:0] slot_free;

  reg v_p1;
  reg first_p1;
  reg [RXO_PQ_W-1:0] item_p1;
  reg rd_done;
  reg pw0_done;
  reg pw1_done;
  reg job_done;
  reg ev_done;
  reg rj_done;
  reg rdresp_done;
  reg [VDL_WSEQ_W-1:0] last_wseq;
  reg settled;
  reg cut;
  reg rd_raised;
  reg pw_raised;
  reg rdresp_raised;
  reg awaited;
  reg stale;
  reg report_seen;
  reg current;
  reg [VDL_QPN_W-1:0] report_qpn[0:REPORTS-1];
  reg [REPORTS-1:0] report_open;
  reg [REPORT_W-1:0] report_head;
  reg [REPORT_W-1:0] report_tail;

  wire [RXO_SLOT_W-1:0] slot_p1;
  wire has_op;
  wire accept;
  wire execute;
  wire reserved;
  wire moved;
  wire qp_error;
  wire [VDL_WSEQ_W-1:0] settle_gap;
  wire [VDL_RXC_W-1:0] rx_class;
  wire [VDL_DROP_W-1:0] op_drop;
  wire [VDL_QPN_W-1:0] qpn;
  wire [RXO_KIND_W-1:0] kind;
  wire [VDL_DROP_W-1:0] local_drop;
  wire [VDL_PSN_W-1:0] psn;
  wire [VDL_DMA_LEN_W-1:0] pay_len;
  wire [VDL_BUF_HANDLE_W-1:0] handle;
  wire data_kind;
  wire place;
  wire two;
  wire [VDL_DMA_LEN_W-1:0] len0;
  wire rdresp_kind;
  wire is_rdresp;
  wire rdresp_bad;
  wire window_hold;
  wire late;
  wire exec_read;
  wire job_release;
  wire event_needed;
  wire data_done;
  wire writes_left;
  wire abandon;
  wire sink_error;
  wire [VDL_PSN_W-1:0] window_offset;
  wire report_full;
  wire report_match;
  wire [REPORTS-1:0] report_hit;
  wire pw_fire;
  wire ev_fire;
  wire rj_fire;
  wire rdresp_fire;
  wire retire;
  wire [VDL_DROP_W-1:0] drop_reason;

  // Item fields
  assign slot_p1 = item_p1[RXO_PQ_SLOT_LSB+:RXO_SLOT_W];
  assign has_op = item_p1[RXO_PQ_HAS_OP];
  assign accept = item_p1[RXO_PQ_ACCEPT];
  assign execute = item_p1[RXO_PQ_EXECUTE];
  assign reserved = item_p1[RXO_PQ_RESERVED];
  assign moved = item_p1[RXO_PQ_MOVED];
  assign qp_error = item_p1[RXO_PQ_QP_ERROR];
  assign rx_class = item_p1[RXO_PQ_CLASS_LSB+:VDL_RXC_W];
  assign op_drop = item_p1[RXO_PQ_DROP_LSB+:VDL_DROP_W];
  assign qpn = item_p1[RXO_PQ_QPN_LSB+:VDL_QPN_W];
  assign item_qpn = qpn;
  assign kind = place_fields[RXO_PLF_KIND_LSB+:RXO_KIND_W];
  assign local_drop = place_fields[RXO_PLF_DROP_LSB+:VDL_DROP_W];
  assign psn = place_fields[RXO_PLF_PSN_LSB+:VDL_PSN_W];
  assign pay_len = place_fields[RXO_PLF_PAY_LEN_LSB+:VDL_DMA_LEN_W];
  assign handle = place_fields[RXO_PLF_HANDLE_LSB+:VDL_BUF_HANDLE_W];

  // What the item does
  assign data_kind = kind == RXO_KIND_WRITE || kind == RXO_KIND_WRITE_IMM || kind == RXO_KIND_SEND;
  assign rdresp_kind = !has_op && !qp_error && kind == RXO_KIND_READ_RESP;
  assign is_rdresp = rdresp_kind && seg_ok;
  assign rdresp_bad = rdresp_kind && !seg_ok;
  assign place = pay_len != 0 && (has_op ? accept && data_kind : is_rdresp);
  assign two = place && seg_len0 != 0 && seg_len0 < pay_len;
  assign len0 = two ? seg_len0 : pay_len;
  assign exec_read = has_op && kind == RXO_KIND_READ_REQ && execute;
  assign job_release = has_op && kind == RXO_KIND_READ_REQ && !execute && reserved;
  assign event_needed = has_op && moved;
  assign drop_reason = has_op ? op_drop : kind == RXO_KIND_DROP ? local_drop :
      rdresp_bad || stale ? VDL_DROP_DUPLICATE : op_drop;

  // Intake
  assign pq_ready = !v_p1 || retire;
  assign place_rd_en = pq_valid && pq_ready;
  assign place_rd_slot = pq_data[RXO_PQ_SLOT_LSB+:RXO_SLOT_W];
  assign seg_slot = slot_p1;
  assign window_rd_en = place_rd_en || v_p1;
  assign window_rd_qpn = pq_ready ? pq_data[RXO_PQ_QPN_LSB+:VDL_QPN_W] : qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_p1 <= 1'b0;
      first_p1 <= 1'b0;
      item_p1 <= {RXO_PQ_W{1'b0}};
    end else begin
      first_p1 <= place_rd_en;
      if (place_rd_en) begin
        v_p1 <= 1'b1;
        item_p1 <= pq_data;
      end else if (retire) v_p1 <= 1'b0;
    end
  end

  // Data phase
  // A write request already raised stays up until taken, as the write port requires, but no
  // new one is raised once the QP's error is reported. An item cut before its first write and
  // its buffer read just returns the handle. Otherwise its job says which writes to feed.
  assign writes_left = !pw0_done || (two && !pw1_done);
  assign abandon = cut && !rd_done && !pw0_done && !rd_raised && !pw_raised;
  assign rd_valid = v_p1 && place && !rd_done &&
      (rd_raised || pw0_done || !(cut || halt || window_hold));
  assign rd_handle = handle;
  assign pw_valid = v_p1 && place && writes_left && (pw_raised || !(cut || halt || window_hold));
  assign pw_addr = !pw0_done ? seg_pa0 : seg_pa1;
  assign pw_len = !pw0_done ? len0 : pay_len - seg_len0;
  assign pw_qpn = qpn;
  // The data job waits for its write requests, so no beat ever goes ahead of its request.
  assign job_valid = v_p1 && place && !job_done &&
      (cut ? (rd_done || pw0_done) && !pw_raised : !writes_left);
  assign job_data = {pw1_done, pw0_done, two, len0, pay_len, handle};
  assign pw_fire = pw_valid && pw_ready;
  assign data_done = !place || abandon || (rd_done && job_done);

  // Completion phase
  // Once the QP is in error its messages are left to the flush, whose CQEs say FLUSH.
  assign ev_valid = v_p1 && data_done && event_needed && !ev_done && !cut && !halt;
  assign ev_qpn = qpn;
  assign ev_epsn = item_p1[RXO_PQ_EPSN_LSB+:VDL_PSN_W];
  assign ev_fence = fence;
  assign rj_valid = v_p1 && data_done && exec_read && !rj_done;
  assign rj_data = {
    fence,
    place_fields[RXO_PLF_STAMP_LSB+:VDL_TS_W],
    place_fields[RXO_PLF_SINK_KEY_LSB+:VDL_KEY_W],
    place_fields[RXO_PLF_SINK_ADDR_LSB+:VDL_ADDR_W],
    place_fields[RXO_PLF_MSG_LEN_LSB+:VDL_LEN_W],
    place_fields[RXO_PLF_OFFSET_LSB+:VDL_LEN_W],
    place_fields[RXO_PLF_RKEY_LSB+:VDL_KEY_W],
    place_fields[RXO_PLF_RADDR_LSB+:VDL_ADDR_W],
    place_fields[RXO_PLF_COUNT_LSB+:VDL_COUNT_W],
    psn,
    qpn
  };
  assign rdresp_valid = v_p1 && data_done && is_rdresp && !rdresp_done && !cut &&
      (rdresp_raised || !(stale || late || window_hold || report_full));
  assign rdresp_qpn = qpn;
  assign rdresp_psn = psn;
  assign rdresp_echo_ts = place_fields[RXO_PLF_STAMP_LSB+:VDL_TS_W];

  assign ev_fire = ev_valid && ev_ready;
  assign rj_fire = rj_valid && rj_ready;
  assign rdresp_fire = rdresp_valid && rdresp_ready;

  // A dropped packet returns its handle here, in a cycle the data engine leaves free.
  assign retire = v_p1 && !first_p1 && data_done &&
      (!event_needed || ev_done || ev_fire || cut || halt) &&
      (!exec_read || rj_done || rj_fire) &&
      (!is_rdresp || rdresp_done || rdresp_fire || cut || stale) && (!rdresp_bad || current) &&
      ((place && !abandon) || !engine_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done <= 1'b0;
      pw0_done <= 1'b0;
      pw1_done <= 1'b0;
      job_done <= 1'b0;
      ev_done <= 1'b0;
      rj_done <= 1'b0;
      rdresp_done <= 1'b0;
      cut <= 1'b0;
      stale <= 1'b0;
      rd_raised <= 1'b0;
      pw_raised <= 1'b0;
      rdresp_raised <= 1'b0;
    end else begin
      if (retire || !v_p1) begin
        cut <= 1'b0;
        stale <= 1'b0;
        rd_raised <= 1'b0;
        pw_raised <= 1'b0;
        rdresp_raised <= 1'b0;
        rd_done <= 1'b0;
        pw0_done <= 1'b0;
        pw1_done <= 1'b0;
        job_done <= 1'b0;
        ev_done <= 1'b0;
        rj_done <= 1'b0;
        rdresp_done <= 1'b0;
      end else begin
        if (rd_valid && rd_ready) rd_done <= 1'b1;
        if (pw_fire && !pw0_done) pw0_done <= 1'b1;
        if (pw_fire && pw0_done) pw1_done <= 1'b1;
        if (job_valid && job_ready) job_done <= 1'b1;
        if (ev_fire) ev_done <= 1'b1;
        if (rj_fire) rj_done <= 1'b1;
        if (rdresp_fire) rdresp_done <= 1'b1;
        if (place && (halt || late) && writes_left && !job_done) cut <= 1'b1;
        if (late) stale <= 1'b1;
        rd_raised <= rd_valid && !rd_ready;
        pw_raised <= pw_valid && !pw_ready;
        rdresp_raised <= rdresp_valid && !rdresp_ready;
      end
    end
  end

  // Requester window check
  // A READ response counts as awaited from UNA up to the last PSN sent. Only an awaited one is
  // placed and reported, and only an awaited one turns a failed sink check into an error. We
  // read the window copy again in every cycle of the item, so that a second copy just behind
  // the first still sees UNA pass it before raising a write. The check is ready from the
  // second cycle, and nothing of a response is raised before it.
  assign window_offset = psn - window_una;
  assign window_hold = is_rdresp && (first_p1 || !awaited || !current);
  assign late = is_rdresp && !first_p1 && !awaited && !rdresp_done && !rdresp_raised &&
      (!place || writes_left);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) awaited <= 1'b0;
    else awaited <= window_offset < window_span;
  end

  assign sink_error = rdresp_bad && awaited;

  // Reports still at the context
  // A report moves UNA only when the context has run it, and a second copy can enter
  // placement before that. While a report of the item's QP is still out, the window copy may
  // miss its move, so we hold the response until the result is back and the window read after
  // it has been checked. Results come back in report order, one per report.
  genvar report;
  generate
    for (report = 0; report < REPORTS; report = report + 1) begin : g_report
      assign report_hit[report] = report_open[report] && report_qpn[report] == window_rd_qpn;
    end
  endgenerate

  assign report_full = &report_open;
  assign report_match = |report_hit || (rdresp_fire && qpn == window_rd_qpn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_open <= {REPORTS{1'b0}};
      report_head <= {REPORT_W{1'b0}};
      report_tail <= {REPORT_W{1'b0}};
    end else begin
      if (report_done) begin
        report_open[report_head] <= 1'b0;
        report_head <= report_head + 1'b1;
      end
      if (rdresp_fire) begin
        report_open[report_tail] <= 1'b1;
        report_tail <= report_tail + 1'b1;
      end
    end
  end

  always @(posedge clk) if (rdresp_fire) report_qpn[report_tail] <= qpn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_seen <= 1'b1;
      current <= 1'b0;
    end else begin
      report_seen <= report_match;
      current <= !report_seen;
    end
  end

  // Fence
  // Once our newest write is complete, the fence follows the completed count instead. Sequence
  // numbers are compared within half their range, and CQE writes keep counting them up, so a
  // number kept from a write long ago would read as not complete again.
  assign settle_gap = done_seq - last_wseq - 1'b1;
  assign fence = settled ? done_seq - 1'b1 : last_wseq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wseq <= {VDL_WSEQ_W{1'b1}};
      settled   <= 1'b1;
    end else if (pw_fire) begin
      last_wseq <= pw_seq;
      settled   <= 1'b0;
    end else if (!settle_gap[VDL_WSEQ_W-1]) settled <= 1'b1;
  end

  // Records are settled on the first cycle, ahead of any event that could complete them. A
  // packet of a reset connection skips its op, and its record is freed here.
  assign rec_done_valid = v_p1 && first_p1 && place_fields[RXO_PLF_HAS_REC];
  assign rec_done_index = place_fields[RXO_PLF_REC_LSB+:RXO_REC_W];
  assign rec_done_arm = has_op && accept;

  // Retire pulses
  assign free_valid = retire && (!place || abandon);
  assign free_handle = handle;
  assign rj_release = retire && job_release;
  // The fence goes out with the report to the ACK path, so it always reaches vdl_sq before the
  // UNA update that the report causes.
  assign rdfence_valid = rdresp_fire;
  assign rdfence_qpn = qpn;
  assign rdfence_psn = psn;
  assign rdfence_seq = fence;

  // A READ response that fails its sink check is never placed. It moves its QP to error only
  // while awaited, and is otherwise dropped as a duplicate.
  assign rderr_valid = retire && sink_error && !halt;
  assign rderr_qpn = qpn;
  assign slot_free_valid = retire;
  assign slot_free = slot_p1;

  // Duplicates and drops
  assign obs_valid = retire &&
      (stale || (!place && !is_rdresp && !(has_op && accept) && !sink_error));
  assign obs_id = has_op && rx_class == VDL_RXC_DUPLICATE ? VDL_EVT_DUPLICATE :
      VDL_EVT_DROP_BASE + {2'b00, drop_reason};
  assign obs_qpn = qpn;
  assign obs_bytes = {{(VDL_CHARGE_W - VDL_DMA_LEN_W) {1'b0}}, pay_len};

  assign idle = !v_p1;

endmodule
