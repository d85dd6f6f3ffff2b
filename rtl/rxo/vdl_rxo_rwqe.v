// Receive WQE lookup for SEND packets, with a small cache of fetched WQEs.
// A SEND whose WQE is cached, and whose QP has nothing parked here, goes straight on. Any other
// SEND is parked, and parked entries fetch their WQEs with several reads in flight. There is an
// entry for each of the 16 packet slots, so parking never fills up, and a miss holds up only the
// later SENDs of its own QP, which wait behind it in a chain. Cache entries are keyed by QP and
// the full 16-bit RQ index, so a reused ring slot never hits an old WQE. A SEND whose slot went
// stale in a QP reset reads nothing more and leaves as a failed lookup, and a read of it that is
// still out fills neither the cache nor a SEND of the new connection when it returns.
module vdl_rxo_rwqe (
    clk,
    rst_n,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    restart_valid,
    slot_stale,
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
    rwqe_rd_tag,
    rwqe_rd_ready,
    busy_qpn,
    busy,
    fetch_qpn,
    fetch_err,
    read_qpn,
    read_err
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
  localparam NUM_PARK = RXO_NUM_SLOT;
  localparam PARK_W = RXO_SLOT_W;
  localparam WQE_W = VDL_ADDR_W + VDL_LEN_W + VDL_KEY_W;

  // Parked entry states
  localparam PK_W = 2;
  localparam [PK_W-1:0] PK_NEED = 2'd0;
  localparam [PK_W-1:0] PK_WAIT = 2'd1;
  localparam [PK_W-1:0] PK_FOLLOW = 2'd2;
  localparam [PK_W-1:0] PK_DONE = 2'd3;

  input wire clk;
  input wire rst_n;

  // QP reset drops its cached WQEs
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;

  // QP reset or new RQ of the written QP, and the slots it has made stale
  input wire restart_valid;
  input wire [RXO_NUM_SLOT-1:0] slot_stale;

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
  output reg send_valid;
  output reg [RXO_SLOT_W-1:0] send_slot;
  output reg send_ok;
  output wire [VDL_KEY_W-1:0] send_key;
  output reg [VDL_PD_W-1:0] send_pd;
  output reg [VDL_ADDR_W-1:0] send_va;
  output reg [VDL_DMA_LEN_W-1:0] send_len;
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
  input wire [VDL_TAG_W-1:0] rwqe_rd_tag;
  output wire rwqe_rd_ready;

  // WQE reads of one QP still to come back, for the drain check
  input wire [VDL_QPN_W-1:0] busy_qpn;
  output wire busy;

  // Error flags of the QP at the head and of the next entry to read its WQE
  output wire [VDL_QPN_W-1:0] fetch_qpn;
  input wire fetch_err;
  output wire [VDL_QPN_W-1:0] read_qpn;
  input wire read_err;

  integer index;
  genvar entry;

  // Arrival queue
  wire [PARK_W-1:0] return_index;
  wire head_valid;
  wire head_pop;
  wire [REQ_W-1:0] head;
  wire [RXO_SLOT_W-1:0] head_slot;
  wire [VDL_QPN_W-1:0] head_qpn;
  wire [VDL_WQE_IDX_W-1:0] head_msn;
  wire [VDL_ADDR_W-1:0] head_addr;
  wire [VDL_PD_W-1:0] head_pd;
  wire [VDL_LEN_W-1:0] head_offset;
  wire [VDL_DMA_LEN_W-1:0] head_pay_len;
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
      .out_ready(head_pop),
      .out_data (head),
      .count    (count)
  );

  assign {head_pay_len, head_offset, head_pd, head_addr, head_msn, head_qpn, head_slot} = head;

  // Cache
  reg [NUM_ENTRY-1:0] cache_valid;
  reg [VDL_QPN_W-1:0] cache_qpn[0:NUM_ENTRY-1];
  reg [VDL_WQE_IDX_W-1:0] cache_msn[0:NUM_ENTRY-1];
  reg [WQE_W-1:0] cache_wqe[0:NUM_ENTRY-1];
  reg [ENTRY_W-1:0] rotate;
  wire [NUM_ENTRY-1:0] cache_match;
  wire [NUM_ENTRY-1:0] cache_qp_match;
  wire hit;
  wire [ENTRY_W-1:0] hit_index;

  generate
    for (entry = 0; entry < NUM_ENTRY; entry = entry + 1) begin : g_cache
      assign cache_match[entry] = cache_valid[entry] && cache_qpn[entry] == head_qpn &&
          cache_msn[entry] == head_msn;
      assign cache_qp_match[entry] = cache_valid[entry] && cache_qpn[entry] == host_qp_wr_qpn;
    end
  endgenerate

  vdl_pri_enc #(
      .N    (NUM_ENTRY),
      .IDX_W(ENTRY_W)
  ) u_hit (
      .vec  (cache_match),
      .found(hit),
      .index(hit_index)
  );

  // Parked entries
  reg [NUM_PARK-1:0] park_valid;
  reg [PK_W-1:0] park_state[0:NUM_PARK-1];
  reg [NUM_PARK-1:0] park_tail;
  reg [NUM_PARK-1:0] park_behind;
  reg [PARK_W-1:0] park_ahead[0:NUM_PARK-1];
  reg [RXO_SLOT_W-1:0] park_slot[0:NUM_PARK-1];
  reg [VDL_QPN_W-1:0] park_qpn[0:NUM_PARK-1];
  reg [VDL_WQE_IDX_W-1:0] park_msn[0:NUM_PARK-1];
  reg [VDL_ADDR_W-1:0] park_addr[0:NUM_PARK-1];
  reg [VDL_PD_W-1:0] park_pd[0:NUM_PARK-1];
  reg [VDL_LEN_W-1:0] park_offset[0:NUM_PARK-1];
  reg [VDL_DMA_LEN_W-1:0] park_pay_len[0:NUM_PARK-1];
  reg [WQE_W-1:0] park_wqe[0:NUM_PARK-1];
  reg [NUM_PARK-1:0] park_err;

  wire [VDL_QPN_W-1:0] return_qpn = park_qpn[return_index];
  wire [VDL_WQE_IDX_W-1:0] return_msn = park_msn[return_index];
  wire [NUM_PARK-1:0] head_qp_parked;
  wire [NUM_PARK-1:0] head_qp_tail;
  wire [NUM_PARK-1:0] head_msg_open;
  wire [NUM_PARK-1:0] park_gone;
  wire [NUM_PARK-1:0] gone_done;
  wire return_gone;
  wire [NUM_PARK-1:0] busy_match;
  wire [NUM_PARK-1:0] need_vec;
  wire [NUM_PARK-1:0] ready_vec;
  wire [NUM_PARK-1:0] free_vec;
  wire [NUM_PARK-1:0] answered;
  wire [NUM_PARK-1:0] skipped;
  wire [NUM_PARK-1:0] issued;
  reg issue_valid;
  reg [PARK_W-1:0] issue_index;
  wire issue_take;
  wire skip;
  wire [VDL_QPN_W-1:0] skip_qpn;
  wire [VDL_WQE_IDX_W-1:0] skip_msn;
  wire from_park;
  wire free_found;
  wire [PARK_W-1:0] free_index;
  wire need_found;
  wire [PARK_W-1:0] need_index;
  wire ready_found;
  wire [PARK_W-1:0] ready_index;

  generate
    for (entry = 0; entry < NUM_PARK; entry = entry + 1) begin : g_park
      localparam [PARK_W-1:0] ID = entry;

      // Stale entries are left out of every chain, so a SEND of the new connection never waits
      // behind them or follows their reads.
      assign park_gone[entry] = slot_stale[park_slot[entry]];
      assign head_qp_parked[entry] = park_valid[entry] && !park_gone[entry] &&
          park_qpn[entry] == head_qpn;
      assign head_qp_tail[entry] = head_qp_parked[entry] && park_tail[entry];
      assign head_msg_open[entry] = head_qp_parked[entry] && park_msn[entry] == head_msn &&
          park_state[entry] != PK_DONE;
      assign busy_match[entry] = park_valid[entry] && park_qpn[entry] == busy_qpn &&
          park_state[entry] != PK_DONE;
      assign need_vec[entry] = park_valid[entry] && !park_gone[entry] && park_state[entry] == PK_NEED;
      assign free_vec[entry] = !park_valid[entry];

      // A stale entry with no read of its own out is finished at once. One whose read request is
      // already raised keeps it up until taken, and waits for the answer like the rest.
      assign gone_done[entry] = park_valid[entry] && park_gone[entry] &&
          (park_state[entry] == PK_FOLLOW ||
           (park_state[entry] == PK_NEED && !(issue_valid && issue_index == ID)));

      // The answer also serves every entry that follows the same WQE.
      assign answered[entry] = rwqe_rd_valid && park_valid[entry] &&
          park_qpn[entry] == return_qpn && park_msn[entry] == return_msn &&
          ((park_state[entry] == PK_FOLLOW && !return_gone) || return_index == ID);
      assign issued[entry] = issue_take && issue_index == ID;

      // An entry whose QP went to error while it waited reads nothing, and neither do the
      // entries that follow it.
      assign skipped[entry] = skip && park_valid[entry] && park_qpn[entry] == skip_qpn &&
          park_msn[entry] == skip_msn && (park_state[entry] == PK_FOLLOW || need_index == ID);

      // Finished and the oldest of its QP
      assign ready_vec[entry] = park_valid[entry] && park_state[entry] == PK_DONE &&
          !park_behind[entry];
    end
  endgenerate

  vdl_pri_enc #(
      .N    (NUM_PARK),
      .IDX_W(PARK_W)
  ) u_free (
      .vec  (free_vec),
      .found(free_found),
      .index(free_index)
  );

  // Reads and departures take turns round robin, so an entry waits behind at most 15 others.
  // New SENDs refill the low entries first, and under a fixed priority they would keep every
  // read ID of the client busy while a high entry never read its WQE.
  wire [NUM_PARK-1:0] need_grant;
  wire [NUM_PARK-1:0] ready_grant;
  wire need_advance;

  assign need_found  = |need_vec;
  assign ready_found = |ready_vec;

  vdl_rr_arb #(
      .N(NUM_PARK)
  ) u_need (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (need_vec),
      .advance    (need_advance),
      .grant      (need_grant),
      .grant_index(need_index)
  );

  vdl_rr_arb #(
      .N(NUM_PARK)
  ) u_ready (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ready_vec),
      .advance    (from_park),
      .grant      (ready_grant),
      .grant_index(ready_index)
  );

  // Fetch issue
  // The chosen entry is held in a register, so the read request stays stable until taken.
  assign issue_take = issue_valid && rwqe_ready;
  assign skip = !issue_valid && need_found && read_err;
  assign need_advance = !issue_valid && need_found;
  assign skip_qpn = park_qpn[need_index];
  assign skip_msn = park_msn[need_index];
  assign read_qpn = skip_qpn;

  // Reads come back in any order, each named by the entry that issued it. A reset in the cycle of
  // the return is checked here too, because the stale flag of the slot is only set at its end.
  assign return_index = rwqe_rd_tag[PARK_W-1:0];
  assign return_gone = park_gone[return_index] || (restart_valid && return_qpn == host_qp_wr_qpn);

  // A 32-byte WQE is one half of the beat, chosen by address bit 5.
  /* verilator lint_off UNUSEDSIGNAL */  // 16 bytes of fields in each 32-byte WQE
  wire [VDL_DATA_W/2-1:0] half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WQE_W-1:0] fetched;

  assign half = park_addr[return_index][5] ? rwqe_rd_data[VDL_DATA_W-1:VDL_DATA_W/2] :
      rwqe_rd_data[VDL_DATA_W/2-1:0];
  assign fetched = {
    half[VDL_RWQE_LKEY*8+:VDL_KEY_W],
    half[VDL_RWQE_LENGTH*8+:VDL_LEN_W],
    half[VDL_RWQE_ADDR*8+:VDL_ADDR_W]
  };

  // Head decision
  // A QP in error fetches nothing more, so its SEND goes on at once as a failed lookup and no
  // read of it is left once it is flushed.
  reg calc_valid;
  wire calc_move;
  wire calc_open = !calc_valid || calc_move;
  assign from_park = ready_found && calc_open;
  wire qp_parked = |head_qp_parked;
  wire head_gone = slot_stale[head_slot];
  wire head_fail = fetch_err || head_gone;
  wire head_direct = head_valid && !from_park && calc_open && (head_fail || (hit && !qp_parked));
  wire head_park = head_valid && !head_fail && (!hit || qp_parked) && free_found;
  wire return_head = rwqe_rd_valid && !return_gone && return_qpn == head_qpn &&
      return_msn == head_msn;

  assign head_pop = head_direct || head_park;
  assign fetch_qpn = head_qpn;

  // Parking
  wire tail_found;
  wire [PARK_W-1:0] tail_index;

  vdl_pri_enc #(
      .N    (NUM_PARK),
      .IDX_W(PARK_W)
  ) u_tail (
      .vec  (head_qp_tail),
      .found(tail_found),
      .index(tail_index)
  );
  reg [PK_W-1:0] park_new_state;

  always @(*) begin
    park_new_state = PK_NEED;
    if (return_head || hit) park_new_state = PK_DONE;
    else if (|head_msg_open) park_new_state = PK_FOLLOW;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= {NUM_PARK{1'b0}};
      park_tail <= {NUM_PARK{1'b0}};
      park_behind <= {NUM_PARK{1'b0}};
      issue_valid <= 1'b0;
      issue_index <= {PARK_W{1'b0}};
      for (index = 0; index < NUM_PARK; index = index + 1) begin
        park_state[index] <= PK_NEED;
        park_ahead[index] <= {PARK_W{1'b0}};
      end
    end else begin
      // Fetch request register
      if (issue_take) issue_valid <= 1'b0;
      else if (!issue_valid && need_found && !read_err) begin
        issue_valid <= 1'b1;
        issue_index <= need_index;
      end

      for (index = 0; index < NUM_PARK; index = index + 1) begin
        if (issued[index]) park_state[index] <= PK_WAIT;

        if (answered[index] || skipped[index] || gone_done[index]) park_state[index] <= PK_DONE;

        // The entry that leaves is the oldest of its QP, so only the next one waited on it.
        if (from_park && park_ahead[index] == ready_index) park_behind[index] <= 1'b0;
      end

      if (from_park) begin
        park_valid[ready_index] <= 1'b0;
        park_tail[ready_index]  <= 1'b0;
      end

      // The new entry joins the end of its QP's chain. A tail that leaves in the same cycle
      // leaves nothing to wait for.
      if (head_park) begin
        if (tail_found) park_tail[tail_index] <= 1'b0;
        park_valid[free_index] <= 1'b1;
        park_state[free_index] <= park_new_state;
        park_tail[free_index] <= 1'b1;
        park_behind[free_index] <= tail_found && !(from_park && ready_index == tail_index);
        park_ahead[free_index] <= tail_index;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_PARK; index = index + 1) begin
      if (answered[index]) begin
        park_wqe[index] <= fetched;
        park_err[index] <= rwqe_rd_err;
      end
      if (skipped[index] || gone_done[index]) park_err[index] <= 1'b1;
      if (answered[index] && return_gone) park_err[index] <= 1'b1;
    end

    if (head_park) begin
      park_slot[free_index] <= head_slot;
      park_qpn[free_index] <= head_qpn;
      park_msn[free_index] <= head_msn;
      park_addr[free_index] <= head_addr;
      park_pd[free_index] <= head_pd;
      park_offset[free_index] <= head_offset;
      park_pay_len[free_index] <= head_pay_len;
      park_wqe[free_index] <= return_head ? fetched : cache_wqe[hit_index];
      park_err[free_index] <= return_head && rwqe_rd_err;
    end
  end

  // Cache fill
  wire cache_fill = rwqe_rd_valid && !rwqe_rd_err && !return_gone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid <= {NUM_ENTRY{1'b0}};
      rotate <= {ENTRY_W{1'b0}};
    end else begin
      if (host_qp_wr_valid) cache_valid <= cache_valid & ~cache_qp_match;
      if (cache_fill) begin
        cache_valid[rotate] <= 1'b1;
        rotate <= rotate + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cache_fill) begin
      cache_qpn[rotate] <= return_qpn;
      cache_msn[rotate] <= return_msn;
      cache_wqe[rotate] <= fetched;
    end
  end

  // Buffer check
  reg [RXO_SLOT_W-1:0] calc_slot;
  reg [VDL_PD_W-1:0] calc_pd;
  reg [VDL_LEN_W-1:0] calc_offset;
  reg [VDL_DMA_LEN_W-1:0] calc_pay_len;
  reg [WQE_W-1:0] calc_wqe;
  reg calc_err;
  reg [VDL_KEY_W-1:0] send_key_reg;
  wire [VDL_LEN_W:0] end_offset = {1'b0, calc_offset} +
      {{(VDL_LEN_W - VDL_DMA_LEN_W + 1) {1'b0}}, calc_pay_len};

  assign calc_move = calc_valid && (!send_valid || send_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_valid <= 1'b0;
      send_valid <= 1'b0;
    end else begin
      if (from_park || head_direct) calc_valid <= 1'b1;
      else if (calc_move) calc_valid <= 1'b0;

      if (calc_move) send_valid <= 1'b1;
      else if (send_ready) send_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (from_park) begin
      calc_slot <= park_slot[ready_index];
      calc_pd <= park_pd[ready_index];
      calc_offset <= park_offset[ready_index];
      calc_pay_len <= park_pay_len[ready_index];
      calc_wqe <= park_wqe[ready_index];
      calc_err <= park_err[ready_index];
    end else if (head_direct) begin
      calc_slot <= head_slot;
      calc_pd <= head_pd;
      calc_offset <= head_offset;
      calc_pay_len <= head_pay_len;
      calc_wqe <= cache_wqe[hit_index];
      calc_err <= head_fail;
    end

    if (calc_move) begin
      send_slot <= calc_slot;
      send_pd <= calc_pd;
      send_len <= calc_pay_len;
      send_key_reg <= calc_wqe[VDL_ADDR_W+VDL_LEN_W+:VDL_KEY_W];
      send_va <= calc_wqe[VDL_ADDR_W-1:0] + {{(VDL_ADDR_W - VDL_LEN_W) {1'b0}}, calc_offset};
      send_ok <= !calc_err && end_offset <= {1'b0, calc_wqe[VDL_ADDR_W+:VDL_LEN_W]};
    end
  end

  assign send_key = send_key_reg;

  assign rwqe_valid = issue_valid;
  assign rwqe_addr = park_addr[issue_index];
  assign rwqe_len = 13'd32;
  assign rwqe_qpn = park_qpn[issue_index];
  assign rwqe_tag = {{(VDL_TAG_W - PARK_W) {1'b0}}, issue_index};
  assign rwqe_rd_ready = 1'b1;

  assign busy = |busy_match;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_count;
  assign unused_count = |{count, rwqe_rd_tag[VDL_TAG_W-1:PARK_W], need_grant, ready_grant};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
