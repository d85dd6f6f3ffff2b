// Hazard, order and pool ownership check around vdl_ctx
module ctx_check (
    clk,
    rst_n,
    tmr_now_ts,
    host_cfg_pool_resv,
    host_cfg_pool_limit,
    host_ctx_req_valid,
    host_ctx_req_qpn,
    host_ctx_req_op,
    host_ctx_req_arg,
    dma_ctx_err_valid,
    dma_ctx_err_qpn,
    dma_ctx_err_cause,
    sq_ctx_err_valid,
    sq_ctx_err_qpn,
    sq_ctx_err_cause,
    host_ctx_err_valid,
    host_ctx_err_qpn,
    host_ctx_err_cause,
    sq_ctx_req_valid,
    sq_ctx_req_qpn,
    sq_ctx_req_op,
    sq_ctx_req_arg,
    sq_ctx_req_tag,
    rxo_ctx_req_valid,
    rxo_ctx_req_qpn,
    rxo_ctx_req_op,
    rxo_ctx_req_arg,
    rxo_ctx_req_tag,
    loss_ctx_req_valid,
    loss_ctx_req_qpn,
    loss_ctx_req_op,
    loss_ctx_req_arg,
    loss_ctx_req_tag,
    tmr_ctx_req_valid,
    tmr_ctx_req_qpn,
    tmr_ctx_req_op,
    tmr_ctx_req_arg,
    tmr_ctx_req_tag,
    obs_ctx_snap_valid,
    obs_ctx_snap_qpn,
    sq_ctx_drained_valid,
    sq_ctx_drained_qpn,
    rxo_ctx_drained_valid,
    rxo_ctx_drained_qpn,
    track_qpn,
    track_bank,
    track_index
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"

  localparam INDEX_W = VDL_POOL_BLOCK_W - 1;
  localparam ORDER_DEPTH = 4;

  input logic clk;
  input logic rst_n;
  input logic [VDL_TS_W-1:0] tmr_now_ts;
  input logic [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] host_cfg_pool_resv;
  input logic [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] host_cfg_pool_limit;
  input logic host_ctx_req_valid;
  input logic [VDL_QPN_W-1:0] host_ctx_req_qpn;
  input logic [VDL_OP_W-1:0] host_ctx_req_op;
  input logic [VDL_CTX_ARG_W-1:0] host_ctx_req_arg;
  input logic dma_ctx_err_valid;
  input logic [VDL_QPN_W-1:0] dma_ctx_err_qpn;
  input logic [VDL_ST_W-1:0] dma_ctx_err_cause;
  input logic sq_ctx_err_valid;
  input logic [VDL_QPN_W-1:0] sq_ctx_err_qpn;
  input logic [VDL_ST_W-1:0] sq_ctx_err_cause;
  input logic host_ctx_err_valid;
  input logic [VDL_QPN_W-1:0] host_ctx_err_qpn;
  input logic [VDL_ST_W-1:0] host_ctx_err_cause;
  input logic sq_ctx_req_valid;
  input logic [VDL_QPN_W-1:0] sq_ctx_req_qpn;
  input logic [VDL_OP_W-1:0] sq_ctx_req_op;
  input logic [VDL_CTX_ARG_W-1:0] sq_ctx_req_arg;
  input logic [VDL_TAG_W-1:0] sq_ctx_req_tag;
  input logic rxo_ctx_req_valid;
  input logic [VDL_QPN_W-1:0] rxo_ctx_req_qpn;
  input logic [VDL_OP_W-1:0] rxo_ctx_req_op;
  input logic [VDL_CTX_ARG_W-1:0] rxo_ctx_req_arg;
  input logic [VDL_TAG_W-1:0] rxo_ctx_req_tag;
  input logic loss_ctx_req_valid;
  input logic [VDL_QPN_W-1:0] loss_ctx_req_qpn;
  input logic [VDL_OP_W-1:0] loss_ctx_req_op;
  input logic [VDL_CTX_ARG_W-1:0] loss_ctx_req_arg;
  input logic [VDL_TAG_W-1:0] loss_ctx_req_tag;
  input logic tmr_ctx_req_valid;
  input logic [VDL_QPN_W-1:0] tmr_ctx_req_qpn;
  input logic [VDL_OP_W-1:0] tmr_ctx_req_op;
  input logic [VDL_CTX_ARG_W-1:0] tmr_ctx_req_arg;
  input logic [VDL_TAG_W-1:0] tmr_ctx_req_tag;
  input logic obs_ctx_snap_valid;
  input logic [VDL_QPN_W-1:0] obs_ctx_snap_qpn;
  input logic sq_ctx_drained_valid;
  input logic [VDL_QPN_W-1:0] sq_ctx_drained_qpn;
  input logic rxo_ctx_drained_valid;
  input logic [VDL_QPN_W-1:0] rxo_ctx_drained_qpn;
  input logic [VDL_QPN_W-1:0] track_qpn;
  input logic track_bank;
  input logic [INDEX_W-1:0] track_index;

  logic ctx_init_done;
  logic ctx_host_req_ready;
  logic ctx_dma_err_ready;
  logic ctx_sq_err_ready;
  logic ctx_host_err_ready;
  logic ctx_sq_req_ready;
  logic ctx_rxo_req_ready;
  logic ctx_loss_req_ready;
  logic ctx_tmr_req_ready;
  logic ctx_obs_snap_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  vdl_ctx dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sq_ctx_drained_valid (sq_ctx_drained_valid),
      .sq_ctx_drained_qpn   (sq_ctx_drained_qpn),
      .rxo_ctx_drained_valid(rxo_ctx_drained_valid),
      .rxo_ctx_drained_qpn  (rxo_ctx_drained_qpn),
      .ctx_mpt_drain_qpn    (),
      .mpt_ctx_drain_busy   (1'b0),
      .ctx_init_done       (ctx_init_done),
      .tmr_now_ts          (tmr_now_ts),
      .tmr_tick            (1'b0),
      .host_cfg_pool_resv  (host_cfg_pool_resv),
      .host_cfg_pool_limit (host_cfg_pool_limit),
      .host_ctx_req_valid  (host_ctx_req_valid),
      .host_ctx_req_qpn    (host_ctx_req_qpn),
      .host_ctx_req_op     (host_ctx_req_op),
      .host_ctx_req_arg    (host_ctx_req_arg),
      .ctx_host_req_ready  (ctx_host_req_ready),
      .ctx_host_rsp_valid  (),
      .ctx_host_rsp_res    (),
      .dma_ctx_err_valid   (dma_ctx_err_valid),
      .dma_ctx_err_qpn     (dma_ctx_err_qpn),
      .dma_ctx_err_cause   (dma_ctx_err_cause),
      .ctx_dma_err_ready   (ctx_dma_err_ready),
      .sq_ctx_err_valid    (sq_ctx_err_valid),
      .sq_ctx_err_qpn      (sq_ctx_err_qpn),
      .sq_ctx_err_cause    (sq_ctx_err_cause),
      .ctx_sq_err_ready    (ctx_sq_err_ready),
      .host_ctx_err_valid  (host_ctx_err_valid),
      .host_ctx_err_qpn    (host_ctx_err_qpn),
      .host_ctx_err_cause  (host_ctx_err_cause),
      .ctx_host_err_ready  (ctx_host_err_ready),
      .sq_ctx_req_valid    (sq_ctx_req_valid),
      .sq_ctx_req_qpn      (sq_ctx_req_qpn),
      .sq_ctx_req_op       (sq_ctx_req_op),
      .sq_ctx_req_arg      (sq_ctx_req_arg),
      .sq_ctx_req_tag      (sq_ctx_req_tag),
      .ctx_sq_req_ready    (ctx_sq_req_ready),
      .ctx_sq_rsp_valid    (),
      .ctx_sq_rsp_qpn      (),
      .ctx_sq_rsp_op       (),
      .ctx_sq_rsp_ok       (),
      .ctx_sq_rsp_res      (),
      .ctx_sq_rsp_tag      (),
      .rxo_ctx_req_valid   (rxo_ctx_req_valid),
      .rxo_ctx_req_qpn     (rxo_ctx_req_qpn),
      .rxo_ctx_req_op      (rxo_ctx_req_op),
      .rxo_ctx_req_arg     (rxo_ctx_req_arg),
      .rxo_ctx_req_tag     (rxo_ctx_req_tag),
      .ctx_rxo_req_ready   (ctx_rxo_req_ready),
      .ctx_rxo_rsp_valid   (),
      .ctx_rxo_rsp_qpn     (),
      .ctx_rxo_rsp_op      (),
      .ctx_rxo_rsp_ok      (),
      .ctx_rxo_rsp_res     (),
      .ctx_rxo_rsp_tag     (),
      .loss_ctx_req_valid  (loss_ctx_req_valid),
      .loss_ctx_req_qpn    (loss_ctx_req_qpn),
      .loss_ctx_req_op     (loss_ctx_req_op),
      .loss_ctx_req_arg    (loss_ctx_req_arg),
      .loss_ctx_req_tag    (loss_ctx_req_tag),
      .ctx_loss_req_ready  (ctx_loss_req_ready),
      .ctx_loss_rsp_valid  (),
      .ctx_loss_rsp_qpn    (),
      .ctx_loss_rsp_op     (),
      .ctx_loss_rsp_ok     (),
      .ctx_loss_rsp_res    (),
      .ctx_loss_rsp_tag    (),
      .tmr_ctx_req_valid   (tmr_ctx_req_valid),
      .tmr_ctx_req_qpn     (tmr_ctx_req_qpn),
      .tmr_ctx_req_op      (tmr_ctx_req_op),
      .tmr_ctx_req_arg     (tmr_ctx_req_arg),
      .tmr_ctx_req_tag     (tmr_ctx_req_tag),
      .ctx_tmr_req_ready   (ctx_tmr_req_ready),
      .ctx_tmr_rsp_valid   (),
      .ctx_tmr_rsp_qpn     (),
      .ctx_tmr_rsp_op      (),
      .ctx_tmr_rsp_ok      (),
      .ctx_tmr_rsp_res     (),
      .ctx_tmr_rsp_tag     (),
      .obs_ctx_snap_valid  (obs_ctx_snap_valid),
      .obs_ctx_snap_qpn    (obs_ctx_snap_qpn),
      .ctx_obs_snap_ready  (ctx_obs_snap_ready),
      .ctx_obs_snap_done   (),
      .ctx_obs_snap_data   (),
      .ctx_upd_valid       (),
      .ctx_upd_qpn         (),
      .ctx_upd_state       (),
      .ctx_upd_class       (),
      .ctx_upd_window_open (),
      .ctx_upd_retx_pending(),
      .ctx_upd_una         (),
      .ctx_upd_next_psn    (),
      .ctx_upd_epsn        (),
      .ctx_upd_to_error    (),
      .ctx_upd_err_cause   (),
      .ctx_obs_evt_valid   (),
      .ctx_obs_evt_id      (),
      .ctx_obs_evt_qpn     (),
      .ctx_obs_evt_bytes   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grant seen at the ports, and the context's own drain op
  logic                 grant;
  logic [VDL_QPN_W-1:0] grant_qpn;
  logic [VDL_TAG_W-1:0] grant_tag;

  always_comb begin
    grant     = 1'b1;
    grant_qpn = '0;
    grant_tag = '0;
    if (rxo_ctx_req_valid && ctx_rxo_req_ready) begin
      grant_qpn = rxo_ctx_req_qpn;
      grant_tag = rxo_ctx_req_tag;
    end else if (loss_ctx_req_valid && ctx_loss_req_ready) begin
      grant_qpn = loss_ctx_req_qpn;
      grant_tag = loss_ctx_req_tag;
    end else if (tmr_ctx_req_valid && ctx_tmr_req_ready) begin
      grant_qpn = tmr_ctx_req_qpn;
      grant_tag = tmr_ctx_req_tag;
    end else if (sq_ctx_req_valid && ctx_sq_req_ready) begin
      grant_qpn = sq_ctx_req_qpn;
      grant_tag = sq_ctx_req_tag;
    end else if (host_ctx_req_valid && ctx_host_req_ready) begin
      grant_qpn = host_ctx_req_qpn;
    end else if (obs_ctx_snap_valid && ctx_obs_snap_ready) begin
      grant_qpn = obs_ctx_snap_qpn;
    end else if (dma_ctx_err_valid && ctx_dma_err_ready) begin
      grant_qpn = dma_ctx_err_qpn;
    end else if (sq_ctx_err_valid && ctx_sq_err_ready) begin
      grant_qpn = sq_ctx_err_qpn;
    end else if (host_ctx_err_valid && ctx_host_err_ready) begin
      grant_qpn = host_ctx_err_qpn;
    end else if (dut.drain_ready) begin
      grant_qpn = dut.drain_qpn;
    end else begin
      grant = 1'b0;
    end
  end

  // Pipeline taps
  logic                     hold_s1;
  logic                     valid_s3;
  logic [    VDL_QPN_W-1:0] qpn_s3;
  logic                     valid_s4;
  logic [    VDL_QPN_W-1:0] qpn_s4;
  logic [     VDL_CX_W-1:0] entry_s4;
  logic [VDL_POOL_BITS-1:0] block_even_s4;
  logic [VDL_POOL_BITS-1:0] block_odd_s4;
  logic                     valid_s5;
  logic [    VDL_QPN_W-1:0] qpn_s5;
  logic [    VDL_TAG_W-1:0] tag_s5;
  logic [     VDL_CX_W-1:0] entry_s5;
  logic                     pool_write;
  logic                     pool_write_bank;
  logic [      INDEX_W-1:0] pool_write_index;
  logic [VDL_POOL_BITS-1:0] pool_write_data;
  logic                     alloc;
  logic                     alloc_bank;
  logic [      INDEX_W-1:0] alloc_index;
  logic [              1:0] free;
  logic [      INDEX_W-1:0] free_index_even;
  logic [      INDEX_W-1:0] free_index_odd;

  assign hold_s1          = dut.hold_s1;
  assign valid_s3         = dut.valid_s3;
  assign qpn_s3           = dut.qpn_s3;
  assign valid_s4         = dut.valid_s4;
  assign qpn_s4           = dut.qpn_s4;
  assign entry_s4         = dut.entry_s4;
  assign block_even_s4    = dut.block_even_s4;
  assign block_odd_s4     = dut.block_odd_s4;
  assign valid_s5         = dut.valid_s5;
  assign qpn_s5           = dut.qpn_s5;
  assign tag_s5           = dut.tag_s5;
  assign entry_s5         = dut.writeback_entry_s5;
  assign pool_write       = dut.u_pool.wr_en_s5;
  assign pool_write_bank  = dut.u_pool.wr_bank_s5;
  assign pool_write_index = dut.u_pool.wr_index_s5;
  assign pool_write_data  = dut.u_pool.wr_word_s5[VDL_POOL_BITS-1:0];
  assign alloc            = dut.alloc_en_s4;
  assign alloc_bank       = dut.alloc_bank_s4;
  assign alloc_index      = alloc_bank ? dut.alloc_index_odd_s4 : dut.alloc_index_even_s4;
  assign free             = dut.free_en_s5;
  assign free_index_even  = dut.free_index_even_s5;
  assign free_index_odd   = dut.free_index_odd_s5;

  // Tracked entry and block, as last written back
  // Neither RAM is reset, so neither copy is. The init sweep clears every entry, and a block
  // is known once it has been written. The proof cuts the sweep and starts both copies as the
  // RAM contents instead.
  logic [     VDL_CX_W-1:0] entry_copy;
  logic [VDL_POOL_BITS-1:0] block_copy;
  logic                     block_known;

`ifndef FORMAL
  initial block_known = 1'b0;
`endif

  always @(posedge clk) begin
    if (!ctx_init_done) entry_copy <= '0;
    else if (valid_s5 && qpn_s5 == track_qpn) entry_copy <= entry_s5;
    if (pool_write && pool_write_bank == track_bank && pool_write_index == track_index) begin
      block_copy  <= pool_write_data;
      block_known <= 1'b1;
    end
  end

  // An op in modify 2 must see every older op, the one in write-back included.
  logic [     VDL_CX_W-1:0] entry_expected;
  logic [VDL_POOL_BITS-1:0] block_expected;

  assign entry_expected = valid_s5 && qpn_s5 == track_qpn ? entry_s5 : entry_copy;
  assign block_expected = pool_write && pool_write_bank == track_bank &&
      pool_write_index == track_index ? pool_write_data : block_copy;

  logic track_entry_read;
  logic track_block_read;

  assign track_entry_read = valid_s4 && qpn_s4 == track_qpn;
  assign track_block_read = valid_s4 && block_known && (track_bank ?
      entry_s4[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W] == track_index :
      entry_s4[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W] == track_index);

  // Grant order of the tracked QP
  logic [ORDER_DEPTH-1:0][VDL_TAG_W-1:0] order_tag;
  logic [          2:0] order_count;
  logic                 order_push;
  logic                 order_pop;

  assign order_push = grant && grant_qpn == track_qpn;
  assign order_pop  = valid_s5 && qpn_s5 == track_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count <= '0;
    end else begin
      order_count <= order_count + 3'(order_push) - 3'(order_pop);
    end
  end

  // Each grant also keeps its cycle, so the write-back can be timed.
  logic [ORDER_DEPTH-1:0][3:0] order_time;
  logic [              3:0] cycle;
  logic [              3:0] order_age;

  assign order_age = cycle - order_time[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      if (order_pop) begin
        order_tag[slot]  <= slot + 1 < ORDER_DEPTH ? order_tag[slot+1] : '0;
        order_time[slot] <= slot + 1 < ORDER_DEPTH ? order_time[slot+1] : '0;
      end
      if (order_push && slot == 32'(order_count) - 32'(order_pop)) begin
        order_tag[slot]  <= grant_tag;
        order_time[slot] <= cycle;
      end
    end
  end

  logic [2:0] in_flight;

  assign in_flight = 3'(dut.valid_s1 && dut.qpn_s1 == track_qpn) +
      3'(dut.valid_s2 && dut.qpn_s2 == track_qpn) + 3'(valid_s3 && qpn_s3 == track_qpn) +
      3'(valid_s4 && qpn_s4 == track_qpn) + 3'(valid_s5 && qpn_s5 == track_qpn);

  // Owner of the tracked block
  logic                 owned;
  logic [VDL_QPN_W-1:0] owner;
  logic                 track_alloc;
  logic                 track_free;
  logic                 track_claim;

  assign track_alloc = alloc && alloc_bank == track_bank && alloc_index == track_index;
  assign track_free = track_bank ? free[1] && free_index_odd == track_index :
      free[0] && free_index_even == track_index;
  assign track_claim = valid_s5 && entry_s5[VDL_CX_BLOCK_VALID_LSB+track_bank] &&
      (track_bank ? entry_s5[VDL_CX_BLOCK_ODD_LSB+1+:INDEX_W] == track_index :
       entry_s5[VDL_CX_BLOCK_EVEN_LSB+1+:INDEX_W] == track_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= 1'b0;
      owner <= '0;
    end else if (track_alloc) begin
      owned <= 1'b1;
      owner <= qpn_s4;
    end else if (track_free) begin
      owned <= 1'b0;
    end
  end

  // Hold length
  logic held_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_before <= 1'b0;
    else held_before <= hold_s1;
  end

`ifdef FORMAL
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Tracked QP and block are fixed for the run
  logic [VDL_QPN_W-1:0] track_qpn_first;
  logic                 track_bank_first;
  logic [  INDEX_W-1:0] track_index_first;

  always_ff @(posedge clk) begin
    track_qpn_first   <= track_qpn;
    track_bank_first  <= track_bank;
    track_index_first <= track_index;
  end

  always_comb begin
    if (started) begin
      assume (track_qpn == track_qpn_first);
      assume (track_bank == track_bank_first);
      assume (track_index == track_index_first);
    end
  end

  // The init sweep is cut, so ops start at once on whatever the RAMs hold.
  always_comb assume (dut.init_done && !dut.init_wr_en);

  // RAM models
  // The RAM read data are cut. We keep only the words the properties need and leave every
  // other read free, which the real RAM can only narrow down.
  logic                     entry_write;
  logic [    VDL_QPN_W-1:0] entry_write_qpn;
  logic [     VDL_CX_W-1:0] entry_write_data;
  logic                     entry_read;
  logic [    VDL_QPN_W-1:0] entry_read_qpn;
  logic                     block_read;
  logic [      INDEX_W-1:0] block_read_index;

  assign entry_write      = dut.valid_s5;
  assign entry_write_qpn  = dut.qpn_s5;
  assign entry_write_data = dut.writeback_entry_s5;
  assign entry_read       = dut.valid_s1 && !dut.hold_s1;
  assign entry_read_qpn   = dut.qpn_s1;
  assign block_read       = dut.valid_s3;
  assign block_read_index = track_bank ? dut.u_pool.rd_index_odd_s3 : dut.u_pool.rd_index_even_s3;

`ifdef CTX_OWNERSHIP
  // Ops name four QPs. Only their block fields are kept, and they start with no blocks.
  localparam TRACKED_QPS = 4;
  localparam CLAIM_W = VDL_CX_W - VDL_CX_BLOCK_VALID_LSB;

  logic [TRACKED_QPS-1:0][CLAIM_W-1:0] claim_ram;
  logic [    CLAIM_W-1:0] claim_read;

  always_ff @(posedge clk) begin
    if (!started) claim_ram <= '0;
    else if (entry_write) claim_ram[entry_write_qpn[1:0]] <= entry_write_data[VDL_CX_W-1-:CLAIM_W];
    if (entry_read) claim_read <= claim_ram[entry_read_qpn[1:0]];
  end

  always_comb begin
    assume (rxo_ctx_req_qpn < TRACKED_QPS && loss_ctx_req_qpn < TRACKED_QPS);
    assume (tmr_ctx_req_qpn < TRACKED_QPS && sq_ctx_req_qpn < TRACKED_QPS);
    assume (host_ctx_req_qpn < TRACKED_QPS && obs_ctx_snap_qpn < TRACKED_QPS);
    assume (dma_ctx_err_qpn < TRACKED_QPS && sq_ctx_err_qpn < TRACKED_QPS);
    assume (host_ctx_err_qpn < TRACKED_QPS && dut.drain_qpn < TRACKED_QPS);
    assume (dut.ram_entry_s2[VDL_CX_W-1-:CLAIM_W] == claim_read);
  end
`else
  logic [     VDL_CX_W-1:0] entry_ram;
  logic [     VDL_CX_W-1:0] entry_read_data;
  logic                     entry_read_tracked;
  logic [VDL_POOL_BITS-1:0] block_ram;
  logic [VDL_POOL_BITS-1:0] block_read_data;
  logic                     block_read_tracked;

  always_ff @(posedge clk) begin
    if (entry_write && entry_write_qpn == track_qpn) entry_ram <= entry_write_data;
    if (entry_read) begin
      entry_read_tracked <= entry_read_qpn == track_qpn;
      entry_read_data    <= entry_ram;
    end
    if (pool_write && pool_write_bank == track_bank && pool_write_index == track_index) begin
      block_ram <= pool_write_data;
    end
    if (block_read) begin
      block_read_tracked <= block_read_index == track_index;
      block_read_data    <= block_ram;
    end
  end

  always_comb begin
    if (!started) begin
      assume (entry_copy == entry_ram);
      assume (block_copy == block_ram && block_known);
      assume (!entry_read_tracked && !block_read_tracked);
    end
    if (entry_read_tracked) assume (dut.ram_entry_s2 == entry_read_data);
    if (block_read_tracked) begin
      assume ((track_bank ? dut.u_pool.ram_odd[VDL_POOL_BITS-1:0] :
               dut.u_pool.ram_even[VDL_POOL_BITS-1:0]) == block_read_data);
    end
  end

  a_copies_agree :
  assert property (@(posedge clk) !started || (entry_copy == entry_ram && block_copy == block_ram));

  a_entry_current :
  assert property (@(posedge clk) !rst_n || !track_entry_read || entry_s4 == entry_expected);

  a_block_current :
  assert property (@(posedge clk) !rst_n || !track_block_read ||
      (track_bank ? block_odd_s4 : block_even_s4) == block_expected);
`endif

  a_one_per_modify :
  assert property (@(posedge clk) !rst_n || !(valid_s3 && valid_s4 && qpn_s3 == qpn_s4));

  a_hold_one_cycle :
  assert property (@(posedge clk) !rst_n || !(hold_s1 && held_before));

  a_grant_order :
  assert property (@(posedge clk) !rst_n || !order_pop ||
      (order_count != 0 && tag_s5 == order_tag[0]));

  a_order_count :
  assert property (@(posedge clk) !rst_n || order_count == in_flight);

  a_order_latency :
  assert property (@(posedge clk) !rst_n || !order_pop || order_age == 4'd5 || order_age == 4'd6);

  a_order_depth :
  assert property (@(posedge clk) !rst_n || order_count < 3'd4);

`ifdef CTX_OWNERSHIP
  logic track_map_free;
  logic [TRACKED_QPS-1:0] ram_claims;

  assign track_map_free = track_bank ? dut.u_pool.free_map[1][track_index] :
      dut.u_pool.free_map[0][track_index];

  always_comb begin
    for (int qp = 0; qp < TRACKED_QPS; qp++) begin
      ram_claims[qp] = claim_ram[qp][track_bank] && (track_bank ?
          claim_ram[qp][VDL_CX_BLOCK_ODD_LSB-VDL_CX_BLOCK_VALID_LSB+1+:INDEX_W] == track_index :
          claim_ram[qp][VDL_CX_BLOCK_EVEN_LSB-VDL_CX_BLOCK_VALID_LSB+1+:INDEX_W] == track_index);
    end
  end

  a_map_matches_owner :
  assert property (@(posedge clk) !rst_n || track_map_free == !owned);

  a_ram_claims_owner :
  assert property (@(posedge clk) !rst_n || (!owned || owner < TRACKED_QPS) && (ram_claims == '0 ||
      owned && ram_claims == TRACKED_QPS'(1) << owner[1:0]));

  a_alloc_free_block :
  assert property (@(posedge clk) !rst_n || !track_alloc || !owned);

  a_free_by_owner :
  assert property (@(posedge clk) !rst_n || !track_free || (owned && qpn_s5 == owner));

  a_claim_by_owner :
  assert property (@(posedge clk) !rst_n || !track_claim || (owned && qpn_s5 == owner));
`endif
`endif

endmodule
