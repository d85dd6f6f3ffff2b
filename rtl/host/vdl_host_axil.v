// AXI4-Lite slave front end, one write and one read in flight
module vdl_host_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    wr_valid,
    wr_addr,
    wr_data,
    wr_accept,
    rd_valid,
    rd_addr,
    rd_data,
    rd_done
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // AXI4-Lite
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // Only full-word accesses are defined, so the byte offset within the word is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [VDL_AXIL_DATA_W-1:0] s_axil_wdata;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output wire [2-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VDL_AXIL_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [VDL_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [2-1:0] s_axil_rresp;

  // Register write
  output reg wr_valid;
  output reg [VDL_AXIL_ADDR_W-1:0] wr_addr;
  output reg [VDL_AXIL_DATA_W-1:0] wr_data;
  input wire wr_accept;

  // Register read
  output reg rd_valid;
  output reg [VDL_AXIL_ADDR_W-1:0] rd_addr;
  input wire [VDL_AXIL_DATA_W-1:0] rd_data;
  input wire rd_done;

  localparam [1:0] RESP_OKAY = 2'b00;

  reg  alive;
  wire write_take;
  wire read_take;

  // The readies come from flops that are clear in reset, so nothing is taken until the first
  // clock edge after rst_n rises.
  assign write_take = alive && !wr_valid && !s_axil_bvalid && s_axil_awvalid && s_axil_wvalid;
  assign read_take = alive && !rd_valid && !s_axil_rvalid && s_axil_arvalid;

  assign s_axil_awready = write_take;
  assign s_axil_wready = write_take;
  assign s_axil_arready = read_take;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_rresp = RESP_OKAY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Write channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_addr <= {VDL_AXIL_ADDR_W{1'b0}};
      wr_data <= {VDL_AXIL_DATA_W{1'b0}};
      s_axil_bvalid <= 1'b0;
    end else begin
      if (write_take) begin
        wr_valid <= 1'b1;
        wr_addr  <= {s_axil_awaddr[VDL_AXIL_ADDR_W-1:2], 2'b00};
        wr_data  <= s_axil_wdata;
      end else if (wr_valid && wr_accept) begin
        wr_valid <= 1'b0;
      end

      if (wr_valid && wr_accept) s_axil_bvalid <= 1'b1;
      else if (s_axil_bready) s_axil_bvalid <= 1'b0;
    end
  end

  // Read channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_addr <= {VDL_AXIL_ADDR_W{1'b0}};
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= {VDL_AXIL_DATA_W{1'b0}};
    end else begin
      if (read_take) begin
        rd_valid <= 1'b1;
        rd_addr  <= {s_axil_araddr[VDL_AXIL_ADDR_W-1:2], 2'b00};
      end else if (rd_valid && rd_done) begin
        rd_valid <= 1'b0;
      end

      if (rd_valid && rd_done) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= rd_data;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
