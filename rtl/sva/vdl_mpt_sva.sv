// Checkers for vdl_mpt and its cache and miss tables
/* verilator lint_off SYNCASYNCNET */  // rst_n is sampled here only to disable the assertions
module vdl_mpt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        host_mpt_wr_valid,
    input logic [ 3:0] cmd_state,
    input logic        mpt_dma_pgl_valid,
    input logic        dma_mpt_pgl_ready,
    input logic [63:0] mpt_dma_pgl_addr,
    input logic [ 7:0] mpt_dma_pgl_tag,
    input logic        dma_mpt_pgl_rd_valid,
    input logic        dma_mpt_pgl_rd_first,
    input logic        dma_mpt_pgl_rd_last,
    input logic        mpt_sq_req_ready,
    input logic        mpt_rxo_req_ready,
    input logic        mpt_sq_rsp_valid,
    input logic        mpt_rxo_rsp_valid,
    input logic        mpt_host_wr_done,
    input logic        replay_valid,
    input logic        sweep_done,
    input logic [ 9:0] mpt_dma_pgl_qpn,
    input logic        mpt_dma_pgl_stale,
    input logic [ 9:0] sq_mpt_req_qpn,
    input logic [ 9:0] rxo_mpt_req_qpn,
    input logic        qp_mark,
    input logic [ 9:0] host_qp_wr_qpn
);

  // Reset
  // Checked from the second edge in reset, because a reset held from time zero has no falling
  // edge in simulation and the flops only clear at the first clock.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !mpt_sq_req_ready && !mpt_rxo_req_ready && !mpt_dma_pgl_valid && !mpt_sq_rsp_valid &&
      !mpt_rxo_rsp_valid && !mpt_host_wr_done);

  a_no_request_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_done |-> !mpt_sq_req_ready && !mpt_rxo_req_ready);

  // One request a cycle in total
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(mpt_sq_req_ready && mpt_rxo_req_ready));

  // A replay takes stage 0, so no port is granted with it
  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> !mpt_sq_req_ready && !mpt_rxo_req_ready);

  // Region commands come one at a time
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) host_mpt_wr_valid |-> cmd_state == 4'd0);

  // Page-list reads
  a_pgl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_dma_pgl_valid && !dma_mpt_pgl_ready |=> mpt_dma_pgl_valid &&
      $stable(
      {mpt_dma_pgl_addr, mpt_dma_pgl_tag}
  ));

  a_pgl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_dma_pgl_valid |-> mpt_dma_pgl_addr[5:0] == 6'd0);

  a_pgl_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mpt_pgl_rd_valid |-> dma_mpt_pgl_rd_first && dma_mpt_pgl_rd_last);

  // Once a QP is reset, every page-list read charged to it is of a request taken before, until
  // a request of the QP is taken again, so each such read must be marked.
  logic [1023:0] quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1024'd0;
    end else begin
      if (mpt_sq_req_ready) quiet[sq_mpt_req_qpn] <= 1'b0;
      if (mpt_rxo_req_ready) quiet[rxo_mpt_req_qpn] <= 1'b0;
      if (qp_mark) quiet[host_qp_wr_qpn] <= 1'b1;
    end
  end

  a_pgl_stale_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_dma_pgl_valid && quiet[mpt_dma_pgl_qpn] |-> mpt_dma_pgl_stale);

  c_pgl_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      mpt_dma_pgl_valid && dma_mpt_pgl_ready && mpt_dma_pgl_stale);

  c_command :
  cover property (@(posedge clk) mpt_host_wr_done);
  c_replay :
  cover property (@(posedge clk) replay_valid);

endmodule

bind vdl_mpt vdl_mpt_sva u_vdl_mpt_sva (.*);

// The cache never holds one line twice
module vdl_mpt_cache_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fill_valid,
    input logic [39:0] fill_tag,
    input logic [63:0] line_valid,
    input logic [39:0] tag       [0:63]
);

  logic [63:0] fill_match;

  always_comb begin
    for (int way = 0; way < 64; way++) fill_match[way] = line_valid[way] && tag[way] == fill_tag;
  end

  a_fill_new_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_match == 64'd0);

endmodule

bind vdl_mpt_cache vdl_mpt_cache_sva u_vdl_mpt_cache_sva (.*);

