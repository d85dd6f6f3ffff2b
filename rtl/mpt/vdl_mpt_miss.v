// Translation misses: 16 waiting requests and 8 page-list line fetches.
// A request that misses waits by line tag, so any fetch of that line completes it, and a line
// already being fetched is never fetched twice. A returning line is broadcast to every waiting
// request and written into the cache in the same cycle. Requests finish in any order. The last
// 2 free fetches go only to a QP that holds none, so one QP's misses cannot take them all.
// When a stale fetch fails, its waiters that are not stale themselves go round the pipeline
// again, one at a time through the retry register, and start or join a read of their own.
module vdl_mpt_miss (
    clk,
    rst_n,
    compare_tag_a,
    compare_tag_b,
    compare_owner,
    pend_a_s4,
    pend_b_s4,
    owner_holds_s4,
    spare_one_s4,
    spare_two_s4,
    free_wait_s4,
    free_fetch_one_s4,
    free_fetch_two_s4,
    prefetch_open_s4,
    alloc_wait_s4,
    alloc_port_s4,
    alloc_tag_s4,
    alloc_inpage_s4,
    alloc_page_2m_s4,
    alloc_len0_s4,
    alloc_cross_s4,
    alloc_word_s4,
    alloc_need_b_s4,
    alloc_tag_a_s4,
    alloc_tag_b_s4,
    alloc_miss_a_s4,
    alloc_miss_b_s4,
    alloc_fetch_a_s4,
    alloc_fetch_b_s4,
    alloc_addr_a_s4,
    alloc_addr_b_s4,
    alloc_owner_s4,
    alloc_stale_s4,
    alloc_req_s4,
    bank_write_s5,
    bank_write_a_s5,
    bank_write_b_s5,
    bank_page_a_s5,
    bank_page_b_s5,
    ret_valid,
    ret_tag,
    ret_owner,
    fill_valid,
    fill_data,
    idle,
    drain_qpn,
    drain_busy,
    rsp_valid,
    rsp_taken,
    rsp_tag,
    rsp_ok,
    rsp_pa0,
    rsp_len0,
    rsp_pa1,
    pgl_valid,
    pgl_addr,
    pgl_qpn,
    pgl_stale,
    pgl_tag,
    pgl_ready,
    pgl_rd_valid,
    pgl_rd_data,
    pgl_rd_err,
    pgl_rd_tag,
    mark_valid,
    mark_qpn,
    retry_valid,
    retry_req,
    retry_stale,
    retry_taken
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = 28;
  localparam TAG_W = VDL_REGION_W + LINE_W;
  localparam NUM_WAIT = 16;
  localparam WAIT_W = 4;
  localparam NUM_FETCH = 8;
  localparam FETCH_W = 3;
  localparam [FETCH_W:0] PREFETCH_BUSY_MAX = 4;
  localparam FETCH_RESERVE = 2;
  localparam [FETCH_W:0] SPARE_ONE_BUSY_MAX = NUM_FETCH - 1 - FETCH_RESERVE;
  localparam [FETCH_W:0] SPARE_TWO_BUSY_MAX = NUM_FETCH - 2 - FETCH_RESERVE;
  localparam NUM_PORT = 2;
  localparam WORD_W = 3;
  localparam INPAGE_W = 21;
  localparam OWNER_W = VDL_QPN_W + 1;
  localparam REQ_W = 1 + VDL_TAG_W + VDL_KEY_W + VDL_PD_W + VDL_ADDR_W + VDL_DMA_LEN_W +
      VDL_ACCESS_W + VDL_QPN_W;

  input wire clk;
  input wire rst_n;

  // Pending compare, stage 3
  input wire [TAG_W-1:0] compare_tag_a;
  input wire [TAG_W-1:0] compare_tag_b;
  input wire [OWNER_W-1:0] compare_owner;
  output reg pend_a_s4;
  output reg pend_b_s4;

  // Fetches of the request's QP, and room beyond the fetches kept for other QPs
  output reg owner_holds_s4;
  output wire spare_one_s4;
  output wire spare_two_s4;

  // Room, stage 4
  output wire free_wait_s4;
  output wire free_fetch_one_s4;
  output wire free_fetch_two_s4;
  output reg prefetch_open_s4;

  // Allocation, stage 4
  input wire alloc_wait_s4;
  input wire alloc_port_s4;
  input wire [VDL_TAG_W-1:0] alloc_tag_s4;
  input wire [INPAGE_W-1:0] alloc_inpage_s4;
  input wire alloc_page_2m_s4;
  input wire [VDL_DMA_LEN_W-1:0] alloc_len0_s4;
  input wire alloc_cross_s4;
  input wire [WORD_W-1:0] alloc_word_s4;
  input wire alloc_need_b_s4;
  input wire [TAG_W-1:0] alloc_tag_a_s4;
  input wire [TAG_W-1:0] alloc_tag_b_s4;
  input wire alloc_miss_a_s4;
  input wire alloc_miss_b_s4;
  input wire alloc_fetch_a_s4;
  input wire alloc_fetch_b_s4;
  input wire [VDL_ADDR_W-1:0] alloc_addr_a_s4;
  input wire [VDL_ADDR_W-1:0] alloc_addr_b_s4;
  input wire [OWNER_W-1:0] alloc_owner_s4;
  input wire alloc_stale_s4;
  input wire [REQ_W-1:0] alloc_req_s4;

  // Cache hits for a new waiting request, stage 5
  input wire bank_write_s5;
  input wire bank_write_a_s5;
  input wire bank_write_b_s5;
  input wire [VDL_ADDR_W-1:0] bank_page_a_s5;
  input wire [VDL_ADDR_W-1:0] bank_page_b_s5;

  // Returned line
  output reg ret_valid;
  output wire [TAG_W-1:0] ret_tag;
  output wire [OWNER_W-1:0] ret_owner;
  output wire fill_valid;
  output wire [VDL_DATA_W-1:0] fill_data;
  output wire idle;

  // Line reads of one QP, either side, still to come back
  input wire [VDL_QPN_W-1:0] drain_qpn;

  // QP reset
  input wire mark_valid;
  input wire [VDL_QPN_W-1:0] mark_qpn;
  output wire drain_busy;

  // Finished requests, one per port
  output wire [NUM_PORT-1:0] rsp_valid;
  input wire [NUM_PORT-1:0] rsp_taken;
  output wire [NUM_PORT*VDL_TAG_W-1:0] rsp_tag;
  output wire [NUM_PORT-1:0] rsp_ok;
  output wire [NUM_PORT*VDL_ADDR_W-1:0] rsp_pa0;
  output wire [NUM_PORT*VDL_DMA_LEN_W-1:0] rsp_len0;
  output wire [NUM_PORT*VDL_ADDR_W-1:0] rsp_pa1;

  // Page-list reads
  output reg pgl_valid;
  output reg [VDL_ADDR_W-1:0] pgl_addr;
  output reg [VDL_QPN_W-1:0] pgl_qpn;
  output reg pgl_stale;
  output wire [VDL_TAG_W-1:0] pgl_tag;
  input wire pgl_ready;
  input wire pgl_rd_valid;
  input wire [VDL_DATA_W-1:0] pgl_rd_data;
  input wire pgl_rd_err;
  // Read tags are fetch indices, so the upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_TAG_W-1:0] pgl_rd_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Waiters of a failed stale fetch, sent round again
  output reg retry_valid;
  output wire [REQ_W-1:0] retry_req;
  output reg retry_stale;
  input wire retry_taken;

  // Waiting requests
  reg [NUM_WAIT-1:0] wait_busy;
  reg [NUM_WAIT-1:0] wait_port;
  reg [NUM_WAIT-1:0] wait_miss_a;
  reg [NUM_WAIT-1:0] wait_miss_b;
  reg [NUM_WAIT-1:0] wait_err;
  reg [NUM_WAIT-1:0] wait_page_2m;
  reg [NUM_WAIT-1:0] wait_cross;
  reg [NUM_WAIT-1:0] wait_need_b;
  reg [NUM_WAIT-1:0] wait_stale;
  reg [NUM_WAIT-1:0] wait_retry;
  reg [VDL_QPN_W-1:0] wait_qpn[0:NUM_WAIT-1];
  reg [VDL_TAG_W-1:0] wait_tag[0:NUM_WAIT-1];
  reg [INPAGE_W-1:0] wait_inpage[0:NUM_WAIT-1];
  reg [VDL_DMA_LEN_W-1:0] wait_len0[0:NUM_WAIT-1];
  reg [WORD_W-1:0] wait_word[0:NUM_WAIT-1];
  reg [TAG_W-1:0] wait_line_a[0:NUM_WAIT-1];
  reg [TAG_W-1:0] wait_line_b[0:NUM_WAIT-1];
  reg [VDL_ADDR_W-1:0] wait_page0[0:NUM_WAIT-1];
  reg [VDL_ADDR_W-1:0] wait_page1[0:NUM_WAIT-1];

  // Line fetches
  reg [NUM_FETCH-1:0] fetch_busy;
  reg [NUM_FETCH-1:0] fetch_sent;
  reg [TAG_W-1:0] fetch_line[0:NUM_FETCH-1];
  reg [VDL_ADDR_W-1:0] fetch_addr[0:NUM_FETCH-1];
  reg [OWNER_W-1:0] fetch_owner[0:NUM_FETCH-1];

  // Return stage
  reg [FETCH_W-1:0] ret_index;
  reg ret_err;
  wire ret_fail;
  wire ret_again;
  reg [VDL_DATA_W-1:0] ret_data;

  wire wait_found;
  wire [WAIT_W-1:0] wait_free_index;
  wire fetch_found_first;
  wire [FETCH_W-1:0] fetch_first;
  wire fetch_found_second;
  wire [FETCH_W-1:0] fetch_second;
  wire [NUM_FETCH-1:0] fetch_free_after_first;
  wire [FETCH_W-1:0] fetch_index_a;
  wire [FETCH_W-1:0] fetch_index_b;
  wire [NUM_FETCH-1:0] pend_match_a;
  wire [NUM_FETCH-1:0] pend_match_b;
  wire [NUM_WAIT-1:0] line_match_a;
  wire [NUM_WAIT-1:0] line_match_b;
  wire [NUM_WAIT-1:0] wait_done;
  wire [NUM_FETCH-1:0] fetch_ready;
  wire issue_found;
  wire [FETCH_W-1:0] issue_index;
  wire issue_load;
  reg [FETCH_W-1:0] pgl_index;
  reg [WAIT_W-1:0] bank_index_s5;
  wire [WORD_W-1:0] wait_word_next[0:NUM_WAIT-1];
  wire [NUM_WAIT-1:0] taken_vec;
  wire [NUM_PORT*NUM_WAIT-1:0] taken_port_vec;

  // Free entries
  vdl_pri_enc #(
      .N(NUM_WAIT),
      .IDX_W(WAIT_W)
  ) u_wait_free (
      .vec  (~wait_busy),
      .found(wait_found),
      .index(wait_free_index)
  );

  vdl_pri_enc #(
      .N(NUM_FETCH),
      .IDX_W(FETCH_W)
  ) u_fetch_first (
      .vec  (~fetch_busy),
      .found(fetch_found_first),
      .index(fetch_first)
  );

  assign fetch_free_after_first = ~fetch_busy & ~(8'd1 << fetch_first);

  vdl_pri_enc #(
      .N(NUM_FETCH),
      .IDX_W(FETCH_W)
  ) u_fetch_second (
      .vec  (fetch_free_after_first),
      .found(fetch_found_second),
      .index(fetch_second)
  );

  assign free_wait_s4 = wait_found;
  assign free_fetch_one_s4 = fetch_found_first;
  assign free_fetch_two_s4 = fetch_found_second;

  // Line B takes the second free fetch only when line A takes the first.
  assign fetch_index_a = fetch_first;
  assign fetch_index_b = alloc_fetch_a_s4 ? fetch_second : fetch_first;

  // Pending compare
  // A fetch allocated in stage 4 this cycle is not yet in the table, so it is compared as well.
  genvar entry;
  generate
    for (entry = 0; entry < NUM_FETCH; entry = entry + 1) begin : g_pend
      assign pend_match_a[entry] = fetch_busy[entry] && fetch_line[entry] == compare_tag_a;
      assign pend_match_b[entry] = fetch_busy[entry] && fetch_line[entry] == compare_tag_b;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_a_s4 <= 1'b0;
      pend_b_s4 <= 1'b0;
    end else begin
      pend_a_s4 <= |pend_match_a ||
          (alloc_fetch_a_s4 && alloc_tag_a_s4 == compare_tag_a) ||
          (alloc_fetch_b_s4 && alloc_tag_b_s4 == compare_tag_a);
      pend_b_s4 <= |pend_match_b ||
          (alloc_fetch_a_s4 && alloc_tag_a_s4 == compare_tag_b) ||
          (alloc_fetch_b_s4 && alloc_tag_b_s4 == compare_tag_b);
    end
  end

  // Fetches held by the compared request's QP, including one allocated in stage 4 this cycle
  wire [NUM_FETCH-1:0] owner_match;

  generate
    for (entry = 0; entry < NUM_FETCH; entry = entry + 1) begin : g_owner
      assign owner_match[entry] = fetch_busy[entry] && fetch_owner[entry] == compare_owner;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owner_holds_s4 <= 1'b0;
    else
      owner_holds_s4 <= |owner_match ||
          ((alloc_fetch_a_s4 || alloc_fetch_b_s4) && alloc_owner_s4 == compare_owner);
  end

  // Return stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_index <= {FETCH_W{1'b0}};
      ret_err   <= 1'b0;
    end else begin
      ret_valid <= pgl_rd_valid;
      if (pgl_rd_valid) begin
        ret_index <= pgl_rd_tag[FETCH_W-1:0];
        ret_err   <= pgl_rd_err;
      end
    end
  end

  always @(posedge clk) begin
    if (pgl_rd_valid) ret_data <= pgl_rd_data;
  end

  assign ret_tag = fetch_line[ret_index];
  assign ret_owner = fetch_owner[ret_index];
  assign fill_valid = ret_valid && !ret_err;
  assign fill_data = ret_data;

  // Fetch table
  assign fetch_ready = fetch_busy & ~fetch_sent;

  vdl_pri_enc #(
      .N(NUM_FETCH),
      .IDX_W(FETCH_W)
  ) u_issue (
      .vec  (fetch_ready),
      .found(issue_found),
      .index(issue_index)
  );

  assign issue_load = issue_found && (!pgl_valid || pgl_ready);

  // Prefetch gate
  // Next-line reads stop while more than half of the line fetches are busy, so that a burst of
  // streams entering new lines at once gets every page-list read for its demand misses. The
  // gate is a cycle late, which is harmless because allocation still checks the free fetches.
  integer busy_index;
  reg [FETCH_W:0] busy_count;

  always @(*) begin
    busy_count = {(FETCH_W + 1) {1'b0}};
    for (busy_index = 0; busy_index < NUM_FETCH; busy_index = busy_index + 1) begin
      busy_count = busy_count + {{FETCH_W{1'b0}}, fetch_busy[busy_index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_open_s4 <= 1'b0;
    end else begin
      prefetch_open_s4 <= busy_count <= PREFETCH_BUSY_MAX;
    end
  end

  assign spare_one_s4 = busy_count <= SPARE_ONE_BUSY_MAX;
  assign spare_two_s4 = busy_count <= SPARE_TWO_BUSY_MAX;

  integer index;

  // Stale fetches
  // A fetch started for a request of a connection its QP has since left is still made, because
  // requests of other QPs may wait on its line, but its read is marked so that a failure of it is
  // not reported against the QP.
  reg [NUM_FETCH-1:0] fetch_stale;
  wire [NUM_FETCH-1:0] fetch_mark;
  wire alloc_stale_now = alloc_stale_s4 ||
      (mark_valid && alloc_owner_s4[VDL_QPN_W-1:0] == mark_qpn);

  genvar mark_entry;
  generate
    for (mark_entry = 0; mark_entry < NUM_FETCH; mark_entry = mark_entry + 1) begin : g_mark
      assign fetch_mark[mark_entry] = mark_valid &&
          fetch_owner[mark_entry][VDL_QPN_W-1:0] == mark_qpn;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_stale <= {NUM_FETCH{1'b0}};
    end else begin
      fetch_stale <= fetch_stale | fetch_mark;
      if (alloc_fetch_a_s4) fetch_stale[fetch_index_a] <= alloc_stale_now;
      if (alloc_fetch_b_s4) fetch_stale[fetch_index_b] <= alloc_stale_now;
    end
  end

  // A failed read fails its waiters only when it is not stale. The mark of the same cycle
  // counts as well, because vdl_dma may already have dropped the error for it.
  assign ret_again = ret_valid && ret_err && (fetch_stale[ret_index] || fetch_mark[ret_index]);
  assign ret_fail  = ret_valid && ret_err && !ret_again;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy <= {NUM_FETCH{1'b0}};
      fetch_sent <= {NUM_FETCH{1'b0}};
    end else begin
      if (ret_valid) fetch_busy[ret_index] <= 1'b0;
      if (issue_load) fetch_sent[issue_index] <= 1'b1;
      if (alloc_fetch_a_s4) begin
        fetch_busy[fetch_index_a] <= 1'b1;
        fetch_sent[fetch_index_a] <= 1'b0;
      end
      if (alloc_fetch_b_s4) begin
        fetch_busy[fetch_index_b] <= 1'b1;
        fetch_sent[fetch_index_b] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_FETCH; index = index + 1) begin
      if (alloc_fetch_a_s4 && {29'd0, fetch_index_a} == index) begin
        fetch_line[index]  <= alloc_tag_a_s4;
        fetch_addr[index]  <= alloc_addr_a_s4;
        fetch_owner[index] <= alloc_owner_s4;
      end
      if (alloc_fetch_b_s4 && {29'd0, fetch_index_b} == index) begin
        fetch_line[index]  <= alloc_tag_b_s4;
        fetch_addr[index]  <= alloc_addr_b_s4;
        fetch_owner[index] <= alloc_owner_s4;
      end
    end
  end

  // Read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgl_valid <= 1'b0;
      pgl_addr  <= {VDL_ADDR_W{1'b0}};
      pgl_qpn   <= {VDL_QPN_W{1'b0}};
      pgl_stale <= 1'b0;
      pgl_index <= {FETCH_W{1'b0}};
    end else if (!pgl_valid || pgl_ready) begin
      pgl_valid <= issue_found;
      if (issue_found) begin
        pgl_addr  <= fetch_addr[issue_index];
        pgl_qpn   <= fetch_owner[issue_index][VDL_QPN_W-1:0];
        pgl_stale <= fetch_stale[issue_index] || fetch_mark[issue_index];
        pgl_index <= issue_index;
      end
    end else if (mark_valid && pgl_qpn == mark_qpn) begin
      pgl_stale <= 1'b1;
    end
  end

  assign pgl_tag = {{(VDL_TAG_W - FETCH_W) {1'b0}}, pgl_index};

  // Waiting requests
  // A waiter of a left connection is not sent round, because its own reads would be stale as
  // well and a page list that keeps failing would send it round for ever. Its requester drops
  // the failed answer.
  wire [NUM_WAIT-1:0] wait_lines_in;
  wire [NUM_WAIT-1:0] wait_again;
  wire [NUM_WAIT-1:0] wait_mark;

  generate
    for (entry = 0; entry < NUM_WAIT; entry = entry + 1) begin : g_wait
      assign line_match_a[entry] = wait_miss_a[entry] && wait_line_a[entry] == ret_tag;
      assign line_match_b[entry] = wait_miss_b[entry] && wait_line_b[entry] == ret_tag;
      assign wait_lines_in[entry] = wait_busy[entry] && !wait_miss_a[entry] && !wait_miss_b[entry];
      assign wait_again[entry] = wait_lines_in[entry] && wait_retry[entry] && !wait_err[entry] &&
          !wait_stale[entry];
      assign wait_done[entry] = wait_lines_in[entry] && !wait_again[entry];
      assign wait_mark[entry] = mark_valid && wait_busy[entry] && wait_qpn[entry] == mark_qpn;
      assign wait_word_next[entry] = wait_word[entry] + 1'b1;
    end
  endgenerate

  // Retry register
  // A waiter leaves its entry when it is picked, and its request is read from the store into
  // the retry register, which stage 0 takes after a replay and before a new request.
  wire again_found;
  wire [WAIT_W-1:0] again_index;
  wire again_pick;
  reg retry_read;
  reg [VDL_QPN_W-1:0] retry_qpn;

  vdl_pri_enc #(
      .N(NUM_WAIT),
      .IDX_W(WAIT_W)
  ) u_again (
      .vec  (wait_again),
      .found(again_found),
      .index(again_index)
  );

  assign again_pick = again_found && !retry_read && !retry_valid;

  vdl_ram_1r1w #(
      .WIDTH (REQ_W),
      .DEPTH (NUM_WAIT),
      .ADDR_W(WAIT_W)
  ) u_wait_req (
      .clk    (clk),
      .wr_en  (alloc_wait_s4),
      .wr_addr(wait_free_index),
      .wr_data(alloc_req_s4),
      .rd_en  (again_pick),
      .rd_addr(again_index),
      .rd_data(retry_req)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_read  <= 1'b0;
      retry_valid <= 1'b0;
      retry_stale <= 1'b0;
      retry_qpn   <= {VDL_QPN_W{1'b0}};
    end else begin
      retry_read <= again_pick;
      if (retry_read) retry_valid <= 1'b1;
      else if (retry_taken) retry_valid <= 1'b0;
      if (again_pick) begin
        retry_stale <= wait_mark[again_index];
        retry_qpn   <= wait_qpn[again_index];
      end else if (mark_valid && retry_qpn == mark_qpn) begin
        retry_stale <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_index_s5 <= {WAIT_W{1'b0}};
    else if (alloc_wait_s4) bank_index_s5 <= wait_free_index;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_busy   <= {NUM_WAIT{1'b0}};
      wait_miss_a <= {NUM_WAIT{1'b0}};
      wait_miss_b <= {NUM_WAIT{1'b0}};
      wait_err    <= {NUM_WAIT{1'b0}};
      wait_retry  <= {NUM_WAIT{1'b0}};
      wait_stale  <= {NUM_WAIT{1'b0}};
    end else begin
      wait_busy  <= wait_busy & ~taken_vec;
      wait_stale <= wait_stale | wait_mark;
      if (again_pick) wait_busy[again_index] <= 1'b0;
      for (index = 0; index < NUM_WAIT; index = index + 1) begin
        if (ret_valid && line_match_a[index]) begin
          wait_miss_a[index] <= 1'b0;
          if (ret_fail) wait_err[index] <= 1'b1;
          if (ret_again) wait_retry[index] <= 1'b1;
        end
        if (ret_valid && line_match_b[index]) begin
          wait_miss_b[index] <= 1'b0;
          if (ret_fail) wait_err[index] <= 1'b1;
          if (ret_again) wait_retry[index] <= 1'b1;
        end
      end
      if (alloc_wait_s4) begin
        wait_busy[wait_free_index]   <= 1'b1;
        wait_miss_a[wait_free_index] <= alloc_miss_a_s4;
        wait_miss_b[wait_free_index] <= alloc_miss_b_s4;
        wait_err[wait_free_index]    <= 1'b0;
        wait_retry[wait_free_index]  <= 1'b0;
        wait_stale[wait_free_index]  <= alloc_stale_now;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < NUM_WAIT; index = index + 1) begin
      if (ret_valid && line_match_a[index]) begin
        wait_page0[index] <= ret_data[wait_word[index]*VDL_ADDR_W+:VDL_ADDR_W];
        if (wait_cross[index] && !wait_need_b[index])
          wait_page1[index] <= ret_data[wait_word_next[index]*VDL_ADDR_W+:VDL_ADDR_W];
      end
      if (ret_valid && line_match_b[index]) wait_page1[index] <= ret_data[VDL_ADDR_W-1:0];
      if (bank_write_s5 && {28'd0, bank_index_s5} == index) begin
        if (bank_write_a_s5) wait_page0[index] <= bank_page_a_s5;
        if (bank_write_b_s5) wait_page1[index] <= bank_page_b_s5;
      end
      if (alloc_wait_s4 && {28'd0, wait_free_index} == index) begin
        wait_port[index]    <= alloc_port_s4;
        wait_tag[index]     <= alloc_tag_s4;
        wait_inpage[index]  <= alloc_inpage_s4;
        wait_page_2m[index] <= alloc_page_2m_s4;
        wait_len0[index]    <= alloc_len0_s4;
        wait_cross[index]   <= alloc_cross_s4;
        wait_word[index]    <= alloc_word_s4;
        wait_need_b[index]  <= alloc_need_b_s4;
        wait_line_a[index]  <= alloc_tag_a_s4;
        wait_line_b[index]  <= alloc_tag_b_s4;
        wait_qpn[index]     <= alloc_owner_s4[VDL_QPN_W-1:0];
      end
    end
  end

  // Response per port
  genvar port;
  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      wire [NUM_WAIT-1:0] port_done;
      wire [WAIT_W-1:0] done_index;
      // Page-list entries are page aligned, so their offset bits are ignored.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VDL_ADDR_W-1:0] page0;
      wire [VDL_ADDR_W-1:0] page1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [INPAGE_W-1:0] inpage;
      wire page_2m;

      for (entry = 0; entry < NUM_WAIT; entry = entry + 1) begin : g_sel
        assign port_done[entry] = wait_done[entry] && wait_port[entry] == port;
      end

      vdl_pri_enc #(
          .N(NUM_WAIT),
          .IDX_W(WAIT_W)
      ) u_done (
          .vec  (port_done),
          .found(rsp_valid[port]),
          .index(done_index)
      );

      assign taken_port_vec[port*NUM_WAIT+:NUM_WAIT] =
          rsp_taken[port] ? {{(NUM_WAIT - 1) {1'b0}}, 1'b1} << done_index : {NUM_WAIT{1'b0}};

      assign page0 = wait_page0[done_index];
      assign page1 = wait_page1[done_index];
      assign inpage = wait_inpage[done_index];
      assign page_2m = wait_page_2m[done_index];

      assign rsp_tag[port*VDL_TAG_W+:VDL_TAG_W] = wait_tag[done_index];
      assign rsp_ok[port] = !wait_err[done_index] && !wait_retry[done_index];
      assign rsp_len0[port*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] = wait_len0[done_index];
      assign rsp_pa0[port*VDL_ADDR_W+:VDL_ADDR_W] = page_2m ?
          {page0[VDL_ADDR_W-1:21], inpage} : {page0[VDL_ADDR_W-1:12], inpage[11:0]};
      assign rsp_pa1[port*VDL_ADDR_W+:VDL_ADDR_W] = !wait_cross[done_index] ? {VDL_ADDR_W{1'b0}} :
          page_2m ? {page1[VDL_ADDR_W-1:21], 21'd0} : {page1[VDL_ADDR_W-1:12], 12'd0};
    end
  endgenerate

  assign taken_vec = taken_port_vec[NUM_WAIT-1:0] | taken_port_vec[2*NUM_WAIT-1:NUM_WAIT];

  assign idle = wait_busy == {NUM_WAIT{1'b0}} && fetch_busy == {NUM_FETCH{1'b0}} && !ret_valid &&
      !retry_read && !retry_valid;

  // Drain query
  // A fetch is busy from its allocation until the cycle after its line has come back, so the
  // query never misses a read that is out. It compares flops only.
  wire [NUM_FETCH-1:0] drain_match;

  generate
    for (entry = 0; entry < NUM_FETCH; entry = entry + 1) begin : g_drain
      assign drain_match[entry] = fetch_busy[entry] &&
          fetch_owner[entry][VDL_QPN_W-1:0] == drain_qpn;
    end
  endgenerate

  assign drain_busy = |drain_match;

endmodule
