// Memory protection and translation for the transmit and receive paths.
// One request a cycle from either port reads its region, is checked for key, PD, rights and
// bounds, and is translated to at most two physical segments. Page-list regions look up a
// 64-line cache and the requesting QP's own pair of lines, and a request that misses both
// waits in vdl_mpt_miss without holding up later requests, so responses can leave out of
// request order. A region command first drains every request and fetch, then writes the
// entry and drops the region's cached lines and every QP's lines. It completes once every
// vdl_rxo slot answered before the write has been freed and its placement writes are done, and
// vdl_sq has no payload read left that was translated before the write.
module vdl_mpt (
    clk,
    rst_n,
    host_mpt_wr_valid,
    host_mpt_wr_arg,
    mpt_host_wr_done,
    mpt_host_wr_status,
    mpt_host_hit_count,
    mpt_host_miss_count,
    mpt_dma_pgl_valid,
    mpt_dma_pgl_addr,
    mpt_dma_pgl_len,
    mpt_dma_pgl_qpn,
    mpt_dma_pgl_stale,
    mpt_dma_pgl_tag,
    dma_mpt_pgl_ready,
    dma_mpt_pgl_rd_valid,
    dma_mpt_pgl_rd_data,
    dma_mpt_pgl_rd_first,
    dma_mpt_pgl_rd_last,
    dma_mpt_pgl_rd_err,
    dma_mpt_pgl_rd_tag,
    mpt_dma_pgl_rd_ready,
    sq_mpt_req_valid,
    sq_mpt_req_key,
    sq_mpt_req_pd,
    sq_mpt_req_va,
    sq_mpt_req_len,
    sq_mpt_req_access,
    sq_mpt_req_tag,
    sq_mpt_req_qpn,
    mpt_sq_req_ready,
    mpt_sq_rsp_valid,
    mpt_sq_rsp_tag,
    mpt_sq_rsp_ok,
    mpt_sq_rsp_status,
    mpt_sq_rsp_pa0,
    mpt_sq_rsp_len0,
    mpt_sq_rsp_pa1,
    mpt_sq_epoch,
    sq_mpt_old_busy,
    rxo_mpt_req_valid,
    rxo_mpt_req_key,
    rxo_mpt_req_pd,
    rxo_mpt_req_va,
    rxo_mpt_req_len,
    rxo_mpt_req_access,
    rxo_mpt_req_tag,
    rxo_mpt_req_qpn,
    mpt_rxo_req_ready,
    mpt_rxo_rsp_valid,
    mpt_rxo_rsp_tag,
    mpt_rxo_rsp_ok,
    mpt_rxo_rsp_status,
    mpt_rxo_rsp_pa0,
    mpt_rxo_rsp_len0,
    mpt_rxo_rsp_pa1,
    rxo_mpt_free_valid,
    rxo_mpt_free_tag,
    rxo_mpt_fence,
    dma_wr_done_seq,
    ctx_mpt_drain_qpn,
    mpt_ctx_drain_busy,
    host_qp_wr_valid,
    host_qp_wr_qpn,
    host_qp_wr_mask,
    host_qp_wr_arg
);

  // Shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Region command
  input wire host_mpt_wr_valid;
  input wire [VDL_WR_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_mpt_wr_arg;
  output wire mpt_host_wr_done;
  output wire [VDL_CST_W-1:0] mpt_host_wr_status;

  // Page-list translation counts
  output reg [VDL_AXIL_DATA_W-1:0] mpt_host_hit_count;
  output reg [VDL_AXIL_DATA_W-1:0] mpt_host_miss_count;

  // Page-list reads
  output wire mpt_dma_pgl_valid;
  output wire [VDL_ADDR_W-1:0] mpt_dma_pgl_addr;
  output wire [VDL_DMA_LEN_W-1:0] mpt_dma_pgl_len;
  output wire [VDL_QPN_W-1:0] mpt_dma_pgl_qpn;
  output wire mpt_dma_pgl_stale;
  output wire [VDL_TAG_W-1:0] mpt_dma_pgl_tag;
  input wire dma_mpt_pgl_ready;
  input wire dma_mpt_pgl_rd_valid;
  input wire [VDL_DATA_W-1:0] dma_mpt_pgl_rd_data;
  input wire dma_mpt_pgl_rd_first;
  input wire dma_mpt_pgl_rd_last;
  input wire dma_mpt_pgl_rd_err;
  input wire [VDL_TAG_W-1:0] dma_mpt_pgl_rd_tag;
  output wire mpt_dma_pgl_rd_ready;

  // Translation for sq
  input wire sq_mpt_req_valid;
  input wire [VDL_KEY_W-1:0] sq_mpt_req_key;
  input wire [VDL_PD_W-1:0] sq_mpt_req_pd;
  input wire [VDL_ADDR_W-1:0] sq_mpt_req_va;
  input wire [VDL_DMA_LEN_W-1:0] sq_mpt_req_len;
  input wire [VDL_ACCESS_W-1:0] sq_mpt_req_access;
  input wire [VDL_TAG_W-1:0] sq_mpt_req_tag;
  input wire [VDL_QPN_W-1:0] sq_mpt_req_qpn;
  output wire mpt_sq_req_ready;
  output wire mpt_sq_rsp_valid;
  output wire [VDL_TAG_W-1:0] mpt_sq_rsp_tag;
  output wire mpt_sq_rsp_ok;
  output wire [VDL_ST_W-1:0] mpt_sq_rsp_status;
  output wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa0;
  output wire [VDL_DMA_LEN_W-1:0] mpt_sq_rsp_len0;
  output wire [VDL_ADDR_W-1:0] mpt_sq_rsp_pa1;

  // Prepared packets of sq that may still read through an old entry
  output wire mpt_sq_epoch;
  input wire sq_mpt_old_busy;

  // Translation for rxo
  input wire rxo_mpt_req_valid;
  input wire [VDL_KEY_W-1:0] rxo_mpt_req_key;
  input wire [VDL_PD_W-1:0] rxo_mpt_req_pd;
  input wire [VDL_ADDR_W-1:0] rxo_mpt_req_va;
  input wire [VDL_DMA_LEN_W-1:0] rxo_mpt_req_len;
  input wire [VDL_ACCESS_W-1:0] rxo_mpt_req_access;
  input wire [VDL_TAG_W-1:0] rxo_mpt_req_tag;
  input wire [VDL_QPN_W-1:0] rxo_mpt_req_qpn;
  output wire mpt_rxo_req_ready;
  output wire mpt_rxo_rsp_valid;
  output wire [VDL_TAG_W-1:0] mpt_rxo_rsp_tag;
  output wire mpt_rxo_rsp_ok;
  output wire [VDL_ST_W-1:0] mpt_rxo_rsp_status;
  output wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa0;
  output wire [VDL_DMA_LEN_W-1:0] mpt_rxo_rsp_len0;
  output wire [VDL_ADDR_W-1:0] mpt_rxo_rsp_pa1;

  // Translations held by rxo slots, and the placement writes behind them
  input wire rxo_mpt_free_valid;
  // vdl_rxo tags are slot numbers below 16.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_TAG_W-1:0] rxo_mpt_free_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VDL_WSEQ_W-1:0] rxo_mpt_fence;
  input wire [VDL_WSEQ_W-1:0] dma_wr_done_seq;

  // Page-list line reads of a QP in ERROR, which keep its drained flag low
  input wire [VDL_QPN_W-1:0] ctx_mpt_drain_qpn;
  output wire mpt_ctx_drain_busy;

  // QP table writes
  input wire host_qp_wr_valid;
  input wire [VDL_QPN_W-1:0] host_qp_wr_qpn;
  input wire [VDL_MQ_MASK_W-1:0] host_qp_wr_mask;
  // Only the state word of a table write matters here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_CMD_NUM_ARG*VDL_AXIL_DATA_W-1:0] host_qp_wr_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Region entry
  localparam RG_KEY_LSB = 0;
  localparam RG_PD_LSB = 32;
  localparam RG_RIGHTS_LSB = 48;
  localparam RG_VALID = 52;
  localparam RG_PAGE_2M = 53;
  localparam RG_CONTIG = 54;
  localparam RG_BASE_LSB = 55;
  localparam RG_LEN_LSB = 119;
  localparam RG_PHYS_LSB = 183;
  localparam RG_LAST_LSB = 247;
  localparam RG_W = 275;

  localparam LINE_W = 28;
  localparam TAG_W = VDL_REGION_W + LINE_W;
  localparam PAGE_INDEX_W = 31;
  localparam INPAGE_W = 21;
  localparam PAGE_SIZE_W = 22;
  localparam WORD_W = 3;
  localparam WAY_W = 6;
  localparam OWNER_W = VDL_QPN_W + 1;
  localparam NUM_RXO_TAG = 16;
  localparam RXO_TAG_W = 4;
  localparam NUM_PORT = 2;
  localparam PORT_SQ = 1'b0;
  localparam PORT_RXO = 1'b1;
  localparam [VDL_DMA_LEN_W-1:0] MAX_LEN = 13'd4096;
  localparam [VDL_DMA_LEN_W-1:0] LINE_BYTES = 13'd64;

  // Request fields carried down the pipeline, so a request can be replayed from stage 4
  localparam RQ_PORT = 0;
  localparam RQ_TAG_LSB = 1;
  localparam RQ_KEY_LSB = RQ_TAG_LSB + VDL_TAG_W;
  localparam RQ_PD_LSB = RQ_KEY_LSB + VDL_KEY_W;
  localparam RQ_VA_LSB = RQ_PD_LSB + VDL_PD_W;
  localparam RQ_LEN_LSB = RQ_VA_LSB + VDL_ADDR_W;
  localparam RQ_ACCESS_LSB = RQ_LEN_LSB + VDL_DMA_LEN_W;
  localparam RQ_QPN_LSB = RQ_ACCESS_LSB + VDL_ACCESS_W;
  localparam RQ_W = RQ_QPN_LSB + VDL_QPN_W;

  // Command states
  localparam CMD_W = 4;
  localparam CMD_IDLE = 4'd0;
  localparam CMD_DRAIN = 4'd1;
  localparam CMD_SUM = 4'd2;
  localparam CMD_LAST = 4'd3;
  localparam CMD_SHIFT = 4'd4;
  localparam CMD_PAGES = 4'd5;
  localparam CMD_WRITE = 4'd6;
  localparam CMD_SLOTS = 4'd7;
  localparam CMD_FENCE = 4'd8;
  localparam CMD_CARRY = 4'd9;
  localparam HALF_ADDR_W = VDL_ADDR_W / 2;

  // Init sweep
  reg sweep_done;
  reg [VDL_REGION_W-1:0] sweep_addr;

  // Command
  reg [CMD_W-1:0] cmd_state;
  reg [VDL_ADDR_W:0] cmd_sum;
  reg cmd_borrow;
  // The upper bits of the PD and rights words are reserved, and the stored last line drops
  // the word index.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VDL_WR_NUM_ARG*VDL_AXIL_DATA_W-1:0] cmd_arg;
  reg [VDL_ADDR_W-1:0] cmd_pages;
  /* verilator lint_on UNUSEDSIGNAL */
  reg cmd_done;
  reg [VDL_CST_W-1:0] cmd_status;
  reg [VDL_WSEQ_W-1:0] cmd_fence;
  wire [VDL_WSEQ_W-1:0] fence_gap;
  wire fence_passed;

  // Region epoch, and the epoch each rxo slot was answered in
  reg epoch;
  reg [NUM_RXO_TAG-1:0] slot_held;
  reg [NUM_RXO_TAG-1:0] slot_epoch;
  wire [NUM_RXO_TAG-1:0] epoch_vec;
  wire old_held;
  reg [2:0] settle;
  wire [VDL_REGION_W-1:0] cmd_index;
  wire [VDL_KEY_W-1:0] cmd_key;
  wire [VDL_ADDR_W-1:0] cmd_va;
  wire [VDL_ADDR_W-1:0] cmd_len;
  wire [VDL_ADDR_W-1:0] cmd_phys;
  wire [VDL_AXIL_DATA_W-1:0] cmd_mode;
  wire [VDL_AXIL_DATA_W-1:0] cmd_index_word;
  reg [VDL_ADDR_W-1:0] cmd_last;
  reg [VDL_ADDR_W-1:0] cmd_last_page;
  wire [VDL_ADDR_W-1:0] cmd_first_page;
  wire cmd_bad;
  wire cmd_write;
  wire [RG_W-1:0] cmd_entry;

  // Region RAM
  wire ram_wr_en;
  wire [VDL_REGION_W-1:0] ram_wr_addr;
  wire [RG_W-1:0] ram_wr_data;
  wire [RG_W-1:0] region_s1;

  // Stage 0
  reg replay_valid;
  reg [RQ_W-1:0] replay_req;
  reg last_grant;
  wire accept_open;
  wire [NUM_PORT-1:0] done_block;
  wire eligible_sq;
  wire eligible_rxo;
  wire grant_sq;
  wire grant_rxo;
  wire issue_s0;
  wire [RQ_W-1:0] req_s0;
  wire retry_valid;
  wire [RQ_W-1:0] retry_req;
  wire retry_stale;
  wire retry_s0;

  // Stage 1
  reg v_s1;
  reg [RQ_W-1:0] req_s1;
  wire [VDL_KEY_W-1:0] key_s1;
  wire [VDL_PD_W-1:0] pd_s1;
  wire [VDL_ADDR_W-1:0] va_s1;
  wire [VDL_DMA_LEN_W-1:0] len_s1;
  wire [VDL_ACCESS_W-1:0] access_s1;
  wire page_2m_s1;
  wire [VDL_ADDR_W-1:0] base_s1;
  wire [VDL_ADDR_W:0] off_s1;
  wire [PAGE_INDEX_W-1:0] va_page_s1;
  wire [PAGE_INDEX_W-1:0] base_page_s1;
  wire [INPAGE_W-1:0] inpage_s1;
  wire [PAGE_SIZE_W-1:0] inpage_end_s1;
  wire [PAGE_SIZE_W-1:0] page_size_s1;
  wire check_ok_s1;

  // Stage 2
  reg v_s2;
  reg [RQ_W-1:0] req_s2;
  reg check_ok_s2;
  reg below_s2;
  reg [VDL_ADDR_W-1:0] off_s2;
  reg [PAGE_INDEX_W-1:0] page_index_s2;
  reg [INPAGE_W-1:0] inpage_s2;
  reg cross_s2;
  reg page_2m_s2;
  reg contig_s2;
  reg [VDL_ADDR_W-1:0] reg_len_s2;
  reg [VDL_ADDR_W-1:0] phys_s2;
  reg [LINE_W-1:0] last_line_s2;
  wire [VDL_ADDR_W:0] rem_s2;
  wire [PAGE_SIZE_W-1:0] page_size_s2;
  // The first segment is shorter than the request whenever it is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAGE_SIZE_W-1:0] first_len_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 3
  reg v_s3;
  reg [RQ_W-1:0] req_s3;
  reg check_ok_s3;
  reg below_s3;
  reg above_s3;
  reg [VDL_ADDR_W-1:0] rem_s3;
  reg [VDL_ADDR_W-1:0] pa_contig_s3;
  reg [VDL_ADDR_W-1:0] line_addr_a_s3;
  reg [LINE_W-1:0] line_a_s3;
  reg [LINE_W-1:0] line_b_s3;
  reg [WORD_W-1:0] word_s3;
  reg [INPAGE_W-1:0] inpage_s3;
  reg cross_s3;
  reg page_2m_s3;
  reg contig_s3;
  reg [VDL_DMA_LEN_W-1:0] len0_s3;
  reg [LINE_W-1:0] last_line_s3;
  reg [VDL_REGION_W-1:0] region_s3;
  wire [VDL_DMA_LEN_W-1:0] len_s3;
  wire in_bounds_s3;
  wire ok_s3;
  wire [TAG_W-1:0] tag_a_s3;
  wire [TAG_W-1:0] tag_b_s3;
  wire race_s3;

  // Stage 4
  reg v_s4;
  reg [RQ_W-1:0] req_s4;
  reg ok_s4;
  reg remote_s4;
  reg [VDL_ADDR_W-1:0] pa_contig_s4;
  reg [VDL_ADDR_W-1:0] line_addr_a_s4;
  reg [VDL_ADDR_W-1:0] line_addr_b_s4;
  reg [TAG_W-1:0] tag_a_s4;
  reg [TAG_W-1:0] tag_b_s4;
  reg [WORD_W-1:0] word_s4;
  reg [INPAGE_W-1:0] inpage_s4;
  reg cross_s4;
  reg page_2m_s4;
  reg contig_s4;
  reg [VDL_DMA_LEN_W-1:0] len0_s4;
  reg next_in_region_s4;
  reg race_early_s4;
  reg zero_s4;
  wire hit_a_s4;
  wire [WAY_W-1:0] way_a_s4;
  wire hit_b_s4;
  wire [WAY_W-1:0] way_b_s4;
  wire line_hit_a_s4;
  wire line_hit_b_s4;
  wire [VDL_ADDR_W-1:0] line_page_a_s4;
  wire [VDL_ADDR_W-1:0] line_page_b_s4;
  wire any_hit_a_s4;
  wire any_hit_b_s4;
  wire pend_a_s4;
  wire owner_holds_s4;
  wire spare_one_s4;
  wire spare_two_s4;
  wire pend_b_s4;
  wire free_wait_s4;
  wire free_fetch_one_s4;
  wire free_fetch_two_s4;
  wire prefetch_open_s4;
  wire page_list_s4;
  wire need_b_s4;
  wire miss_a_s4;
  wire miss_b_s4;
  wire demand_s4;
  wire race_s4;
  wire new_a_s4;
  wire new_b_s4;
  wire room_s4;
  wire replay_s4;
  wire alloc_wait_s4;
  wire prefetch_s4;
  wire alloc_fetch_a_s4;
  wire alloc_fetch_b_s4;
  wire read_s4;
  wire respond_s4;
  wire hit_event_s4;

  // Stage 5
  reg v_s5;
  reg port_s5;
  reg [VDL_TAG_W-1:0] tag_s5;
  reg ok_s5;
  reg remote_s5;
  reg contig_s5;
  reg zero_s5;
  reg page_2m_s5;
  reg cross_s5;
  reg [INPAGE_W-1:0] inpage_s5;
  reg [VDL_ADDR_W-1:0] pa_contig_s5;
  reg [VDL_DMA_LEN_W-1:0] len0_s5;
  reg bank_write_s5;
  reg bank_write_a_s5;
  reg bank_write_b_s5;
  reg use_line_a_s5;
  reg use_line_b_s5;
  reg [VDL_ADDR_W-1:0] line_page_a_s5;
  reg [VDL_ADDR_W-1:0] line_page_b_s5;
  wire [VDL_ADDR_W-1:0] cache_page_a_s5;
  wire [VDL_ADDR_W-1:0] cache_page_b_s5;
  wire [VDL_ADDR_W-1:0] page_a_s5;
  wire [VDL_ADDR_W-1:0] page_b_s5;
  wire [VDL_ST_W-1:0] status_s5;
  wire [VDL_ADDR_W-1:0] pa0_s5;
  wire [VDL_ADDR_W-1:0] pa1_s5;

  // Misses
  wire miss_ret_valid;
  wire [TAG_W-1:0] miss_ret_tag;
  wire [OWNER_W-1:0] miss_ret_owner;
  wire fill_valid;
  wire [VDL_DATA_W-1:0] fill_data;
  wire miss_idle;
  wire [NUM_PORT-1:0] miss_rsp_valid;
  wire [NUM_PORT-1:0] miss_rsp_taken;
  wire [NUM_PORT*VDL_TAG_W-1:0] miss_rsp_tag;
  wire [NUM_PORT-1:0] miss_rsp_ok;
  wire [NUM_PORT*VDL_ADDR_W-1:0] miss_rsp_pa0;
  wire [NUM_PORT*VDL_DMA_LEN_W-1:0] miss_rsp_len0;
  wire [NUM_PORT*VDL_ADDR_W-1:0] miss_rsp_pa1;
  wire [NUM_PORT-1:0] pipe_rsp;
  wire pipeline_empty;
  wire inval_valid;

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done <= 1'b0;
      sweep_addr <= {VDL_REGION_W{1'b0}};
    end else if (!sweep_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) sweep_done <= 1'b1;
    end
  end

  // Command fields
  assign cmd_index_word = cmd_arg[VDL_WR_ARG_INDEX*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  assign cmd_index = cmd_index_word[VDL_REGION_W-1:0];
  assign cmd_key = cmd_arg[VDL_WR_ARG_KEY*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];
  assign cmd_va = {
    cmd_arg[VDL_WR_ARG_VA_HI*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W],
    cmd_arg[VDL_WR_ARG_VA_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W]
  };
  assign cmd_len = {
    cmd_arg[VDL_WR_ARG_LEN_HI*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W],
    cmd_arg[VDL_WR_ARG_LEN_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W]
  };
  assign cmd_phys = {
    cmd_arg[VDL_WR_ARG_PHYS_HI*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W],
    cmd_arg[VDL_WR_ARG_PHYS_LO*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W]
  };
  assign cmd_mode = cmd_arg[VDL_WR_ARG_MODE*VDL_AXIL_DATA_W+:VDL_AXIL_DATA_W];

  // Page count of a page-list region
  // The end address, its last byte, the last page and the page count are registered in turn,
  // so each 64-bit carry chain has a cycle to itself.
  assign cmd_first_page = cmd_mode[VDL_REGION_PAGE_2M] ? cmd_va >> 21 : cmd_va >> 12;

  // A valid region must name its own slot, must not wrap the address space, and a page list
  // must be line aligned and short enough for the cache tag.
  assign cmd_bad = cmd_index_word[VDL_AXIL_DATA_W-1:VDL_REGION_W] != 0 ||
      (cmd_mode[VDL_REGION_VALID] && (cmd_key[VDL_REGION_W-1:0] != cmd_index ||
       cmd_sum[VDL_ADDR_W] ||
       (!cmd_mode[VDL_REGION_CONTIGUOUS] &&
        (cmd_phys[5:0] != 6'd0 || cmd_pages[VDL_ADDR_W-1:PAGE_INDEX_W] != 0))));

  assign cmd_entry[RG_KEY_LSB+:VDL_KEY_W] = cmd_key;
  assign cmd_entry[RG_PD_LSB+:VDL_PD_W] = cmd_arg[VDL_WR_ARG_PD*VDL_AXIL_DATA_W+:VDL_PD_W];
  assign cmd_entry[RG_RIGHTS_LSB+:VDL_ACCESS_W] =
      cmd_arg[VDL_WR_ARG_RIGHTS*VDL_AXIL_DATA_W+:VDL_ACCESS_W];
  assign cmd_entry[RG_VALID] = cmd_mode[VDL_REGION_VALID];
  assign cmd_entry[RG_PAGE_2M] = cmd_mode[VDL_REGION_PAGE_2M];
  assign cmd_entry[RG_CONTIG] = cmd_mode[VDL_REGION_CONTIGUOUS];
  assign cmd_entry[RG_BASE_LSB+:VDL_ADDR_W] = cmd_va;
  assign cmd_entry[RG_LEN_LSB+:VDL_ADDR_W] = cmd_len;
  assign cmd_entry[RG_PHYS_LSB+:VDL_ADDR_W] = cmd_phys;
  assign cmd_entry[RG_LAST_LSB+:LINE_W] = cmd_pages[PAGE_INDEX_W-1:WORD_W];

  assign pipeline_empty = !v_s1 && !v_s2 && !v_s3 && !v_s4 && !replay_valid && miss_idle;
  assign cmd_write = cmd_state == CMD_WRITE && !cmd_bad;
  assign inval_valid = cmd_write;

  // Old translations still in use
  // A rewrite flips the epoch. vdl_rxo frees a slot only after its placement writes were
  // accepted, so once no slot of the old epoch is held, the newest placement write then is
  // the last one that can use the old entry.
  assign epoch_vec = {NUM_RXO_TAG{epoch}};
  assign old_held = |(slot_held & (slot_epoch ^ epoch_vec));
  assign mpt_sq_epoch = epoch;

  // vdl_sq sees the flip and reports its old-epoch work through three registers, so we look at
  // sq_mpt_old_busy only from the sixth cycle after the flip.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= 3'd0;
    end else if (cmd_write) begin
      settle <= 3'd5;
    end else if (settle != 3'd0) begin
      settle <= settle - 1'b1;
    end
  end
  assign fence_gap = dma_wr_done_seq - cmd_fence - 1'b1;
  assign fence_passed = !fence_gap[VDL_WSEQ_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= 1'b0;
      slot_held <= {NUM_RXO_TAG{1'b0}};
      slot_epoch <= {NUM_RXO_TAG{1'b0}};
    end else begin
      if (cmd_write) epoch <= !epoch;
      if (rxo_mpt_free_valid) slot_held[rxo_mpt_free_tag[RXO_TAG_W-1:0]] <= 1'b0;
      if (mpt_rxo_rsp_valid) begin
        slot_held[mpt_rxo_rsp_tag[RXO_TAG_W-1:0]]  <= 1'b1;
        slot_epoch[mpt_rxo_rsp_tag[RXO_TAG_W-1:0]] <= epoch;
      end
    end
  end

  // Command sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state  <= CMD_IDLE;
      cmd_sum    <= {(VDL_ADDR_W + 1) {1'b0}};
      cmd_pages  <= {VDL_ADDR_W{1'b0}};
      cmd_done   <= 1'b0;
      cmd_status <= VDL_CST_OK;
      cmd_fence  <= {VDL_WSEQ_W{1'b0}};
      cmd_last <= {VDL_ADDR_W{1'b0}};
      cmd_borrow <= 1'b0;
      cmd_last_page <= {VDL_ADDR_W{1'b0}};
    end else begin
      cmd_done <= 1'b0;
      case (cmd_state)
        CMD_IDLE:  if (host_mpt_wr_valid) cmd_state <= CMD_DRAIN;
        CMD_DRAIN: if (sweep_done && pipeline_empty) cmd_state <= CMD_SUM;
        CMD_SUM: begin
          cmd_sum   <= {1'b0, cmd_va} + {1'b0, cmd_len};
          cmd_state <= CMD_LAST;
        end
        // The last byte address is taken one half at a time, because a 64-bit decrement
        // does not fit in one cycle.
        CMD_LAST: begin
          cmd_last[HALF_ADDR_W-1:0] <= cmd_sum[HALF_ADDR_W-1:0] - 1'b1;
          cmd_borrow <= cmd_sum[HALF_ADDR_W-1:0] == {HALF_ADDR_W{1'b0}};
          cmd_state <= CMD_CARRY;
        end
        CMD_CARRY: begin
          cmd_last[VDL_ADDR_W-1:HALF_ADDR_W] <= cmd_sum[VDL_ADDR_W-1:HALF_ADDR_W] -
              {{(HALF_ADDR_W - 1) {1'b0}}, cmd_borrow};
          cmd_state <= CMD_SHIFT;
        end
        CMD_SHIFT: begin
          cmd_last_page <= cmd_mode[VDL_REGION_PAGE_2M] ? cmd_last >> 21 : cmd_last >> 12;
          cmd_state <= CMD_PAGES;
        end
        CMD_PAGES: begin
          cmd_pages <= cmd_len == 0 ? {VDL_ADDR_W{1'b0}} : cmd_last_page - cmd_first_page;
          cmd_state <= CMD_WRITE;
        end
        CMD_WRITE: begin
          if (cmd_bad) begin
            cmd_done   <= 1'b1;
            cmd_status <= VDL_CST_BAD_ARG;
            cmd_state  <= CMD_IDLE;
          end else begin
            cmd_state <= CMD_SLOTS;
          end
        end
        CMD_SLOTS: begin
          if (!old_held && settle == 3'd0 && !sq_mpt_old_busy) begin
            cmd_fence <= rxo_mpt_fence;
            cmd_state <= CMD_FENCE;
          end
        end
        default: begin
          if (fence_passed) begin
            cmd_done   <= 1'b1;
            cmd_status <= VDL_CST_OK;
            cmd_state  <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_state == CMD_IDLE && host_mpt_wr_valid) cmd_arg <= host_mpt_wr_arg;
  end

  assign mpt_host_wr_done = cmd_done;
  assign mpt_host_wr_status = cmd_status;

  // Region RAM
  assign ram_wr_en = !sweep_done || cmd_write;
  assign ram_wr_addr = sweep_done ? cmd_index : sweep_addr;
  assign ram_wr_data = sweep_done ? cmd_entry : {RG_W{1'b0}};

  vdl_ram_1r1w #(
      .WIDTH (RG_W),
      .DEPTH (VDL_NUM_REGION),
      .ADDR_W(VDL_REGION_W)
  ) u_region (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (issue_s0),
      .rd_addr(req_s0[RQ_KEY_LSB+:VDL_REGION_W]),
      .rd_data(region_s1)
  );

  // Stage 0: pick a request
  // A port with a finished miss waiting for its response slot takes no new request, so the
  // bubble reaches stage 5 within five cycles and the miss response goes out.
  assign accept_open = sweep_done && !replay_valid && !retry_valid &&
      (cmd_state == CMD_IDLE || cmd_state == CMD_SLOTS || cmd_state == CMD_FENCE);
  assign done_block = miss_rsp_valid;
  assign eligible_sq = sq_mpt_req_valid && accept_open && !done_block[PORT_SQ];
  assign eligible_rxo = rxo_mpt_req_valid && accept_open && !done_block[PORT_RXO];
  assign grant_sq = eligible_sq && (!eligible_rxo || last_grant == PORT_RXO);
  assign grant_rxo = eligible_rxo && !grant_sq;
  assign retry_s0 = retry_valid && !replay_valid;
  assign issue_s0 = replay_valid || retry_s0 || grant_sq || grant_rxo;

  assign mpt_sq_req_ready = grant_sq;
  assign mpt_rxo_req_ready = grant_rxo;

  assign req_s0 = replay_valid ? replay_req : retry_s0 ? retry_req : grant_sq ?
      {sq_mpt_req_qpn, sq_mpt_req_access, sq_mpt_req_len, sq_mpt_req_va, sq_mpt_req_pd,
       sq_mpt_req_key, sq_mpt_req_tag, PORT_SQ} :
      {rxo_mpt_req_qpn, rxo_mpt_req_access, rxo_mpt_req_len, rxo_mpt_req_va, rxo_mpt_req_pd,
       rxo_mpt_req_key, rxo_mpt_req_tag, PORT_RXO};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_grant <= PORT_SQ;
    else if (grant_sq) last_grant <= PORT_SQ;
    else if (grant_rxo) last_grant <= PORT_RXO;
  end

  // Stage 1: region checks and page offsets
  assign key_s1 = req_s1[RQ_KEY_LSB+:VDL_KEY_W];
  assign pd_s1 = req_s1[RQ_PD_LSB+:VDL_PD_W];
  assign va_s1 = req_s1[RQ_VA_LSB+:VDL_ADDR_W];
  assign len_s1 = req_s1[RQ_LEN_LSB+:VDL_DMA_LEN_W];
  assign access_s1 = req_s1[RQ_ACCESS_LSB+:VDL_ACCESS_W];
  assign page_2m_s1 = region_s1[RG_PAGE_2M];
  assign base_s1 = region_s1[RG_BASE_LSB+:VDL_ADDR_W];

  assign check_ok_s1 = region_s1[RG_VALID] && region_s1[RG_KEY_LSB+:VDL_KEY_W] == key_s1 &&
      region_s1[RG_PD_LSB+:VDL_PD_W] == pd_s1 &&
      (access_s1 & ~region_s1[RG_RIGHTS_LSB+:VDL_ACCESS_W]) == {VDL_ACCESS_W{1'b0}} &&
      len_s1 <= MAX_LEN;

  assign off_s1 = {1'b0, va_s1} - {1'b0, base_s1};
  assign va_page_s1 = page_2m_s1 ? va_s1[21+:PAGE_INDEX_W] : va_s1[12+:PAGE_INDEX_W];
  assign base_page_s1 = page_2m_s1 ? base_s1[21+:PAGE_INDEX_W] : base_s1[12+:PAGE_INDEX_W];
  assign inpage_s1 = page_2m_s1 ? va_s1[INPAGE_W-1:0] : {9'd0, va_s1[11:0]};
  assign page_size_s1 = page_2m_s1 ? 22'h200000 : 22'h001000;
  assign inpage_end_s1 = {1'b0, inpage_s1} + {9'd0, len_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s1 <= 1'b0;
      v_s2 <= 1'b0;
      v_s3 <= 1'b0;
      v_s4 <= 1'b0;
      v_s5 <= 1'b0;
    end else begin
      v_s1 <= issue_s0;
      v_s2 <= v_s1;
      v_s3 <= v_s2;
      v_s4 <= v_s3;
      v_s5 <= respond_s4;
    end
  end

  // Stale requests
  // The table writes of a QP's move to RESET and on to INIT mark its requests in the pipeline
  // and the replay register, as vdl_dma marks its transfers. A marked request is translated as
  // before, because its requester drops the answer itself, and only the fetches it starts are
  // marked.
  wire [VDL_QPS_W-1:0] qp_wr_state = host_qp_wr_arg[VDL_MQ_ARG_STATE*VDL_AXIL_DATA_W+:VDL_QPS_W];
  wire qp_mark = host_qp_wr_valid && host_qp_wr_mask[VDL_MQ_STATE] &&
      (qp_wr_state == VDL_QPS_RESET || qp_wr_state == VDL_QPS_INIT);
  reg stale_s1;
  reg stale_s2;
  reg stale_s3;
  reg stale_s4;
  reg replay_stale;
  wire stale_now_s4 = stale_s4 || (qp_mark && req_s4[RQ_QPN_LSB+:VDL_QPN_W] == host_qp_wr_qpn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_s1 <= 1'b0;
      stale_s2 <= 1'b0;
      stale_s3 <= 1'b0;
      stale_s4 <= 1'b0;
      replay_stale <= 1'b0;
    end else begin
      stale_s1 <= issue_s0 && ((replay_valid && replay_stale) || (retry_s0 && retry_stale) ||
          (qp_mark && req_s0[RQ_QPN_LSB+:VDL_QPN_W] == host_qp_wr_qpn));
      stale_s2 <= v_s1 && (stale_s1 || (qp_mark && req_s1[RQ_QPN_LSB+:VDL_QPN_W] == host_qp_wr_qpn));
      stale_s3 <= v_s2 && (stale_s2 || (qp_mark && req_s2[RQ_QPN_LSB+:VDL_QPN_W] == host_qp_wr_qpn));
      stale_s4 <= v_s3 && (stale_s3 || (qp_mark && req_s3[RQ_QPN_LSB+:VDL_QPN_W] == host_qp_wr_qpn));
      if (replay_s4) replay_stale <= stale_now_s4;
    end
  end

  // Second rounds
  // A waiter sent round again by a failed stale read was counted as a miss on its first round.
  reg again_s1;
  reg again_s2;
  reg again_s3;
  reg again_s4;
  reg replay_again;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      again_s1 <= 1'b0;
      again_s2 <= 1'b0;
      again_s3 <= 1'b0;
      again_s4 <= 1'b0;
      replay_again <= 1'b0;
    end else begin
      again_s1 <= retry_s0 || (replay_valid && replay_again);
      again_s2 <= v_s1 && again_s1;
      again_s3 <= v_s2 && again_s2;
      again_s4 <= v_s3 && again_s3;
      if (replay_s4) replay_again <= again_s4;
    end
  end

  always @(posedge clk) begin
    if (issue_s0) req_s1 <= req_s0;
    if (v_s1) begin
      req_s2 <= req_s1;
      check_ok_s2 <= check_ok_s1;
      below_s2 <= off_s1[VDL_ADDR_W];
      off_s2 <= off_s1[VDL_ADDR_W-1:0];
      page_index_s2 <= va_page_s1 - base_page_s1;
      inpage_s2 <= inpage_s1;
      cross_s2 <= inpage_end_s1 > page_size_s1;
      page_2m_s2 <= page_2m_s1;
      contig_s2 <= region_s1[RG_CONTIG];
      reg_len_s2 <= region_s1[RG_LEN_LSB+:VDL_ADDR_W];
      phys_s2 <= region_s1[RG_PHYS_LSB+:VDL_ADDR_W];
      last_line_s2 <= region_s1[RG_LAST_LSB+:LINE_W];
    end
  end

  // Stage 2: remaining length, contiguous address, page-list line address
  assign rem_s2 = {1'b0, reg_len_s2} - {1'b0, off_s2};
  assign page_size_s2 = page_2m_s2 ? 22'h200000 : 22'h001000;
  assign first_len_s2 = page_size_s2 - {1'b0, inpage_s2};

  always @(posedge clk) begin
    if (v_s2) begin
      req_s3 <= req_s2;
      check_ok_s3 <= check_ok_s2;
      below_s3 <= below_s2;
      above_s3 <= rem_s2[VDL_ADDR_W];
      rem_s3 <= rem_s2[VDL_ADDR_W-1:0];
      pa_contig_s3 <= phys_s2 + off_s2;
      line_addr_a_s3 <= phys_s2 + {{(VDL_ADDR_W - PAGE_INDEX_W - 3) {1'b0}},
                                   page_index_s2[PAGE_INDEX_W-1:WORD_W], 6'd0};
      line_a_s3 <= page_index_s2[PAGE_INDEX_W-1:WORD_W];
      line_b_s3 <= page_index_s2[PAGE_INDEX_W-1:WORD_W] + 1'b1;
      word_s3 <= page_index_s2[WORD_W-1:0];
      inpage_s3 <= inpage_s2;
      cross_s3 <= cross_s2;
      page_2m_s3 <= page_2m_s2;
      contig_s3 <= contig_s2;
      len0_s3 <= cross_s2 ? first_len_s2[VDL_DMA_LEN_W-1:0] : req_s2[RQ_LEN_LSB+:VDL_DMA_LEN_W];
      last_line_s3 <= last_line_s2;
      region_s3 <= req_s2[RQ_KEY_LSB+:VDL_REGION_W];
    end
  end

  // Stage 3: bounds and cache compare
  assign len_s3 = req_s3[RQ_LEN_LSB+:VDL_DMA_LEN_W];
  assign in_bounds_s3 = !below_s3 && !above_s3 &&
      (rem_s3[VDL_ADDR_W-1:VDL_DMA_LEN_W] != 0 || rem_s3[VDL_DMA_LEN_W-1:0] >= len_s3);
  assign ok_s3 = check_ok_s3 && in_bounds_s3;
  assign tag_a_s3 = {region_s3, line_a_s3};
  assign tag_b_s3 = {region_s3, line_b_s3};
  assign race_s3 = miss_ret_valid && (miss_ret_tag == tag_a_s3 || miss_ret_tag == tag_b_s3);

  always @(posedge clk) begin
    if (v_s3) begin
      req_s4 <= req_s3;
      ok_s4 <= ok_s3;
      remote_s4 <= req_s3[RQ_ACCESS_LSB+VDL_RIGHT_REMOTE_READ] ||
          req_s3[RQ_ACCESS_LSB+VDL_RIGHT_REMOTE_WRITE];
      pa_contig_s4 <= pa_contig_s3;
      line_addr_a_s4 <= line_addr_a_s3;
      line_addr_b_s4 <= line_addr_a_s3 + {{(VDL_ADDR_W - VDL_DMA_LEN_W) {1'b0}}, LINE_BYTES};
      tag_a_s4 <= tag_a_s3;
      tag_b_s4 <= tag_b_s3;
      word_s4 <= word_s3;
      inpage_s4 <= inpage_s3;
      cross_s4 <= cross_s3;
      page_2m_s4 <= page_2m_s3;
      contig_s4 <= contig_s3;
      len0_s4 <= len0_s3;
      next_in_region_s4 <= (line_b_s3 <= last_line_s3);
      zero_s4 <= len_s3 == {VDL_DMA_LEN_W{1'b0}};
      race_early_s4 <= race_s3;
    end
  end

  // Stage 4: hit, miss or replay
  // A miss whose line was broadcast while it was between compare and allocation would wait
  // for a broadcast that has already gone, so it goes round again instead.
  assign page_list_s4 = v_s4 && ok_s4 && !contig_s4 && !zero_s4;
  assign need_b_s4 = cross_s4 && word_s4 == 3'd7;
  assign any_hit_a_s4 = hit_a_s4 || line_hit_a_s4;
  assign any_hit_b_s4 = hit_b_s4 || line_hit_b_s4;
  assign miss_a_s4 = !any_hit_a_s4;
  assign miss_b_s4 = need_b_s4 && !any_hit_b_s4;
  assign demand_s4 = miss_a_s4 || miss_b_s4;
  assign race_s4 = race_early_s4 ||
      (miss_ret_valid && (miss_ret_tag == tag_a_s4 || miss_ret_tag == tag_b_s4));
  assign new_a_s4 = miss_a_s4 && !pend_a_s4;
  assign new_b_s4 = miss_b_s4 && !pend_b_s4;
  assign room_s4 = new_a_s4 && new_b_s4 ? free_fetch_two_s4 && (!owner_holds_s4 || spare_two_s4) :
      new_a_s4 || new_b_s4 ? free_fetch_one_s4 && (!owner_holds_s4 || spare_one_s4) : 1'b1;

  assign replay_s4 = page_list_s4 && demand_s4 && (race_s4 || !free_wait_s4 || !room_s4);
  assign alloc_wait_s4 = page_list_s4 && demand_s4 && !replay_s4;

  // Next-line prefetch for the QP's other line, never taking the fetches kept for other QPs
  assign prefetch_s4 = page_list_s4 && !replay_s4 && !race_s4 && !line_hit_b_s4 &&
      !hit_b_s4 && !pend_b_s4 && !miss_b_s4 && next_in_region_s4 && prefetch_open_s4 &&
      (new_a_s4 ? spare_two_s4 : spare_one_s4);

  assign alloc_fetch_a_s4 = alloc_wait_s4 && new_a_s4;
  assign alloc_fetch_b_s4 = (alloc_wait_s4 && new_b_s4) || prefetch_s4;
  assign read_s4 = page_list_s4 && !replay_s4 && (hit_a_s4 || (need_b_s4 && hit_b_s4));
  assign respond_s4 = v_s4 && !replay_s4 && !alloc_wait_s4;

  // Hit and miss counts
  assign hit_event_s4 = page_list_s4 && !replay_s4 && !demand_s4 && !again_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mpt_host_hit_count  <= {VDL_AXIL_DATA_W{1'b0}};
      mpt_host_miss_count <= {VDL_AXIL_DATA_W{1'b0}};
    end else begin
      if (hit_event_s4) mpt_host_hit_count <= mpt_host_hit_count + 1'b1;
      if (alloc_wait_s4 && !again_s4) mpt_host_miss_count <= mpt_host_miss_count + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid  <= 1'b0;
      bank_write_s5 <= 1'b0;
    end else begin
      replay_valid  <= replay_s4;
      bank_write_s5 <= alloc_wait_s4;
    end
  end

  always @(posedge clk) begin
    if (replay_s4) replay_req <= req_s4;
    if (alloc_wait_s4) begin
      bank_write_a_s5 <= any_hit_a_s4;
      bank_write_b_s5 <= cross_s4 && (need_b_s4 ? any_hit_b_s4 : any_hit_a_s4);
    end
    if (alloc_wait_s4 || respond_s4) begin
      use_line_a_s5  <= line_hit_a_s4;
      use_line_b_s5  <= need_b_s4 ? line_hit_b_s4 : line_hit_a_s4;
      line_page_a_s5 <= line_page_a_s4;
      line_page_b_s5 <= line_page_b_s4;
    end
    if (respond_s4) begin
      port_s5 <= req_s4[RQ_PORT];
      tag_s5 <= req_s4[RQ_TAG_LSB+:VDL_TAG_W];
      ok_s5 <= ok_s4;
      remote_s5 <= remote_s4;
      contig_s5 <= contig_s4;
      zero_s5 <= zero_s4;
      page_2m_s5 <= page_2m_s4;
      cross_s5 <= cross_s4;
      inpage_s5 <= inpage_s4;
      pa_contig_s5 <= pa_contig_s4;
      len0_s5 <= contig_s4 ? req_s4[RQ_LEN_LSB+:VDL_DMA_LEN_W] : len0_s4;
    end
  end

  vdl_mpt_cache u_cache (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_tag_a  (tag_a_s3),
      .lookup_tag_b  (tag_b_s3),
      .hit_a_s4      (hit_a_s4),
      .way_a_s4      (way_a_s4),
      .hit_b_s4      (hit_b_s4),
      .way_b_s4      (way_b_s4),
      .read_valid_s4 (read_s4),
      .read_word_a_s4(word_s4),
      .read_way_b_s4 (need_b_s4 ? way_b_s4 : way_a_s4),
      .page_a_s5     (cache_page_a_s5),
      .page_b_s5     (cache_page_b_s5),
      .fill_valid    (fill_valid),
      .fill_tag      (miss_ret_tag),
      .fill_data     (fill_data),
      .inval_valid   (inval_valid),
      .inval_region  (cmd_index)
  );

  vdl_mpt_lines u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_valid_s2(v_s2),
      .lookup_owner_s2({req_s2[RQ_PORT], req_s2[RQ_QPN_LSB+:VDL_QPN_W]}),
      .lookup_tag_s3  (tag_a_s3),
      .lookup_word_s3 (word_s3),
      .lookup_valid_s3(v_s3),
      .hit_a_s4       (line_hit_a_s4),
      .hit_b_s4       (line_hit_b_s4),
      .page_a_s4      (line_page_a_s4),
      .page_b_s4      (line_page_b_s4),
      .fill_valid     (fill_valid),
      .fill_owner     (miss_ret_owner),
      .fill_tag       (miss_ret_tag),
      .fill_data      (fill_data),
      .inval_valid    (inval_valid)
  );

  assign page_a_s5 = use_line_a_s5 ? line_page_a_s5 : cache_page_a_s5;
  assign page_b_s5 = use_line_b_s5 ? line_page_b_s5 : cache_page_b_s5;

  vdl_mpt_miss u_miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .compare_tag_a    (tag_a_s3),
      .compare_tag_b    (tag_b_s3),
      .compare_owner    ({req_s3[RQ_PORT], req_s3[RQ_QPN_LSB+:VDL_QPN_W]}),
      .pend_a_s4        (pend_a_s4),
      .pend_b_s4        (pend_b_s4),
      .owner_holds_s4   (owner_holds_s4),
      .spare_one_s4     (spare_one_s4),
      .spare_two_s4     (spare_two_s4),
      .free_wait_s4     (free_wait_s4),
      .free_fetch_one_s4(free_fetch_one_s4),
      .free_fetch_two_s4(free_fetch_two_s4),
      .prefetch_open_s4 (prefetch_open_s4),
      .alloc_wait_s4    (alloc_wait_s4),
      .alloc_port_s4    (req_s4[RQ_PORT]),
      .alloc_tag_s4     (req_s4[RQ_TAG_LSB+:VDL_TAG_W]),
      .alloc_inpage_s4  (inpage_s4),
      .alloc_page_2m_s4 (page_2m_s4),
      .alloc_len0_s4    (len0_s4),
      .alloc_cross_s4   (cross_s4),
      .alloc_word_s4    (word_s4),
      .alloc_need_b_s4  (need_b_s4),
      .alloc_tag_a_s4   (tag_a_s4),
      .alloc_tag_b_s4   (tag_b_s4),
      .alloc_miss_a_s4  (miss_a_s4),
      .alloc_miss_b_s4  (miss_b_s4),
      .alloc_fetch_a_s4 (alloc_fetch_a_s4),
      .alloc_fetch_b_s4 (alloc_fetch_b_s4),
      .alloc_addr_a_s4  (line_addr_a_s4),
      .alloc_addr_b_s4  (line_addr_b_s4),
      .alloc_owner_s4   ({req_s4[RQ_PORT], req_s4[RQ_QPN_LSB+:VDL_QPN_W]}),
      .alloc_stale_s4   (stale_now_s4),
      .alloc_req_s4     (req_s4),
      .bank_write_s5    (bank_write_s5),
      .bank_write_a_s5  (bank_write_a_s5),
      .bank_write_b_s5  (bank_write_b_s5),
      .bank_page_a_s5   (page_a_s5),
      .bank_page_b_s5   (page_b_s5),
      .ret_valid        (miss_ret_valid),
      .ret_tag          (miss_ret_tag),
      .ret_owner        (miss_ret_owner),
      .fill_valid       (fill_valid),
      .fill_data        (fill_data),
      .idle             (miss_idle),
      .drain_qpn        (ctx_mpt_drain_qpn),
      .drain_busy       (mpt_ctx_drain_busy),
      .rsp_valid        (miss_rsp_valid),
      .rsp_taken        (miss_rsp_taken),
      .rsp_tag          (miss_rsp_tag),
      .rsp_ok           (miss_rsp_ok),
      .rsp_pa0          (miss_rsp_pa0),
      .rsp_len0         (miss_rsp_len0),
      .rsp_pa1          (miss_rsp_pa1),
      .pgl_valid        (mpt_dma_pgl_valid),
      .pgl_addr         (mpt_dma_pgl_addr),
      .pgl_qpn          (mpt_dma_pgl_qpn),
      .pgl_stale        (mpt_dma_pgl_stale),
      .pgl_tag          (mpt_dma_pgl_tag),
      .pgl_ready        (dma_mpt_pgl_ready),
      .pgl_rd_valid     (dma_mpt_pgl_rd_valid),
      .pgl_rd_data      (dma_mpt_pgl_rd_data),
      .pgl_rd_err       (dma_mpt_pgl_rd_err),
      .pgl_rd_tag       (dma_mpt_pgl_rd_tag),
      .mark_valid       (qp_mark),
      .mark_qpn         (host_qp_wr_qpn),
      .retry_valid      (retry_valid),
      .retry_req        (retry_req),
      .retry_stale      (retry_stale),
      .retry_taken      (retry_s0)
  );

  // Page-list lines are 64-byte aligned, so every read is one beat.
  assign mpt_dma_pgl_len = LINE_BYTES;
  assign mpt_dma_pgl_rd_ready = 1'b1;

  // Stage 5: responses
  assign status_s5 = ok_s5 ? VDL_ST_OK : remote_s5 ? VDL_ST_REMOTE_ACCESS : VDL_ST_LOCAL_PROTECTION;
  assign pa0_s5 = !ok_s5 || zero_s5 ? {VDL_ADDR_W{1'b0}} : contig_s5 ? pa_contig_s5 :
      page_2m_s5 ? {page_a_s5[VDL_ADDR_W-1:21], inpage_s5} :
      {page_a_s5[VDL_ADDR_W-1:12], inpage_s5[11:0]};
  assign pa1_s5 = !ok_s5 || zero_s5 || contig_s5 || !cross_s5 ? {VDL_ADDR_W{1'b0}} :
      page_2m_s5 ? {page_b_s5[VDL_ADDR_W-1:21], 21'd0} :
      {page_b_s5[VDL_ADDR_W-1:12], 12'd0};

  assign pipe_rsp[PORT_SQ] = v_s5 && port_s5 == PORT_SQ;
  assign pipe_rsp[PORT_RXO] = v_s5 && port_s5 == PORT_RXO;
  assign miss_rsp_taken = miss_rsp_valid & ~pipe_rsp;

  assign mpt_sq_rsp_valid = pipe_rsp[PORT_SQ] || miss_rsp_valid[PORT_SQ];
  assign mpt_sq_rsp_tag = pipe_rsp[PORT_SQ] ? tag_s5 : miss_rsp_tag[0+:VDL_TAG_W];
  assign mpt_sq_rsp_ok = pipe_rsp[PORT_SQ] ? ok_s5 : miss_rsp_ok[PORT_SQ];
  assign mpt_sq_rsp_status = pipe_rsp[PORT_SQ] ? status_s5 :
      miss_rsp_ok[PORT_SQ] ? VDL_ST_OK : VDL_ST_AXI_ERROR;
  assign mpt_sq_rsp_pa0 = pipe_rsp[PORT_SQ] ? pa0_s5 : miss_rsp_pa0[0+:VDL_ADDR_W];
  assign mpt_sq_rsp_len0 = pipe_rsp[PORT_SQ] ? (ok_s5 ? len0_s5 : {VDL_DMA_LEN_W{1'b0}}) :
      miss_rsp_len0[0+:VDL_DMA_LEN_W];
  assign mpt_sq_rsp_pa1 = pipe_rsp[PORT_SQ] ? pa1_s5 : miss_rsp_pa1[0+:VDL_ADDR_W];

  assign mpt_rxo_rsp_valid = pipe_rsp[PORT_RXO] || miss_rsp_valid[PORT_RXO];
  assign mpt_rxo_rsp_tag = pipe_rsp[PORT_RXO] ? tag_s5 : miss_rsp_tag[VDL_TAG_W+:VDL_TAG_W];
  assign mpt_rxo_rsp_ok = pipe_rsp[PORT_RXO] ? ok_s5 : miss_rsp_ok[PORT_RXO];
  assign mpt_rxo_rsp_status = pipe_rsp[PORT_RXO] ? status_s5 :
      miss_rsp_ok[PORT_RXO] ? VDL_ST_OK : VDL_ST_AXI_ERROR;
  assign mpt_rxo_rsp_pa0 = pipe_rsp[PORT_RXO] ? pa0_s5 : miss_rsp_pa0[VDL_ADDR_W+:VDL_ADDR_W];
  assign mpt_rxo_rsp_len0 = pipe_rsp[PORT_RXO] ? (ok_s5 ? len0_s5 : {VDL_DMA_LEN_W{1'b0}}) :
      miss_rsp_len0[VDL_DMA_LEN_W+:VDL_DMA_LEN_W];
  assign mpt_rxo_rsp_pa1 = pipe_rsp[PORT_RXO] ? pa1_s5 : miss_rsp_pa1[VDL_ADDR_W+:VDL_ADDR_W];

  // Every line read is a single beat, so the beat marks carry nothing new.
  /* verilator lint_off UNUSED */
  wire unused_beat_marks;
  /* verilator lint_on UNUSED */
  assign unused_beat_marks = dma_mpt_pgl_rd_first ^ dma_mpt_pgl_rd_last;

endmodule
