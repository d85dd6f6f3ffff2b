// Read order, ARID and quota check around the read side of vdl_dma, at two ARIDs and eight
// buffer beats per client. Clients 0 and 1 return in request order with four entries each,
// and clients 2 and 3 by tag with two one-beat entries each.
module dma_read_check (
    clk,
    rst_n,
    ar_ready,
    r_valid,
    r_id,
    r_resp,
    req_valid,
    req_addr,
    req_len,
    req_tag,
    rd_ready,
    err_ready,
    track_client,
    track_request
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"

  localparam CLIENTS = 4;
  localparam LINE_W = 16;
  localparam REACH_W = LINE_W + 6;
  localparam ID_W = VDL_AXI_ID_W;
  localparam IDS = 8;
  localparam ROB_ADDR_W = 10;
  localparam [CLIENTS*ID_W-1:0] ID_BASE = {6'd6, 6'd4, 6'd2, 6'd0};
  localparam [CLIENTS*7-1:0] ID_COUNT = {7'd2, 7'd2, 7'd2, 7'd2};
  localparam [CLIENTS*7-1:0] ENTRY_BASE = {7'd10, 7'd8, 7'd4, 7'd0};
  localparam [CLIENTS*7-1:0] ENTRY_COUNT = {7'd2, 7'd2, 7'd4, 7'd4};
  localparam [CLIENTS-1:0] BY_TAG = 4'b1100;
  localparam [CLIENTS*ROB_ADDR_W-1:0] ROB_BASE = {10'd24, 10'd16, 10'd8, 10'd0};
  localparam [CLIENTS*11-1:0] ROB_SIZE = {11'd8, 11'd8, 11'd8, 11'd8};
  // Requests held from AR to the client port: the entries, and for a by-tag client also the
  // four-beat output queue, because its entry is freed as the beat is read out
  localparam ORDER_HELD = 4;
  localparam TAG_HELD = 2 + 4;
  localparam RING = 8;

  input logic clk;
  input logic rst_n;
  input logic ar_ready;
  input logic r_valid;
  input logic [ID_W-1:0] r_id;
  input logic [1:0] r_resp;
  input logic [CLIENTS-1:0] req_valid;
  input logic [CLIENTS*REACH_W-1:0] req_addr;
  input logic [CLIENTS*VDL_DMA_LEN_W-1:0] req_len;
  input logic [CLIENTS*VDL_TAG_W-1:0] req_tag;
  input logic [CLIENTS-1:0] rd_ready;
  input logic err_ready;
  input logic [1:0] track_client;
  input logic [2:0] track_request;

  logic [CLIENTS*VDL_ADDR_W-1:0] client_addr;
  logic [CLIENTS-1:0] req_ready;
  logic alloc_valid;
  logic [ID_W-1:0] alloc_id;
  logic [6:0] alloc_entry;
  logic [ROB_ADDR_W-1:0] alloc_wptr;
  logic [6:0] alloc_beats_m1;
  logic [VDL_QPN_W-1:0] alloc_qpn;
  logic [VDL_TAG_W-1:0] alloc_tag;
  logic alloc_stale;
  logic [CLIENTS-1:0] free_beat;
  logic [CLIENTS-1:0] free_entry;
  logic [CLIENTS*7-1:0] free_slot;
  logic free_id_valid;
  logic [ID_W-1:0] free_id;
  logic ar_valid;
  logic [VDL_ADDR_W-1:0] ar_addr;
  logic [VDL_AXI_LEN_W-1:0] ar_len;
  logic [ID_W-1:0] ar_id;
  logic r_ready;
  logic [VDL_DATA_W-1:0] r_data;
  logic [CLIENTS-1:0] rd_valid;
  logic [CLIENTS*VDL_DATA_W-1:0] rd_data;
  logic [CLIENTS-1:0] rd_first;
  logic [CLIENTS-1:0] rd_last;
  logic [CLIENTS-1:0] rd_err;
  logic [CLIENTS*VDL_TAG_W-1:0] rd_tag;

  // Addresses reach the low 4 MB only, and read data carry just the line number, so the
  // upper bits are constant and drop out of the model.
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      client_addr[client*VDL_ADDR_W+:VDL_ADDR_W] = VDL_ADDR_W'(req_addr[client*REACH_W+:REACH_W]);
    end
  end

  // Connected as in vdl_dma
  /* verilator lint_off PINCONNECTEMPTY */
  vdl_dma_rd #(
      .ID_BASE    (ID_BASE),
      .ID_COUNT   (ID_COUNT),
      .ENTRY_BASE (ENTRY_BASE),
      .ENTRY_COUNT(ENTRY_COUNT),
      .BY_TAG     (BY_TAG),
      .ROB_BASE   (ROB_BASE),
      .ROB_SIZE   (ROB_SIZE)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_addr      (client_addr),
      .req_len       (req_len),
      .req_qpn       ('0),
      .req_tag       (req_tag),
      .req_stale     ('0),
      .alloc_valid   (alloc_valid),
      .alloc_id      (alloc_id),
      .alloc_entry   (alloc_entry),
      .alloc_wptr    (alloc_wptr),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_qpn     (alloc_qpn),
      .alloc_tag     (alloc_tag),
      .alloc_stale   (alloc_stale),
      .free_beat     (free_beat),
      .free_entry    (free_entry),
      .free_slot     (free_slot),
      .free_id_valid (free_id_valid),
      .free_id       (free_id),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar_addr       (ar_addr),
      .ar_len        (ar_len),
      .ar_id         (ar_id),
      .mark_valid    (1'b0),
      .mark_qpn      ('0)
  );

  vdl_dma_rob #(
      .ID_BASE    (ID_BASE),
      .ENTRY_BASE (ENTRY_BASE),
      .ENTRY_COUNT(ENTRY_COUNT),
      .BY_TAG     (BY_TAG),
      .ROB_BASE   (ROB_BASE),
      .ROB_SIZE   (ROB_SIZE)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_id      (alloc_id),
      .alloc_entry   (alloc_entry),
      .alloc_wptr    (alloc_wptr),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_qpn     (alloc_qpn),
      .alloc_tag     (alloc_tag),
      .alloc_stale   (alloc_stale),
      .free_beat     (free_beat),
      .free_entry    (free_entry),
      .free_slot     (free_slot),
      .free_id_valid (free_id_valid),
      .free_id       (free_id),
      .r_valid       (r_valid),
      .r_ready       (r_ready),
      .r_id          (r_id),
      .r_data        (r_data),
      .r_resp        (r_resp),
      .r_last        (1'b0),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .rd_first      (rd_first),
      .rd_last       (rd_last),
      .rd_err        (rd_err),
      .rd_tag        (rd_tag),
      .err_valid     (),
      .err_ready     (err_ready),
      .err_qpn       (),
      .mark_valid    (1'b0),
      .mark_qpn      ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beats of one read request, as the unit counts them
  function automatic [6:0] beats_of(input logic [REACH_W-1:0] addr,
                                    input logic [VDL_DMA_LEN_W-1:0] len);
    logic [VDL_DMA_LEN_W-1:0] end_offset;
    end_offset = {1'b0, addr[11:0]} + len - 1'b1;
    beats_of = end_offset[12:6] - {1'b0, addr[11:6]} + 1'b1;
  endfunction

  function automatic logic [1:0] client_of(input logic [ID_W-1:0] id);
    client_of = 2'd0;
    for (int client = 1; client < CLIENTS; client++) begin
      if (id >= ID_BASE[client*ID_W+:ID_W]) client_of = client[1:0];
    end
  endfunction

  // Memory model
  // Beat k of an ARID is the line after beat k-1. An ARID carries one request at a time, and
  // the two bursts of a request are contiguous, so that holds across its second burst too.
  logic              ar_fire;
  logic              r_fire;
  logic [LINE_W-1:0] ar_line;
  logic [       7:0] ar_beats;
  logic [LINE_W-1:0] id_line         [0:IDS-1];
  logic [       7:0] id_left         [0:IDS-1];
  logic [LINE_W-1:0] ar_id_line;
  logic [       7:0] ar_id_left;
  logic [LINE_W-1:0] r_id_line;
  logic [       7:0] r_id_left;
  logic              ar_renews;
  logic              last_ar_valid;
  logic [  ID_W-1:0] last_ar_id;

  assign ar_fire    = ar_valid && ar_ready;
  assign r_fire     = r_valid && r_ready;
  assign ar_line    = ar_addr[6+:LINE_W];
  assign ar_beats   = ar_len + 1'b1;
  assign ar_id_line = id_line[ar_id[2:0]];
  assign ar_id_left = id_left[ar_id[2:0]];
  assign r_id_line  = id_line[r_id[2:0]];
  assign r_id_left  = id_left[r_id[2:0]];
  assign r_data     = VDL_DATA_W'(r_id_line);
  assign ar_renews  = ar_id_left == 0 || (r_fire && r_id == ar_id && r_id_left == 8'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        id_line[id] <= '0;
        id_left[id] <= '0;
      end
      last_ar_valid <= 1'b0;
      last_ar_id    <= '0;
    end else begin
      if (r_fire) begin
        id_line[r_id[2:0]] <= r_id_line + 1'b1;
        id_left[r_id[2:0]] <= r_id_left - 1'b1;
      end
      if (ar_fire) begin
        if (ar_renews) begin
          id_line[ar_id[2:0]] <= ar_line;
          id_left[ar_id[2:0]] <= ar_beats;
        end else begin
          id_left[ar_id[2:0]] <= ar_id_left + ar_beats - 8'(r_fire && r_id == ar_id);
        end
        last_ar_valid <= 1'b1;
        last_ar_id    <= ar_id;
      end
    end
  end

  // The second burst of a request follows its first at once, from the 4 KB boundary on.
  logic ar_second;

  assign ar_second = last_ar_valid && last_ar_id == ar_id && ar_addr[11:0] == 12'd0 &&
      ar_line == ar_id_line + LINE_W'(ar_id_left);

  // Tags and beats held per client, from the AR channel to the client port
  logic [CLIENTS-1:0][3:0] requests_out;
  logic [CLIENTS-1:0][4:0] beats_out;
  logic [CLIENTS-1:0]      rd_fire;
  logic [CLIENTS-1:0]      req_fire;

  assign rd_fire  = rd_valid & rd_ready;
  assign req_fire = req_valid & req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_out <= '0;
      beats_out    <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        requests_out[client] <= requests_out[client] +
            4'(ar_fire && !ar_second && client_of(ar_id) == client) -
            4'(rd_fire[client] && rd_last[client]);
        beats_out[client] <= beats_out[client] +
            (ar_fire && client_of(ar_id) == client ? 5'(ar_beats) : 5'd0) - 5'(rd_fire[client]);
      end
    end
  end

  // Line bits of each client's data
  logic [CLIENTS-1:0][LINE_W-1:0] rd_lines;

  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      rd_lines[client] = rd_data[client*VDL_DATA_W+:LINE_W];
    end
  end

  // Tracked request
  // One request of one client is chosen by number. For an in-order client it must be the
  // same-numbered request that comes back to that client, and for a by-tag client, which tags
  // each request with its number, the return with that tag. Either way it must come with its
  // own lines in order, its own tag and nothing more, and only once. The counts stop at 31, so
  // a long run tracks one request only.
  logic [              4:0] issued;
  logic [              4:0] returned;
  logic                     tracked_seen;
  logic [       LINE_W-1:0] tracked_line;
  logic [              6:0] tracked_beats;
  logic [    VDL_TAG_W-1:0] tracked_tag;
  logic [              6:0] beat_index;
  logic [              1:0] tracked_returns;
  logic                     tracked_beat;
  logic                     track_fire;
  logic                     track_rd_fire;
  logic [       LINE_W-1:0] track_rd_line;
  logic [    VDL_TAG_W-1:0] track_rd_tag;
  logic [      REACH_W-1:0] track_req_addr;
  logic [VDL_DMA_LEN_W-1:0] track_req_len;

  assign track_fire     = req_fire[track_client];
  assign track_rd_fire  = rd_fire[track_client];
  assign track_rd_line  = rd_lines[track_client];
  assign track_rd_tag   = rd_tag[track_client*VDL_TAG_W+:VDL_TAG_W];
  assign track_req_addr = req_addr[track_client*REACH_W+:REACH_W];
  assign track_req_len  = req_len[track_client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued        <= '0;
      returned      <= '0;
      tracked_seen  <= 1'b0;
      tracked_line  <= '0;
      tracked_beats <= '0;
      tracked_tag   <= '0;
      beat_index    <= '0;
      tracked_returns <= '0;
    end else begin
      if (tracked_beat && rd_last[track_client] && tracked_returns != 2'd3)
        tracked_returns <= tracked_returns + 1'b1;
      if (track_fire) begin
        if (issued != '1) issued <= issued + 1'b1;
        if (issued == 5'(track_request) && !tracked_seen) begin
          tracked_seen  <= 1'b1;
          tracked_line  <= track_req_addr[6+:LINE_W];
          tracked_beats <= beats_of(track_req_addr, track_req_len);
          tracked_tag   <= req_tag[track_client*VDL_TAG_W+:VDL_TAG_W];
        end
      end
      if (track_rd_fire) begin
        if (rd_last[track_client]) begin
          if (returned != '1) returned <= returned + 1'b1;
          beat_index <= '0;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
    end
  end

  assign tracked_beat = track_rd_fire && (BY_TAG[track_client] ?
      track_rd_tag == VDL_TAG_W'(track_request) : returned == 5'(track_request));

`ifdef FORMAL
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Tracked client and request are fixed for the run
  logic [1:0] track_client_first;
  logic [2:0] track_request_first;

  always_ff @(posedge clk) begin
    track_client_first  <= track_client;
    track_request_first <= track_request;
  end

  always_comb begin
    if (started) begin
      assume (track_client == track_client_first && track_request == track_request_first);
    end
  end

  // Buffer model
  // The buffer read data are cut, and only the line bits are kept. They are written and read
  // as the RAM does, with the old word on a read of the entry written in the same cycle.
  logic [    LINE_W-1:0] rob_line      [0:RING*CLIENTS-1];
  logic [    LINE_W-1:0] rob_read_line;
  logic [ROB_ADDR_W-1:0] rob_read_addr;
  logic [ROB_ADDR_W-1:0] rob_write_addr;

  assign rob_read_addr  = u_rob.rptr_bus[u_rob.ret_index*ROB_ADDR_W+:ROB_ADDR_W];
  assign rob_write_addr = u_rob.write_addr;

  always_ff @(posedge clk) begin
    if (u_rob.r_valid_s0) rob_line[rob_write_addr[4:0]] <= u_rob.r_data_s0[LINE_W-1:0];
    if (u_rob.ret_valid) rob_read_line <= rob_line[rob_read_addr[4:0]];
  end

  always_comb assume (u_rob.rob_rd_data[LINE_W-1:0] == rob_read_line);

  // Requests of at most 256 bytes, so every one fits a ring
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      assume (req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] != 0);
      assume (req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] <= 13'd256);
    end
  end

  // By-tag clients read one line per request and tag it with its number.
  always_comb begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (BY_TAG[client]) begin
        assume ({7'd0, req_addr[client*REACH_W+:6]} +
                req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] <= 13'd64);
      end
    end
    if (BY_TAG[track_client] && issued != '1) begin
      assume (req_tag[track_client*VDL_TAG_W+:VDL_TAG_W] == VDL_TAG_W'(issued));
    end
  end

  // Memory: data only for ARIDs with beats due
  always_comb if (r_valid) assume (r_id < IDS && r_id_left != 0);

  a_arid_range :
  assert property (@(posedge clk) !rst_n || !ar_valid || ar_id < IDS);

  a_ring_addresses :
  assert property (@(posedge clk) !rst_n ||
      (rob_read_addr < RING * CLIENTS && rob_write_addr < RING * CLIENTS));

  a_arid_free :
  assert property (@(posedge clk) !rst_n || !ar_fire || ar_renews || ar_second);

  a_quota :
  assert property (@(posedge clk) !rst_n ||
      (requests_out[0] <= ORDER_HELD && beats_out[0] <= RING && requests_out[1] <= ORDER_HELD &&
       beats_out[1] <= RING && requests_out[2] <= TAG_HELD && beats_out[2] <= TAG_HELD &&
       requests_out[3] <= TAG_HELD && beats_out[3] <= TAG_HELD));

  a_tracked_once :
  assert property (@(posedge clk) !rst_n || tracked_returns <= 2'd1);

  a_tracked_issued :
  assert property (@(posedge clk) !rst_n || !tracked_beat || tracked_seen);

  a_tracked_line :
  assert property (@(posedge clk) !rst_n || !tracked_beat ||
      track_rd_line == tracked_line + LINE_W'(beat_index));

  a_tracked_first :
  assert property (@(posedge clk) !rst_n || !tracked_beat ||
      rd_first[track_client] == (beat_index == 0));

  a_tracked_last :
  assert property (@(posedge clk) !rst_n || !tracked_beat ||
      rd_last[track_client] == (beat_index == tracked_beats - 1'b1));

  a_tracked_tag :
  assert property (@(posedge clk) !rst_n || !tracked_beat || track_rd_tag == tracked_tag);
`endif

endmodule
