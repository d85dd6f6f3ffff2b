// Four-state reset check of one vdl_top: control outputs low in reset, known after it
`timescale 1ns / 10ps
module vdl_reset_check;

  localparam RESET_CYCLES = 16;
  localparam SWEEP_CYCLES = 4096;
  localparam AFTER_CYCLES = 512;
  localparam TCK_HALF = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tck = 1'b0;
  logic trst_n = 1'b0;

  wire [5:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  wire [511:0] m_axi_wdata;
  wire [63:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [5:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [63:0] irq_cq;
  wire irq_err;
  wire [511:0] tx_axis_tdata;
  wire [63:0] tx_axis_tkeep;
  wire tx_axis_tlast;
  wire tx_axis_tvalid;
  wire rx_axis_tready;
  wire tdo;
  wire tdo_en;

  // Idle inputs at known values
  vdl_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid(6'd0),
      .m_axi_bresp(2'd0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(6'd0),
      .m_axi_rdata(512'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .s_axil_awaddr(16'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr(16'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .irq_cq(irq_cq),
      .irq_err(irq_err),
      .tx_axis_tdata(tx_axis_tdata),
      .tx_axis_tkeep(tx_axis_tkeep),
      .tx_axis_tlast(tx_axis_tlast),
      .tx_axis_tvalid(tx_axis_tvalid),
      .tx_axis_tready(1'b1),
      .rx_axis_tdata(512'd0),
      .rx_axis_tkeep(64'd0),
      .rx_axis_tlast(1'b0),
      .rx_axis_tuser(1'b0),
      .rx_axis_tvalid(1'b0),
      .rx_axis_tready(rx_axis_tready),
      .tck(tck),
      .trst_n(trst_n),
      .tms(1'b1),
      .tdi(1'b0),
      .tdo(tdo),
      .tdo_en(tdo_en)
  );

  always #1.302 clk = ~clk;
  always #(1.302 * TCK_HALF) tck = ~tck;

  integer cycle = 0;
  integer first_cycle[string];
  integer count[string];

  task automatic fault(input string name);
    if (!count.exists(name)) begin
      count[name] = 0;
      first_cycle[name] = cycle;
    end
    count[name] = count[name] + 1;
  endtask

  // Every AXI and stream output must be low in reset, and the control outputs known after it
  task automatic in_reset(input string name, input logic [511:0] value);
    if (value !== 512'd0) fault({name, " not low in reset"});
  endtask

  task automatic after_reset(input string name, input logic [63:0] value);
    if ($isunknown(value)) fault({name, " unknown after reset"});
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && cycle >= 2) begin
      in_reset("m_axi_awid", m_axi_awid);
      in_reset("m_axi_awaddr", m_axi_awaddr);
      in_reset("m_axi_awlen", m_axi_awlen);
      in_reset("m_axi_awsize", m_axi_awsize);
      in_reset("m_axi_awburst", m_axi_awburst);
      in_reset("m_axi_awvalid", m_axi_awvalid);
      in_reset("m_axi_wdata", m_axi_wdata);
      in_reset("m_axi_wstrb", m_axi_wstrb);
      in_reset("m_axi_wlast", m_axi_wlast);
      in_reset("m_axi_wvalid", m_axi_wvalid);
      in_reset("m_axi_bready", m_axi_bready);
      in_reset("m_axi_arid", m_axi_arid);
      in_reset("m_axi_araddr", m_axi_araddr);
      in_reset("m_axi_arlen", m_axi_arlen);
      in_reset("m_axi_arsize", m_axi_arsize);
      in_reset("m_axi_arburst", m_axi_arburst);
      in_reset("m_axi_arvalid", m_axi_arvalid);
      in_reset("m_axi_rready", m_axi_rready);
      in_reset("s_axil_awready", s_axil_awready);
      in_reset("s_axil_wready", s_axil_wready);
      in_reset("s_axil_bresp", s_axil_bresp);
      in_reset("s_axil_bvalid", s_axil_bvalid);
      in_reset("s_axil_arready", s_axil_arready);
      in_reset("s_axil_rdata", s_axil_rdata);
      in_reset("s_axil_rresp", s_axil_rresp);
      in_reset("s_axil_rvalid", s_axil_rvalid);
      in_reset("tx_axis_tdata", tx_axis_tdata);
      in_reset("tx_axis_tkeep", tx_axis_tkeep);
      in_reset("tx_axis_tlast", tx_axis_tlast);
      in_reset("tx_axis_tvalid", tx_axis_tvalid);
      in_reset("rx_axis_tready", rx_axis_tready);
    end
    if (rst_n) begin
      after_reset("m_axi_awvalid", m_axi_awvalid);
      after_reset("m_axi_wvalid", m_axi_wvalid);
      after_reset("m_axi_wlast", m_axi_wlast);
      after_reset("m_axi_bready", m_axi_bready);
      after_reset("m_axi_arvalid", m_axi_arvalid);
      after_reset("m_axi_rready", m_axi_rready);
      after_reset("s_axil_awready", s_axil_awready);
      after_reset("s_axil_wready", s_axil_wready);
      after_reset("s_axil_bvalid", s_axil_bvalid);
      after_reset("s_axil_arready", s_axil_arready);
      after_reset("s_axil_rvalid", s_axil_rvalid);
      after_reset("irq_cq", irq_cq);
      after_reset("irq_err", irq_err);
      after_reset("tx_axis_tvalid", tx_axis_tvalid);
      after_reset("tx_axis_tlast", tx_axis_tlast);
      after_reset("rx_axis_tready", rx_axis_tready);
      after_reset("tdo_en", tdo_en);
    end
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    trst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SWEEP_CYCLES + AFTER_CYCLES) @(posedge clk);
    if (rx_axis_tready !== 1'b1) fault("rx_axis_tready not high after the init sweep");
    foreach (count[name]) begin
      $display("%s: %0d cycles from cycle %0d", name, count[name], first_cycle[name]);
    end
    if (count.num() > 0) begin
      $error("%0d checks failed", count.num());
    end else begin
      $display("outputs low in reset and control outputs known for %0d cycles after it",
               SWEEP_CYCLES + AFTER_CYCLES);
    end
    $finish;
  end

endmodule
