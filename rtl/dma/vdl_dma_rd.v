// Read issue for the four DMA read clients.
// Each client request is held in a register slice until its client has a free ARID, a free
// return entry and enough reorder-buffer beats under its own quota, then one request per cycle
// is granted round robin. ARIDs come from each client's range in any order and go back at the
// last beat of their read. An in-order client takes its entries and beats in ring order, and a
// by-tag client takes any free entry, which owns one fixed beat of the buffer.
module vdl_dma_rd #(
    parameter [ 4*6-1:0] ID_BASE     = 24'd0,
    parameter [ 4*7-1:0] ID_COUNT    = 28'd0,
    parameter [ 4*7-1:0] ENTRY_BASE  = 28'd0,
    parameter [ 4*7-1:0] ENTRY_COUNT = 28'd0,
    parameter [     3:0] BY_TAG      = 4'd0,
    parameter [4*10-1:0] ROB_BASE    = 40'd0,
    parameter [4*11-1:0] ROB_SIZE    = 44'd0
) (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_addr,
    req_len,
    req_qpn,
    req_tag,
    req_stale,
    alloc_valid,
    alloc_id,
    alloc_entry,
    alloc_wptr,
    alloc_beats_m1,
    alloc_qpn,
    alloc_tag,
    alloc_stale,
    free_beat,
    free_entry,
    free_slot,
    free_id_valid,
    free_id,
    ar_valid,
    ar_ready,
    ar_addr,
    ar_len,
    ar_id,
    mark_valid,
    mark_qpn
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CLIENT = 4;
  localparam CLIENT_W = 2;
  localparam LINE_W = VDL_ADDR_W - 6;
  localparam BEATS_W = 7;
  localparam BURST_W = 6;
  localparam ROB_ADDR_W = 10;
  localparam FREE_BEATS_W = 11;
  localparam COUNT_W = 7;
  localparam ENTRY_W = 7;
  localparam ID_W = VDL_AXI_ID_W;
  localparam NUM_ID = 1 << ID_W;
  localparam HOLD_W = LINE_W + BEATS_W + BURST_W + 1 + VDL_TAG_W;
  localparam ARQ_W = LINE_W + BEATS_W + BURST_W + 1 + ID_W;

  input wire clk;
  input wire rst_n;

  input wire [NUM_CLIENT-1:0] req_valid;
  output wire [NUM_CLIENT-1:0] req_ready;
  input wire [NUM_CLIENT*VDL_ADDR_W-1:0] req_addr;
  input wire [NUM_CLIENT*VDL_DMA_LEN_W-1:0] req_len;
  input wire [NUM_CLIENT*VDL_QPN_W-1:0] req_qpn;
  input wire [NUM_CLIENT*VDL_TAG_W-1:0] req_tag;
  input wire [NUM_CLIENT-1:0] req_stale;

  output wire alloc_valid;
  output wire [ID_W-1:0] alloc_id;
  output wire [ENTRY_W-1:0] alloc_entry;
  output wire [ROB_ADDR_W-1:0] alloc_wptr;
  output wire [BEATS_W-1:0] alloc_beats_m1;
  output wire [VDL_QPN_W-1:0] alloc_qpn;
  output wire [VDL_TAG_W-1:0] alloc_tag;
  output wire alloc_stale;

  input wire [NUM_CLIENT-1:0] free_beat;
  input wire [NUM_CLIENT-1:0] free_entry;
  input wire [NUM_CLIENT*ENTRY_W-1:0] free_slot;
  input wire free_id_valid;
  input wire [ID_W-1:0] free_id;

  output wire ar_valid;
  input wire ar_ready;
  output wire [VDL_ADDR_W-1:0] ar_addr;
  output wire [VDL_AXI_LEN_W-1:0] ar_len;
  output wire [ID_W-1:0] ar_id;

  // QP reset
  input wire mark_valid;
  input wire [VDL_QPN_W-1:0] mark_qpn;

  wire [NUM_CLIENT-1:0] hold_valid;
  wire [NUM_CLIENT-1:0] hold_ready;
  wire [NUM_CLIENT*HOLD_W-1:0] hold_data;
  wire [NUM_CLIENT*VDL_QPN_W-1:0] hold_qpn;
  wire [NUM_CLIENT-1:0] hold_stale;
  wire [NUM_CLIENT-1:0] client_ok;
  wire [NUM_CLIENT-1:0] grant;
  wire [CLIENT_W-1:0] grant_index;
  wire [NUM_CLIENT*ID_W-1:0] pick_id_bus;
  wire [NUM_CLIENT*ENTRY_W-1:0] pick_entry_bus;
  wire [NUM_CLIENT*ROB_ADDR_W-1:0] pick_wptr_bus;
  wire arq_in_ready;
  wire arq_out_valid;
  wire arq_out_ready;
  wire [ARQ_W-1:0] arq_out_data;
  wire [HOLD_W-1:0] grant_hold;
  wire [LINE_W-1:0] grant_line;
  wire [BEATS_W-1:0] grant_beats_m1;
  wire [BURST_W-1:0] grant_first_m1;
  wire grant_cross;
  wire [VDL_QPN_W-1:0] grant_qpn;
  wire [VDL_TAG_W-1:0] grant_tag;
  wire [ID_W-1:0] grant_id;

  // Free ARIDs
  reg [NUM_ID-1:0] id_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free <= {NUM_ID{1'b1}};
    end else begin
      if (free_id_valid) id_free[free_id] <= 1'b1;
      if (alloc_valid) id_free[grant_id] <= 1'b0;
    end
  end

  genvar client;
  generate
    for (client = 0; client < NUM_CLIENT; client = client + 1) begin : g_client
      localparam [COUNT_W-1:0] IDS = ID_COUNT[client*COUNT_W+:COUNT_W];
      localparam [NUM_ID-1:0] ID_MASK =
          ((({{(NUM_ID - 1) {1'b0}}, 1'b1}) << IDS) - 1'b1) << ID_BASE[client*ID_W+:ID_W];
      localparam [ENTRY_W-1:0] FIRST_ENTRY = ENTRY_BASE[client*ENTRY_W+:ENTRY_W];
      localparam [COUNT_W-1:0] ENTRIES = ENTRY_COUNT[client*COUNT_W+:COUNT_W];
      localparam [ROB_ADDR_W-1:0] RING_BASE = ROB_BASE[client*ROB_ADDR_W+:ROB_ADDR_W];
      localparam [FREE_BEATS_W-1:0] RING_SIZE = ROB_SIZE[client*FREE_BEATS_W+:FREE_BEATS_W];

      wire [VDL_ADDR_W-1:0] addr;
      wire [VDL_DMA_LEN_W-1:0] len;
      // Only the line of the last byte matters to a read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VDL_DMA_LEN_W-1:0] end_offset;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BEATS_W-1:0] beats_m1;
      wire page_cross;
      wire [BURST_W-1:0] first_m1;
      wire [BEATS_W-1:0] hold_beats_m1;
      wire id_found;
      wire [ID_W-1:0] id_index;
      wire entry_ok;

      // Beat count and 4 KB split
      assign addr = req_addr[client*VDL_ADDR_W+:VDL_ADDR_W];
      assign len = req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W];
      assign end_offset = {1'b0, addr[11:0]} + len - 1'b1;
      assign beats_m1 = end_offset[12:6] - {1'b0, addr[11:6]};
      assign page_cross = end_offset[12];
      assign first_m1 = page_cross ? ~addr[11:6] : beats_m1[BURST_W-1:0];

      // A request held here when its QP is reset is marked, so its read is stale from issue.
      /* verilator lint_off PINCONNECTEMPTY */
      vdl_fifo_mark #(
          .WIDTH (HOLD_W),
          .QPN_W (VDL_QPN_W),
          .DEPTH (2),
          .ADDR_W(1)
      ) u_hold (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(req_valid[client]),
          .in_ready(req_ready[client]),
          .in_data({
            addr[VDL_ADDR_W-1:6],
            beats_m1,
            first_m1,
            page_cross,
            req_tag[client*VDL_TAG_W+:VDL_TAG_W]
          }),
          .in_qpn(req_qpn[client*VDL_QPN_W+:VDL_QPN_W]),
          .in_stale(req_stale[client]),
          .out_valid(hold_valid[client]),
          .out_ready(hold_ready[client]),
          .out_data(hold_data[client*HOLD_W+:HOLD_W]),
          .out_qpn(hold_qpn[client*VDL_QPN_W+:VDL_QPN_W]),
          .out_stale(hold_stale[client]),
          .count(),
          .mark_valid(mark_valid),
          .mark_qpn(mark_qpn)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign hold_beats_m1 = hold_data[client*HOLD_W+VDL_TAG_W+1+BURST_W+:BEATS_W];
      assign hold_ready[client] = grant[client];

      // ARID pick
      vdl_pri_enc #(
          .N    (NUM_ID),
          .IDX_W(ID_W)
      ) u_id (
          .vec  (id_free & ID_MASK),
          .found(id_found),
          .index(id_index)
      );

      assign pick_id_bus[client*ID_W+:ID_W] = id_index;
      assign client_ok[client] = hold_valid[client] && id_found && entry_ok;

      if (BY_TAG[client]) begin : g_tag
        // Entry pick
        // A by-tag read is one beat, so the entry number also places its beat in the ring.
        localparam SLOT_W = $clog2(ENTRIES);

        reg [ENTRIES-1:0] entry_free;
        wire slot_found;
        wire [SLOT_W-1:0] slot_index;
        wire [SLOT_W-1:0] slot_freed;
        // Slots are numbered below the entry count, so the upper bits stay zero.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ENTRY_W-1:0] slot_bus;
        /* verilator lint_on UNUSEDSIGNAL */

        vdl_pri_enc #(
            .N    (ENTRIES),
            .IDX_W(SLOT_W)
        ) u_slot (
            .vec  (entry_free),
            .found(slot_found),
            .index(slot_index)
        );

        assign slot_bus   = free_slot[client*ENTRY_W+:ENTRY_W];
        assign slot_freed = slot_bus[SLOT_W-1:0];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            entry_free <= {ENTRIES{1'b1}};
          end else begin
            if (free_entry[client]) entry_free[slot_freed] <= 1'b1;
            if (grant[client]) entry_free[slot_index] <= 1'b0;
          end
        end

        assign entry_ok = slot_found;
        assign pick_entry_bus[client*ENTRY_W+:ENTRY_W] =
            FIRST_ENTRY + {{(ENTRY_W - SLOT_W) {1'b0}}, slot_index};
        assign pick_wptr_bus[client*ROB_ADDR_W+:ROB_ADDR_W] =
            RING_BASE + {{(ROB_ADDR_W - SLOT_W) {1'b0}}, slot_index};

        // The one-beat rule leaves the beat count and ring quota unused here.
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_beats;
        assign unused_beats = |{hold_beats_m1, free_beat[client], RING_SIZE};
        /* verilator lint_on UNUSEDSIGNAL */
      end else begin : g_order
        localparam [ENTRY_W-1:0] LAST_ENTRY = FIRST_ENTRY + ENTRIES[ENTRY_W-1:0] - 1'b1;
        localparam [FREE_BEATS_W-1:0] RING_END = {1'b0, RING_BASE} + RING_SIZE;

        wire [FREE_BEATS_W-1:0] ptr_sum;
        // The wrapped pointer always fits the buffer address.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [FREE_BEATS_W-1:0] ptr_wrapped;
        wire [NUM_CLIENT*ENTRY_W-1:0] unused_slot;
        /* verilator lint_on UNUSEDSIGNAL */
        reg [ROB_ADDR_W-1:0] alloc_ptr;
        reg [ENTRY_W-1:0] next_entry;
        reg [COUNT_W-1:0] free_entries;
        reg [FREE_BEATS_W-1:0] free_beats;

        // Quota check
        assign entry_ok = free_entries != {COUNT_W{1'b0}} &&
            {{(FREE_BEATS_W - BEATS_W) {1'b0}}, hold_beats_m1} < free_beats;

        // Ring pointers
        assign ptr_sum = {1'b0, alloc_ptr} + {{(FREE_BEATS_W - BEATS_W) {1'b0}}, hold_beats_m1} +
            1'b1;
        assign ptr_wrapped = ptr_sum >= RING_END ? ptr_sum - RING_SIZE : ptr_sum;
        assign unused_slot = free_slot;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            alloc_ptr    <= RING_BASE;
            next_entry   <= FIRST_ENTRY;
            free_entries <= ENTRIES;
            free_beats   <= RING_SIZE;
          end else begin
            if (grant[client]) begin
              alloc_ptr  <= ptr_wrapped[ROB_ADDR_W-1:0];
              next_entry <= next_entry == LAST_ENTRY ? FIRST_ENTRY : next_entry + 1'b1;
            end
            free_entries <= free_entries - {{(COUNT_W - 1) {1'b0}}, grant[client]} +
                {{(COUNT_W - 1) {1'b0}}, free_entry[client]};
            free_beats <= free_beats -
                (grant[client] ? {{(FREE_BEATS_W - BEATS_W) {1'b0}}, hold_beats_m1} + 1'b1 :
                 {FREE_BEATS_W{1'b0}}) + {{(FREE_BEATS_W - 1) {1'b0}}, free_beat[client]};
          end
        end

        assign pick_entry_bus[client*ENTRY_W+:ENTRY_W] = next_entry;
        assign pick_wptr_bus[client*ROB_ADDR_W+:ROB_ADDR_W] = alloc_ptr;
      end
    end
  endgenerate

  // Client grant
  vdl_rr_arb #(
      .N(NUM_CLIENT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (client_ok & {NUM_CLIENT{arq_in_ready}}),
      .advance    (alloc_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign alloc_valid = |grant;
  assign grant_hold = hold_data[grant_index*HOLD_W+:HOLD_W];
  assign {grant_line, grant_beats_m1, grant_first_m1, grant_cross, grant_tag} = grant_hold;
  assign grant_qpn = hold_qpn[grant_index*VDL_QPN_W+:VDL_QPN_W];
  assign grant_id = pick_id_bus[grant_index*ID_W+:ID_W];

  assign alloc_id = grant_id;
  assign alloc_entry = pick_entry_bus[grant_index*ENTRY_W+:ENTRY_W];
  assign alloc_wptr = pick_wptr_bus[grant_index*ROB_ADDR_W+:ROB_ADDR_W];
  assign alloc_beats_m1 = grant_beats_m1;
  assign alloc_qpn = grant_qpn;
  assign alloc_tag = grant_tag;
  assign alloc_stale = hold_stale[grant_index];

  // Address queue
  /* verilator lint_off PINCONNECTEMPTY */
  vdl_fifo #(
      .WIDTH (ARQ_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_arq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_valid),
      .in_ready (arq_in_ready),
      .in_data  ({grant_line, grant_beats_m1, grant_first_m1, grant_cross, grant_id}),
      .out_valid(arq_out_valid),
      .out_ready(arq_out_ready),
      .out_data (arq_out_data),
      .count    ()
  );

  // Both bursts of a request carry its ARID, so their data comes back in order. The load
  // outputs are left open because only write responses need per-burst tracking.
  vdl_dma_addr #(
      .INFO_W(1)
  ) u_ar (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (arq_out_valid),
      .cmd_ready   (arq_out_ready),
      .cmd_line    (arq_out_data[ARQ_W-1-:LINE_W]),
      .cmd_beats_m1(arq_out_data[ID_W+1+BURST_W+:BEATS_W]),
      .cmd_first_m1(arq_out_data[ID_W+1+:BURST_W]),
      .cmd_cross   (arq_out_data[ID_W]),
      .cmd_id      (arq_out_data[ID_W-1:0]),
      .cmd_info    (1'b0),
      .load_enable (1'b1),
      .load        (),
      .load_last   (),
      .load_info   (),
      .ax_valid    (ar_valid),
      .ax_ready    (ar_ready),
      .ax_addr     (ar_addr),
      .ax_len      (ar_len),
      .ax_id       (ar_id)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
