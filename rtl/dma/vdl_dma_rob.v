// Read reorder buffer and return to the four read clients.
// R beats are written at the reorder-buffer address their ARID was given at issue, so data of
// different ARIDs may arrive in any order, and the ARID is freed by the last beat of its read.
// Each read owns a return entry until the beat is read out again. An in-order client returns
// its entries in ring order, a by-tag client returns any complete entry, and in both cases a
// request goes out only once all its beats are in, so an error can be flagged on every beat.
module vdl_dma_rob #(
    parameter [ 4*6-1:0] ID_BASE     = 24'd0,
    parameter [ 4*7-1:0] ENTRY_BASE  = 28'd0,
    parameter [ 4*7-1:0] ENTRY_COUNT = 28'd0,
    parameter [     3:0] BY_TAG      = 4'd0,
    parameter [4*10-1:0] ROB_BASE    = 40'd0,
    parameter [4*11-1:0] ROB_SIZE    = 44'd0
) (
    clk,
    rst_n,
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
    r_valid,
    r_ready,
    r_id,
    r_data,
    r_resp,
    r_last,
    rd_valid,
    rd_ready,
    rd_data,
    rd_first,
    rd_last,
    rd_err,
    rd_tag,
    err_valid,
    err_ready,
    err_qpn,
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
  localparam BEATS_W = 7;
  localparam ROB_ADDR_W = 10;
  localparam ROB_DEPTH = 1024;
  localparam SIZE_W = 11;
  localparam COUNT_W = 7;
  localparam ENTRY_W = 7;
  localparam NUM_ENTRY = 1 << ENTRY_W;
  localparam ID_W = VDL_AXI_ID_W;
  localparam NUM_ID = 1 << ID_W;
  localparam OUT_W = VDL_DATA_W + 3 + VDL_TAG_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_ADDR_W = 2;
  localparam ERR_DEPTH = 8;
  localparam ERR_ADDR_W = 3;

  input wire clk;
  input wire rst_n;

  input wire alloc_valid;
  input wire [ID_W-1:0] alloc_id;
  input wire [ENTRY_W-1:0] alloc_entry;
  input wire [ROB_ADDR_W-1:0] alloc_wptr;
  input wire [BEATS_W-1:0] alloc_beats_m1;
  input wire [VDL_QPN_W-1:0] alloc_qpn;
  input wire [VDL_TAG_W-1:0] alloc_tag;
  input wire alloc_stale;

  output wire [NUM_CLIENT-1:0] free_beat;
  output wire [NUM_CLIENT-1:0] free_entry;
  output wire [NUM_CLIENT*ENTRY_W-1:0] free_slot;
  output wire free_id_valid;
  output wire [ID_W-1:0] free_id;

  input wire r_valid;
  output reg r_ready;
  input wire [ID_W-1:0] r_id;
  input wire [VDL_DATA_W-1:0] r_data;
  // OKAY and EXOKAY both count as success, and the burst length is known from the request.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] r_resp;
  input wire r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [NUM_CLIENT-1:0] rd_valid;
  input wire [NUM_CLIENT-1:0] rd_ready;
  output wire [NUM_CLIENT*VDL_DATA_W-1:0] rd_data;
  output wire [NUM_CLIENT-1:0] rd_first;
  output wire [NUM_CLIENT-1:0] rd_last;
  output wire [NUM_CLIENT-1:0] rd_err;
  output wire [NUM_CLIENT*VDL_TAG_W-1:0] rd_tag;

  output wire err_valid;
  input wire err_ready;
  output wire [VDL_QPN_W-1:0] err_qpn;

  // QP reset
  input wire mark_valid;
  input wire [VDL_QPN_W-1:0] mark_qpn;

  // ARID table, held from issue to the last beat
  reg [ROB_ADDR_W-1:0] id_wptr[0:NUM_ID-1];
  reg [BEATS_W-1:0] id_left[0:NUM_ID-1];
  reg [VDL_QPN_W-1:0] id_qpn[0:NUM_ID-1];
  reg [ENTRY_W-1:0] id_entry[0:NUM_ID-1];
  reg [NUM_ID-1:0] id_err;
  reg [NUM_ID-1:0] id_stale;
  wire [NUM_ID-1:0] id_mark;

  // Return entries, held from issue to the read of the last beat
  reg [BEATS_W-1:0] entry_beats_m1[0:NUM_ENTRY-1];
  reg [VDL_TAG_W-1:0] entry_tag[0:NUM_ENTRY-1];
  reg [NUM_ENTRY-1:0] entry_done;
  reg [NUM_ENTRY-1:0] entry_err;

  reg r_valid_s0;
  reg [ID_W-1:0] r_id_s0;
  reg r_err_s0;
  reg [VDL_DATA_W-1:0] r_data_s0;
  wire r_take;
  wire [ROB_ADDR_W-1:0] write_addr;
  wire [ROB_ADDR_W-1:0] write_addr_next;
  reg [ROB_ADDR_W-1:0] ring_first;
  reg [ROB_ADDR_W-1:0] ring_last;
  wire write_final;
  wire write_err;
  wire [ENTRY_W-1:0] write_entry;

  wire err_push;
  wire [ENTRY_W-1:0] err_entry;
  wire err_head_valid;
  wire err_head_stale;
  wire err_pop;
  // Queue full flags are only checked by the bound checker, because the R flow control and the
  // output credits keep both queues from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire err_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERR_ADDR_W:0] err_count;

  wire [NUM_CLIENT-1:0] ret_ok;
  wire [NUM_CLIENT-1:0] ret_grant;
  wire [CLIENT_W-1:0] ret_index;
  wire ret_valid;
  wire [NUM_CLIENT*ENTRY_W-1:0] head_bus;
  wire [NUM_CLIENT*ROB_ADDR_W-1:0] rptr_bus;
  wire [NUM_CLIENT-1:0] head_first;
  wire [NUM_CLIENT-1:0] head_last;
  wire [ENTRY_W-1:0] ret_entry;
  wire ret_last;
  wire [VDL_DATA_W-1:0] rob_rd_data;

  reg p1_valid;
  reg [CLIENT_W-1:0] p1_client;
  reg p1_first;
  reg p1_last;
  reg p1_err;
  reg [VDL_TAG_W-1:0] p1_tag;

  integer id;
  integer entry;
  integer client_index;

  // R input
  assign r_take = r_valid && r_ready;

  // Each accepted beat can finish a request and queue one error, so R stops while the error
  // queue could not take every beat already accepted plus one more.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready    <= 1'b0;
      r_valid_s0 <= 1'b0;
      r_id_s0    <= {ID_W{1'b0}};
      r_err_s0   <= 1'b0;
    end else begin
      r_ready <= {1'b0, err_count} + {{ERR_ADDR_W{1'b0}}, r_valid_s0} +
          {{ERR_ADDR_W{1'b0}}, r_take} + 1'b1 <= ERR_DEPTH;
      r_valid_s0 <= r_take;
      if (r_take) begin
        r_id_s0  <= r_id;
        r_err_s0 <= r_resp[1];
      end
    end
  end

  always @(posedge clk) begin
    if (r_take) r_data_s0 <= r_data;
  end

  // Buffer write
  always @(*) begin
    ring_first = ROB_BASE[0+:ROB_ADDR_W];
    ring_last  = ROB_BASE[0+:ROB_ADDR_W] + ROB_SIZE[0+:ROB_ADDR_W] - 1'b1;
    // ARID ranges rise with the client number.
    for (client_index = 1; client_index < NUM_CLIENT; client_index = client_index + 1) begin
      if (r_id_s0 >= ID_BASE[client_index*ID_W+:ID_W]) begin
        ring_first = ROB_BASE[client_index*ROB_ADDR_W+:ROB_ADDR_W];
        ring_last = ROB_BASE[client_index*ROB_ADDR_W+:ROB_ADDR_W] +
            ROB_SIZE[client_index*SIZE_W+:ROB_ADDR_W] - 1'b1;
      end
    end
  end

  assign write_addr = id_wptr[r_id_s0];
  assign write_addr_next = write_addr == ring_last ? ring_first : write_addr + 1'b1;
  assign write_final = id_left[r_id_s0] == {BEATS_W{1'b0}};
  assign write_err = id_err[r_id_s0] || r_err_s0;
  assign write_entry = id_entry[r_id_s0];

  vdl_ram_1r1w #(
      .WIDTH (VDL_DATA_W),
      .DEPTH (ROB_DEPTH),
      .ADDR_W(ROB_ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (r_valid_s0),
      .wr_addr(write_addr),
      .wr_data(r_data_s0),
      .rd_en  (ret_valid),
      .rd_addr(rptr_bus[ret_index*ROB_ADDR_W+:ROB_ADDR_W]),
      .rd_data(rob_rd_data)
  );

  // The last beat frees the ARID at once. Its entry keeps the request until the return.
  assign free_id_valid = r_valid_s0 && write_final;
  assign free_id = r_id_s0;

  // ARID table update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (id = 0; id < NUM_ID; id = id + 1) begin
        id_wptr[id]  <= {ROB_ADDR_W{1'b0}};
        id_left[id]  <= {BEATS_W{1'b0}};
        id_qpn[id]   <= {VDL_QPN_W{1'b0}};
        id_entry[id] <= {ENTRY_W{1'b0}};
      end
      id_err   <= {NUM_ID{1'b0}};
      id_stale <= {NUM_ID{1'b0}};
    end else begin
      id_stale <= id_stale | id_mark;
      if (alloc_valid) begin
        id_wptr[alloc_id]  <= alloc_wptr;
        id_left[alloc_id]  <= alloc_beats_m1;
        id_qpn[alloc_id]   <= alloc_qpn;
        id_entry[alloc_id] <= alloc_entry;
        id_err[alloc_id]   <= 1'b0;
        id_stale[alloc_id] <= alloc_stale || (mark_valid && alloc_qpn == mark_qpn);
      end
      if (r_valid_s0) begin
        id_wptr[r_id_s0] <= write_addr_next;
        id_left[r_id_s0] <= id_left[r_id_s0] - 1'b1;
        if (r_err_s0) id_err[r_id_s0] <= 1'b1;
      end
    end
  end

  // Stale reads
  // A QP reset marks every read of the QP between issue and its last beat. Free ARIDs are
  // compared too, and the grant that takes one again writes its flag.
  genvar mark_id;
  generate
    for (mark_id = 0; mark_id < NUM_ID; mark_id = mark_id + 1) begin : g_mark
      assign id_mark[mark_id] = mark_valid && id_qpn[mark_id] == mark_qpn;
    end
  endgenerate

  // Entry table update
  // An entry is handed out again only after its last beat was read, so a new grant never
  // meets a completion or a return of the same entry. A failed request is complete only once
  // its error request has left for the context, so a QP cannot drain with it still queued here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < NUM_ENTRY; entry = entry + 1) begin
        entry_beats_m1[entry] <= {BEATS_W{1'b0}};
        entry_tag[entry]      <= {VDL_TAG_W{1'b0}};
      end
      entry_done <= {NUM_ENTRY{1'b0}};
      entry_err  <= {NUM_ENTRY{1'b0}};
    end else begin
      if (alloc_valid) begin
        entry_beats_m1[alloc_entry] <= alloc_beats_m1;
        entry_tag[alloc_entry]      <= alloc_tag;
        entry_err[alloc_entry]      <= 1'b0;
      end
      if (r_valid_s0 && write_final && write_err) entry_err[write_entry] <= 1'b1;
      if (r_valid_s0 && write_final && !write_err) entry_done[write_entry] <= 1'b1;
      if (err_pop) entry_done[err_entry] <= 1'b1;
      if (ret_valid && ret_last) entry_done[ret_entry] <= 1'b0;
    end
  end

  // Error queue
  // The error of a read whose QP was reset since its issue belongs to the old connection. It
  // leaves the queue without a request to the context, and its read then returns as failed.
  assign err_push = r_valid_s0 && write_final && write_err;

  vdl_fifo_mark #(
      .WIDTH (ENTRY_W),
      .QPN_W (VDL_QPN_W),
      .DEPTH (ERR_DEPTH),
      .ADDR_W(ERR_ADDR_W)
  ) u_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (err_push),
      .in_ready  (err_in_ready),
      .in_data   (write_entry),
      .in_qpn    (id_qpn[r_id_s0]),
      .in_stale  (id_stale[r_id_s0]),
      .out_valid (err_head_valid),
      .out_ready (err_ready || err_head_stale),
      .out_data  (err_entry),
      .out_qpn   (err_qpn),
      .out_stale (err_head_stale),
      .count     (err_count),
      .mark_valid(mark_valid),
      .mark_qpn  (mark_qpn)
  );

  assign err_valid = err_head_valid && !err_head_stale;
  assign err_pop   = err_head_valid && (err_ready || err_head_stale);

  // Per-client return
  genvar client;
  generate
    for (client = 0; client < NUM_CLIENT; client = client + 1) begin : g_client
      localparam [ENTRY_W-1:0] FIRST_ENTRY = ENTRY_BASE[client*ENTRY_W+:ENTRY_W];
      localparam [COUNT_W-1:0] ENTRIES = ENTRY_COUNT[client*COUNT_W+:COUNT_W];
      localparam [ROB_ADDR_W-1:0] RING_BASE = ROB_BASE[client*ROB_ADDR_W+:ROB_ADDR_W];

      wire out_push;
      /* verilator lint_off UNUSEDSIGNAL */
      wire out_in_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [OUT_ADDR_W:0] out_count;
      wire [OUT_W-1:0] out_data;
      wire in_flight;
      wire out_room;

      // Output queue credit
      assign in_flight = p1_valid && p1_client == client;
      assign out_room  = out_count + {{OUT_ADDR_W{1'b0}}, in_flight} < OUT_DEPTH;

      if (BY_TAG[client]) begin : g_tag
        // Any complete entry
        // The search starts past the entry returned last, so a busy low entry cannot keep
        // a complete higher one waiting.
        localparam SLOT_W = $clog2(ENTRIES);

        reg [SLOT_W-1:0] pick_start;
        wire pick_found;
        wire [SLOT_W-1:0] pick_index;

        vdl_find_next #(
            .N    (ENTRIES),
            .IDX_W(SLOT_W)
        ) u_pick (
            .vec  (entry_done[FIRST_ENTRY+:ENTRIES]),
            .start(pick_start),
            .found(pick_found),
            .index(pick_index)
        );

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) pick_start <= {SLOT_W{1'b0}};
          else if (ret_grant[client]) pick_start <= pick_index + 1'b1;
        end

        assign ret_ok[client] = pick_found && out_room;
        assign head_first[client] = 1'b1;
        assign head_last[client] = 1'b1;
        assign head_bus[client*ENTRY_W+:ENTRY_W] =
            FIRST_ENTRY + {{(ENTRY_W - SLOT_W) {1'b0}}, pick_index};
        assign rptr_bus[client*ROB_ADDR_W+:ROB_ADDR_W] =
            RING_BASE + {{(ROB_ADDR_W - SLOT_W) {1'b0}}, pick_index};

        // The entry and its beat are free once read, and the output queue credit bounds what
        // is held beyond the entries.
        assign free_entry[client] = ret_grant[client];
        assign free_slot[client*ENTRY_W+:ENTRY_W] = {{(ENTRY_W - SLOT_W) {1'b0}}, pick_index};
        assign free_beat[client] = 1'b0;
      end else begin : g_order
        // Oldest entry, beat by beat
        localparam [ENTRY_W-1:0] LAST_ENTRY = FIRST_ENTRY + ENTRIES[ENTRY_W-1:0] - 1'b1;
        localparam [ROB_ADDR_W-1:0] RING_LAST =
            RING_BASE + ROB_SIZE[client*SIZE_W+:ROB_ADDR_W] - 1'b1;

        reg [ENTRY_W-1:0] head;
        reg [BEATS_W-1:0] beat;
        reg [ROB_ADDR_W-1:0] rptr;

        assign ret_ok[client] = entry_done[head] && out_room;
        assign head_first[client] = beat == {BEATS_W{1'b0}};
        assign head_last[client] = beat == entry_beats_m1[head];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            head <= FIRST_ENTRY;
            beat <= {BEATS_W{1'b0}};
            rptr <= RING_BASE;
          end else if (ret_grant[client]) begin
            rptr <= rptr == RING_LAST ? RING_BASE : rptr + 1'b1;
            if (head_last[client]) begin
              head <= head == LAST_ENTRY ? FIRST_ENTRY : head + 1'b1;
              beat <= {BEATS_W{1'b0}};
            end else begin
              beat <= beat + 1'b1;
            end
          end
        end

        assign head_bus[client*ENTRY_W+:ENTRY_W] = head;
        assign rptr_bus[client*ROB_ADDR_W+:ROB_ADDR_W] = rptr;

        // Quota is given back as the client takes each beat, so a client never holds more
        // than its quota between the AR channel and its own port.
        assign free_beat[client] = rd_valid[client] && rd_ready[client];
        assign free_entry[client] = free_beat[client] && rd_last[client];
        assign free_slot[client*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end

      // Output queue
      assign out_push = p1_valid && p1_client == client;

      vdl_fifo #(
          .WIDTH (OUT_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_out (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (out_push),
          .in_ready (out_in_ready),
          .in_data  ({rob_rd_data, p1_first, p1_last, p1_err, p1_tag}),
          .out_valid(rd_valid[client]),
          .out_ready(rd_ready[client]),
          .out_data (out_data),
          .count    (out_count)
      );

      // Outputs are zero while not valid, reset included.
      assign rd_data[client*VDL_DATA_W+:VDL_DATA_W] =
          out_data[OUT_W-1-:VDL_DATA_W] & {VDL_DATA_W{rd_valid[client]}};
      assign rd_first[client] = out_data[VDL_TAG_W+2] && rd_valid[client];
      assign rd_last[client] = out_data[VDL_TAG_W+1] && rd_valid[client];
      assign rd_err[client] = out_data[VDL_TAG_W] && rd_valid[client];
      assign rd_tag[client*VDL_TAG_W+:VDL_TAG_W] =
          out_data[VDL_TAG_W-1:0] & {VDL_TAG_W{rd_valid[client]}};
    end
  endgenerate

  // Return grant
  vdl_rr_arb #(
      .N(NUM_CLIENT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ret_ok),
      .advance    (ret_valid),
      .grant      (ret_grant),
      .grant_index(ret_index)
  );

  assign ret_valid = |ret_ok;
  assign ret_entry = head_bus[ret_index*ENTRY_W+:ENTRY_W];
  assign ret_last  = head_last[ret_index];

  // Read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid  <= 1'b0;
      p1_client <= {CLIENT_W{1'b0}};
      p1_first  <= 1'b0;
      p1_last   <= 1'b0;
      p1_err    <= 1'b0;
      p1_tag    <= {VDL_TAG_W{1'b0}};
    end else begin
      p1_valid <= ret_valid;
      if (ret_valid) begin
        p1_client <= ret_index;
        p1_first  <= head_first[ret_index];
        p1_last   <= ret_last;
        p1_err    <= entry_err[ret_entry];
        p1_tag    <= entry_tag[ret_entry];
      end
    end
  end

endmodule