// Fetches and waiting requests
module vdl_mpt_miss_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] fetch_busy,
    input logic [ 7:0] fetch_sent,
    input logic        pgl_rd_valid,
    input logic [ 7:0] pgl_rd_tag,
    input logic        alloc_fetch_a_s4,
    input logic        alloc_fetch_b_s4,
    input logic        alloc_wait_s4,
    input logic        free_fetch_one_s4,
    input logic        free_fetch_two_s4,
    input logic        free_wait_s4,
    input logic        owner_holds_s4,
    input logic        pgl_valid,
    input logic        pgl_ready,
    input logic [ 7:0] pgl_tag,
    input logic [ 9:0] pgl_qpn,
    input logic [ 9:0] drain_qpn,
    input logic        drain_busy,
    input logic        pgl_stale,
    input logic        pgl_rd_err,
    input logic        mark_valid,
    input logic [ 9:0] mark_qpn,
    input logic [15:0] wait_err,
    input logic        retry_valid,
    input logic        retry_taken
);

  // A returned line belongs to a fetch that was sent and not yet answered
  a_return_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgl_rd_valid |-> pgl_rd_tag < 8'd8 && fetch_busy[pgl_rd_tag[2:0]] &&
      fetch_sent[pgl_rd_tag[2:0]]);

  a_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_fetch_a_s4 || alloc_fetch_b_s4) |-> free_fetch_one_s4);

  a_two_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fetch_a_s4 && alloc_fetch_b_s4 |-> free_fetch_two_s4);

  // A QP that holds a fetch never takes one of the last 2 free
  a_owner_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_fetch_a_s4 || alloc_fetch_b_s4) && owner_holds_s4 |->
      $countones(
      ~fetch_busy
  ) - int'(alloc_fetch_a_s4) - int'(alloc_fetch_b_s4) >= 2);

  c_owner_refused :
  cover property (@(posedge clk) owner_holds_s4 && $countones(~fetch_busy) == 2);

  a_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wait_s4 |-> free_wait_s4);

  c_eight_fetches :
  cover property (@(posedge clk) fetch_busy == 8'hFF);

  // Line reads out at the host, by tag, with the QP they were made for. The drain query must
  // show busy for a QP with any of them out.
  logic [7:0] read_out;
  logic [9:0] read_qpn[8];
  logic [7:0] read_match;
  logic [7:0] read_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_out <= '0;
    else begin
      if (pgl_rd_valid) read_out[pgl_rd_tag[2:0]] <= 1'b0;
      if (pgl_valid && pgl_ready) begin
        read_out[pgl_tag[2:0]] <= 1'b1;
        read_qpn[pgl_tag[2:0]] <= pgl_qpn;
      end
    end
  end

  // Stale reads as sent, and marked while out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_stale <= '0;
    else begin
      for (int tag = 0; tag < 8; tag++)
      if (mark_valid && read_out[tag] && read_qpn[tag] == mark_qpn) read_stale[tag] <= 1'b1;
      if (pgl_valid && pgl_ready) read_stale[pgl_tag[2:0]] <= pgl_stale;
    end
  end

  // A stale read that fails fails no waiter, so no request is answered failed for it. Its
  // line reaches the waiters two edges after the data, and lines return one per cycle.
  logic stale_error;
  assign stale_error = pgl_rd_valid && pgl_rd_err && (read_stale[pgl_rd_tag[2:0]] ||
      (mark_valid && read_qpn[pgl_rd_tag[2:0]] == mark_qpn));

  a_stale_error_fails_none :
  assert property (@(posedge clk) disable iff (!rst_n) stale_error |-> ##2 (wait_err & ~$past(
      wait_err
  )) == 16'd0);

  c_stale_error :
  cover property (@(posedge clk) disable iff (!rst_n) stale_error);

  // The retry register holds its request until stage 0 takes it
  a_retry_held :
  assert property (@(posedge clk) disable iff (!rst_n) retry_valid && !retry_taken |=> retry_valid);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_valid && retry_taken);

  always_comb begin
    for (int tag = 0; tag < 8; tag++) read_match[tag] = read_out[tag] && read_qpn[tag] == drain_qpn;
  end

  a_drain_busy :
  assert property (@(posedge clk) disable iff (!rst_n) read_match != '0 |-> drain_busy);

  c_drain_busy :
  cover property (@(posedge clk) drain_busy);

endmodule

bind vdl_mpt_miss vdl_mpt_miss_sva u_vdl_mpt_miss_sva (.*);

// Per-QP lines agree with the cache
module vdl_mpt_lines_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        page_list_s4,
    input logic        replay_s4,
    input logic        hit_a_s4,
    input logic        line_hit_a_s4,
    input logic [63:0] cache_page_a_s5,
    input logic [63:0] line_page_a_s5,
    input logic        fill_valid,
    input logic        inval_valid
);

  // A page held both in the cache and in a QP's line was read from the same page list
  a_line_matches_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_list_s4 && !replay_s4 && hit_a_s4 && line_hit_a_s4 |=>
      cache_page_a_s5 == line_page_a_s5);

  // A rewrite waits for every fetch, so no line arrives while lines are dropped
  a_no_fill_on_inval :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && inval_valid));

  c_line_hit :
  cover property (@(posedge clk) page_list_s4 && !replay_s4 && !hit_a_s4 && line_hit_a_s4);

endmodule

bind vdl_mpt vdl_mpt_lines_sva u_vdl_mpt_lines_sva (.*);

// Region rewrites and the rxo slots
module vdl_mpt_rewrite_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       mpt_rxo_rsp_valid,
    input logic [7:0] mpt_rxo_rsp_tag,
    input logic       rxo_mpt_free_valid,
    input logic [7:0] rxo_mpt_free_tag,
    input logic       old_held,
    input logic       fence_passed,
    input logic       sq_mpt_old_busy,
    input logic [2:0] settle,
    input logic       mpt_host_wr_done,
    input logic [3:0] mpt_host_wr_status
);

  // The slot table covers every tag vdl_rxo uses
  a_rxo_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_rxo_rsp_valid |-> mpt_rxo_rsp_tag < 8'd16);

  a_rxo_free_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxo_mpt_free_valid |-> rxo_mpt_free_tag < 8'd16);

  // A rewrite completes only with no old translation held and its fence passed
  a_rewrite_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_host_wr_done && mpt_host_wr_status == 4'd0 |-> !old_held && $past(
      fence_passed
  ));

  c_rewrite_waits :
  cover property (@(posedge clk) old_held);

  // Nor while sq still reads through the old entry
  a_rewrite_sq_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      mpt_host_wr_done && mpt_host_wr_status == 4'd0 |-> !sq_mpt_old_busy && settle == 3'd0);

  c_rewrite_waits_sq :
  cover property (@(posedge clk) settle == 3'd0 && sq_mpt_old_busy);

endmodule

bind vdl_mpt vdl_mpt_rewrite_sva u_vdl_mpt_rewrite_sva (.*);
