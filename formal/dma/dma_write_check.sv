// Write numbering and fence check around the write side of vdl_dma
module dma_write_check (
    clk,
    rst_n,
    pw_valid,
    pw_addr,
    pw_len,
    pw_data_valid,
    cw_valid,
    cw_addr,
    cw_len,
    cw_data_valid,
    aw_ready,
    w_ready,
    b_valid,
    b_resp,
    err_ready
);

  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  `include "vdl_ctx.vh"

  localparam REACH_W = 22;
  localparam WAITING_DEPTH = 32;

  input logic clk;
  input logic rst_n;
  input logic pw_valid;
  input logic [REACH_W-1:0] pw_addr;
  input logic [VDL_DMA_LEN_W-1:0] pw_len;
  input logic pw_data_valid;
  input logic cw_valid;
  input logic [REACH_W-1:0] cw_addr;
  input logic [VDL_DMA_LEN_W-1:0] cw_len;
  input logic cw_data_valid;
  input logic aw_ready;
  input logic w_ready;
  input logic b_valid;
  input logic [1:0] b_resp;
  input logic err_ready;

  logic pw_ready;
  logic cw_ready;
  logic [VDL_WSEQ_W-1:0] seq;
  logic [VDL_WSEQ_W-1:0] done_seq;
  logic aw_valid;
  logic w_valid;
  logic w_last;
  logic b_ready;
  logic err_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  vdl_dma_wr dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pw_valid     (pw_valid),
      .pw_ready     (pw_ready),
      .pw_addr      (VDL_ADDR_W'(pw_addr)),
      .pw_len       (pw_len),
      .pw_qpn       ('0),
      .pw_data_valid(pw_data_valid),
      .pw_data      ('0),
      .pw_data_ready(),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw_addr      (VDL_ADDR_W'(cw_addr)),
      .cw_len       (cw_len),
      .cw_qpn       ('0),
      .cw_data_valid(cw_data_valid),
      .cw_data      ('0),
      .cw_data_ready(),
      .seq          (seq),
      .done_seq     (done_seq),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_addr      (),
      .aw_len       (),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (),
      .w_strb       (),
      .w_last       (w_last),
      .b_valid      (b_valid),
      .b_ready      (b_ready),
      .b_resp       (b_resp),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err_qpn      (),
      .err_seq      (),
      .mark_valid   (1'b0),
      .mark_qpn     ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic accept;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;

  assign accept      = pw_valid && pw_ready || cw_valid && cw_ready;
  assign aw_fire     = aw_valid && aw_ready;
  assign w_last_fire = w_valid && w_ready && w_last;
  assign b_fire      = b_valid && b_ready;

  // A write that crosses 4 KB is two bursts and needs both responses.
  logic [VDL_DMA_LEN_W-1:0] end_offset;
  logic                     split_in;

  assign end_offset = pw_valid && pw_ready ? {1'b0, pw_addr[11:0]} + pw_len - 1'b1 :
      {1'b0, cw_addr[11:0]} + cw_len - 1'b1;
  assign split_in = end_offset[12];

  // Writes waiting for their responses, oldest in bit 0
  logic [WAITING_DEPTH-1:0] split;
  logic [              5:0] waiting;
  logic                     half_answered;
  logic                     write_done;
  logic [   VDL_WSEQ_W-1:0] accepted;
  logic [   VDL_WSEQ_W-1:0] answered;
  logic [              7:0] aw_count;
  logic [              7:0] w_count;
  logic [              7:0] b_count;
  logic [   VDL_WSEQ_W-1:0] done_before;
  logic                     err_before;
  logic [WAITING_DEPTH-1:0] split_next;

  assign write_done = b_fire && waiting != 0 && (!split[0] || half_answered);

  always_comb begin
    split_next = write_done ? split >> 1 : split;
    if (accept) split_next[waiting-6'(write_done)] = split_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split         <= '0;
      waiting       <= '0;
      half_answered <= 1'b0;
      accepted      <= '0;
      answered      <= '0;
      aw_count      <= '0;
      w_count       <= '0;
      b_count       <= '0;
      done_before   <= '0;
      err_before    <= 1'b0;
    end else begin
      split    <= split_next;
      waiting  <= waiting + 6'(accept) - 6'(write_done);
      accepted <= accepted + VDL_WSEQ_W'(accept);
      answered <= answered + VDL_WSEQ_W'(write_done);
      aw_count <= aw_count + 8'(aw_fire);
      w_count  <= w_count + 8'(w_last_fire);
      b_count  <= b_count + 8'(b_fire);
      if (b_fire && waiting != 0) half_answered <= !write_done;
      done_before <= done_seq;
      err_before  <= err_valid;
    end
  end

  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

`ifdef FORMAL
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Lengths of 1 to 4,096 bytes, and a response only for a burst with its address and
  // last data beat taken
  always_comb begin
    assume (pw_len != 0 && pw_len <= 13'd4096 && cw_len != 0 && cw_len <= 13'd4096);
    if (b_valid) assume (b_count != aw_count && b_count != w_count);
  end

  a_write_number :
  assert property (@(posedge clk) !rst_n || seq == accepted);

  // The fence holds at a failed write until the context takes its error request, and then
  // catches up with the writes answered meanwhile in one step
  a_fence_step :
  assert property (@(posedge clk) !rst_n || !settled || err_before ||
      done_seq == done_before || done_seq == done_before + 1'b1);

  a_fence_behind :
  assert property (@(posedge clk) !rst_n || err_valid || VDL_WSEQ_W'(answered - done_seq) <= 16'd1);

  a_waiting_room :
  assert property (@(posedge clk) !rst_n || waiting < WAITING_DEPTH);
`endif

endmodule
