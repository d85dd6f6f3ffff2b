// Global, class and counter registers, interrupt status and counter readout
module vdl_host_regs (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_valid,
    rd_addr,
    rd_data,
    rd_done,
    init_done,
    cmd_busy,
    cq_overflow,
    irq_err,
    upd_valid,
    upd_qpn,
    upd_to_error,
    upd_err_cause,
    cfg_mac,
    cfg_ip,
    cfg_udp_port,
    cfg_tx_enable,
    cfg_rx_enable,
    cfg_tick,
    cfg_rto_min,
    cfg_rto_max,
    cfg_rto_init,
    cfg_class_type,
    cfg_class_share,
    cfg_class_rate,
    cfg_pool_resv,
    cfg_pool_limit,
    cfg_cnt_qp_sel,
    obs_rd_valid,
    obs_rd_index,
    obs_rd_done,
    obs_rd_data,
    mpt_hit_count,
    mpt_miss_count
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_regs.vh"
  `include "vdl_host_fmt.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Register access
  input wire wr_en;
  input wire [VDL_AXIL_ADDR_W-1:0] wr_addr;
  input wire [VDL_AXIL_DATA_W-1:0] wr_data;
  input wire rd_valid;
  input wire [VDL_AXIL_ADDR_W-1:0] rd_addr;
  output reg [VDL_AXIL_DATA_W-1:0] rd_data;
  output wire rd_done;

  // Status sources
  input wire init_done;
  input wire cmd_busy;
  input wire cq_overflow;
  output wire irq_err;
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire upd_to_error;
  input wire [VDL_ST_W-1:0] upd_err_cause;

  // Configuration
  output wire [VDL_MAC_W-1:0] cfg_mac;
  output wire [VDL_IP_W-1:0] cfg_ip;
  output wire [VDL_PORT_W-1:0] cfg_udp_port;
  output wire cfg_tx_enable;
  output wire cfg_rx_enable;
  output wire [VDL_TICK_W-1:0] cfg_tick;
  output wire [VDL_TICK_W-1:0] cfg_rto_min;
  output wire [VDL_TICK_W-1:0] cfg_rto_max;
  output wire [VDL_TICK_W-1:0] cfg_rto_init;
  output wire [VDL_NUM_CLASS*VDL_CLASS_TYPE_W-1:0] cfg_class_type;
  output wire [VDL_NUM_CLASS*VDL_SHARE_W-1:0] cfg_class_share;
  output wire [VDL_NUM_CLASS*VDL_RATE_W-1:0] cfg_class_rate;
  output wire [VDL_NUM_CLASS*VDL_POOL_BLOCK_W-1:0] cfg_pool_resv;
  output wire [VDL_NUM_CLASS*(VDL_POOL_BLOCK_W+1)-1:0] cfg_pool_limit;
  output wire [VDL_NUM_CNT_QP*VDL_QPN_W-1:0] cfg_cnt_qp_sel;

  // Counter readout
  output reg obs_rd_valid;
  output reg [VDL_CNT_INDEX_W-1:0] obs_rd_index;
  input wire obs_rd_done;
  input wire [VDL_CNT_W-1:0] obs_rd_data;

  // Translation counts
  input wire [VDL_AXIL_DATA_W-1:0] mpt_hit_count;
  input wire [VDL_AXIL_DATA_W-1:0] mpt_miss_count;

  localparam IRQ_W = 3;
  localparam SLOT_W = $clog2(VDL_NUM_CNT_QP);
  localparam CNT_HI_W = VDL_CNT_W - VDL_AXIL_DATA_W;
  localparam POOL_LIMIT_W = VDL_POOL_BLOCK_W + 1;
  localparam [VDL_TICK_W-1:0] TICK_RESET = 16'd384;
  localparam [VDL_TICK_W-1:0] RTO_MIN_RESET = 16'd50;
  localparam [VDL_TICK_W-1:0] RTO_MAX_RESET = 16'd50000;
  localparam [VDL_TICK_W-1:0] RTO_INIT_RESET = 16'd1000;
  localparam [VDL_PORT_W-1:0] UDP_PORT_RESET = 16'h5644;
  localparam [VDL_SHARE_W-1:0] SHARE_RESET = 8'h20;
  localparam [POOL_LIMIT_W-1:0] POOL_LIMIT_RESET = 9'h080;
  localparam CLASS_SHARE_LSB = 8;
  localparam POOL_LIMIT_LSB = 8;
  localparam ERR_CAUSE_LSB = 16;
  localparam [VDL_AXIL_ADDR_W-1:0] CLASS_END = VDL_REG_CLASS_BASE + VDL_NUM_CLASS * VDL_REG_CLASS_STRIDE;
  localparam [VDL_AXIL_ADDR_W-1:0] CNT_SEL_END = VDL_REG_CNT_QP_SEL + VDL_NUM_CNT_QP * 4;

  // Global registers
  reg [1:0] ctrl;
  reg [VDL_AXIL_DATA_W-1:0] mac_lo;
  reg [VDL_MAC_W-VDL_AXIL_DATA_W-1:0] mac_hi;
  reg [VDL_IP_W-1:0] ip_addr;
  reg [VDL_PORT_W-1:0] udp_port;
  reg [VDL_TICK_W-1:0] tick;
  reg [VDL_TICK_W-1:0] rto_min;
  reg [VDL_TICK_W-1:0] rto_max;
  reg [VDL_TICK_W-1:0] rto_init;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg [VDL_QPN_W-1:0] err_qpn;
  reg [VDL_ST_W-1:0] err_cause;

  // Class and counter registers
  reg [VDL_CLASS_TYPE_W-1:0] class_type[0:VDL_NUM_CLASS-1];
  reg [VDL_SHARE_W-1:0] class_share[0:VDL_NUM_CLASS-1];
  reg [VDL_RATE_W-1:0] class_rate[0:VDL_NUM_CLASS-1];
  reg [VDL_POOL_BLOCK_W-1:0] pool_resv[0:VDL_NUM_CLASS-1];
  reg [POOL_LIMIT_W-1:0] pool_limit[0:VDL_NUM_CLASS-1];
  reg [VDL_QPN_W-1:0] cnt_sel[0:VDL_NUM_CNT_QP-1];
  reg [VDL_CNT_INDEX_W-1:0] cnt_index;
  reg [CNT_HI_W-1:0] cnt_hi;
  reg cnt_waiting;

  wire wr_class = wr_en && wr_addr >= VDL_REG_CLASS_BASE && wr_addr < CLASS_END;
  wire wr_cnt_sel = wr_en && wr_addr >= VDL_REG_CNT_QP_SEL && wr_addr < CNT_SEL_END;
  wire [VDL_CLASS_W-1:0] wr_class_index = wr_addr[4+:VDL_CLASS_W];
  wire [VDL_CLASS_W-1:0] rd_class_index = rd_addr[4+:VDL_CLASS_W];
  wire rd_cnt_lo = rd_valid && rd_addr == VDL_REG_CNT_LO;
  wire upd_error = upd_valid && upd_to_error;
  wire [IRQ_W-1:0] irq_set;

  integer index;

  assign irq_set[VDL_IRQ_CQ_OVERFLOW] = cq_overflow;
  assign irq_set[VDL_IRQ_QP_ERROR] = upd_error;
  assign irq_set[VDL_IRQ_AXI_ERROR] = upd_error && upd_err_cause == VDL_ST_AXI_ERROR;
  assign irq_err = |(irq_status & irq_enable);

  // Global register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl <= 2'b00;
      mac_lo <= {VDL_AXIL_DATA_W{1'b0}};
      mac_hi <= {(VDL_MAC_W - VDL_AXIL_DATA_W) {1'b0}};
      ip_addr <= {VDL_IP_W{1'b0}};
      udp_port <= UDP_PORT_RESET;
      tick <= TICK_RESET;
      rto_min <= RTO_MIN_RESET;
      rto_max <= RTO_MAX_RESET;
      rto_init <= RTO_INIT_RESET;
      irq_enable <= {IRQ_W{1'b0}};
      cnt_index <= {VDL_CNT_INDEX_W{1'b0}};
    end else if (wr_en) begin
      case (wr_addr)
        VDL_REG_CTRL: ctrl <= wr_data[1:0];
        VDL_REG_MAC_LO: mac_lo <= wr_data;
        VDL_REG_MAC_HI: mac_hi <= wr_data[VDL_MAC_W-VDL_AXIL_DATA_W-1:0];
        VDL_REG_IP_ADDR: ip_addr <= wr_data;
        VDL_REG_UDP_PORT: udp_port <= wr_data[VDL_PORT_W-1:0];
        // A tick of zero cycles acts as one, and reads back as one.
        VDL_REG_TICK:
        tick <= wr_data[VDL_TICK_W-1:0] == {VDL_TICK_W{1'b0}} ? {{(VDL_TICK_W - 1) {1'b0}}, 1'b1} :
            wr_data[VDL_TICK_W-1:0];
        VDL_REG_RTO_MIN: rto_min <= wr_data[VDL_TICK_W-1:0];
        VDL_REG_RTO_MAX: rto_max <= wr_data[VDL_TICK_W-1:0];
        VDL_REG_RTO_INIT: rto_init <= wr_data[VDL_TICK_W-1:0];
        VDL_REG_IRQ_ENABLE: irq_enable <= wr_data[IRQ_W-1:0];
        VDL_REG_CNT_INDEX: cnt_index <= wr_data[VDL_CNT_INDEX_W-1:0];
        default: ;
      endcase
    end
  end

  // Interrupt status and newest error
  // A new event in the cycle of a write-one-to-clear keeps its bit set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_W{1'b0}};
      err_qpn <= {VDL_QPN_W{1'b0}};
      err_cause <= {VDL_ST_W{1'b0}};
    end else begin
      if (wr_en && wr_addr == VDL_REG_IRQ_STATUS) begin
        irq_status <= (irq_status & ~wr_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end

      if (upd_error) begin
        err_qpn   <= upd_qpn;
        err_cause <= upd_err_cause;
      end
    end
  end

  // Class registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < VDL_NUM_CLASS; index = index + 1) begin
        class_type[index]  <= VDL_CLASS_MINIMUM;
        class_share[index] <= SHARE_RESET;
        class_rate[index]  <= {VDL_RATE_W{1'b0}};
        pool_resv[index]   <= {VDL_POOL_BLOCK_W{1'b0}};
        pool_limit[index]  <= POOL_LIMIT_RESET;
      end
    end else if (wr_class) begin
      case (wr_addr[3:0])
        VDL_CLASS_CFG: begin
          class_type[wr_class_index]  <= wr_data[VDL_CLASS_TYPE_W-1:0];
          class_share[wr_class_index] <= wr_data[CLASS_SHARE_LSB+:VDL_SHARE_W];
        end
        VDL_CLASS_RATE: class_rate[wr_class_index] <= wr_data;
        VDL_CLASS_POOL: begin
          pool_resv[wr_class_index]  <= wr_data[VDL_POOL_BLOCK_W-1:0];
          pool_limit[wr_class_index] <= wr_data[POOL_LIMIT_LSB+:POOL_LIMIT_W];
        end
        default: ;
      endcase
    end
  end

  // Counter slot selection
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < VDL_NUM_CNT_QP; index = index + 1) begin
        cnt_sel[index] <= index[VDL_QPN_W-1:0];
      end
    end else if (wr_cnt_sel) begin
      cnt_sel[wr_addr[2+:SLOT_W]] <= wr_data[VDL_QPN_W-1:0];
    end
  end

  // Counter readout
  // A CNT_LO read asks the counter unit once and waits for its answer, which also fills CNT_HI.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_rd_valid <= 1'b0;
      obs_rd_index <= {VDL_CNT_INDEX_W{1'b0}};
      cnt_waiting <= 1'b0;
      cnt_hi <= {CNT_HI_W{1'b0}};
    end else begin
      obs_rd_valid <= rd_cnt_lo && !cnt_waiting;
      if (rd_cnt_lo && !cnt_waiting) begin
        obs_rd_index <= cnt_index;
        cnt_waiting  <= 1'b1;
      end else if (cnt_waiting && obs_rd_done) begin
        cnt_waiting <= 1'b0;
      end

      if (cnt_waiting && obs_rd_done) cnt_hi <= obs_rd_data[VDL_CNT_W-1:VDL_AXIL_DATA_W];
    end
  end

  assign rd_done = !rd_cnt_lo || (cnt_waiting && obs_rd_done);

  // Read mux
  always @(*) begin
    rd_data = {VDL_AXIL_DATA_W{1'b0}};
    if (rd_addr >= VDL_REG_CLASS_BASE && rd_addr < CLASS_END) begin
      case (rd_addr[3:0])
        VDL_CLASS_CFG: begin
          rd_data[VDL_CLASS_TYPE_W-1:0] = class_type[rd_class_index];
          rd_data[CLASS_SHARE_LSB+:VDL_SHARE_W] = class_share[rd_class_index];
        end
        VDL_CLASS_RATE: rd_data = class_rate[rd_class_index];
        VDL_CLASS_POOL: begin
          rd_data[VDL_POOL_BLOCK_W-1:0] = pool_resv[rd_class_index];
          rd_data[POOL_LIMIT_LSB+:POOL_LIMIT_W] = pool_limit[rd_class_index];
        end
        default: ;
      endcase
    end else if (rd_addr >= VDL_REG_CNT_QP_SEL && rd_addr < CNT_SEL_END) begin
      rd_data[VDL_QPN_W-1:0] = cnt_sel[rd_addr[2+:SLOT_W]];
    end else begin
      case (rd_addr)
        VDL_REG_ID: rd_data = VDL_ID_VALUE;
        VDL_REG_CTRL: rd_data[1:0] = ctrl;
        VDL_REG_STATUS: begin
          rd_data[VDL_STATUS_INIT_DONE] = init_done;
          rd_data[VDL_STATUS_CMD_BUSY]  = cmd_busy;
        end
        VDL_REG_MAC_LO: rd_data = mac_lo;
        VDL_REG_MAC_HI: rd_data[VDL_MAC_W-VDL_AXIL_DATA_W-1:0] = mac_hi;
        VDL_REG_IP_ADDR: rd_data = ip_addr;
        VDL_REG_UDP_PORT: rd_data[VDL_PORT_W-1:0] = udp_port;
        VDL_REG_TICK: rd_data[VDL_TICK_W-1:0] = tick;
        VDL_REG_RTO_MIN: rd_data[VDL_TICK_W-1:0] = rto_min;
        VDL_REG_RTO_MAX: rd_data[VDL_TICK_W-1:0] = rto_max;
        VDL_REG_RTO_INIT: rd_data[VDL_TICK_W-1:0] = rto_init;
        VDL_REG_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status;
        VDL_REG_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable;
        VDL_REG_ERR_QP: begin
          rd_data[VDL_QPN_W-1:0] = err_qpn;
          rd_data[ERR_CAUSE_LSB+:VDL_ST_W] = err_cause;
        end
        VDL_REG_XLATE_HITS: rd_data = mpt_hit_count;
        VDL_REG_XLATE_MISSES: rd_data = mpt_miss_count;
        VDL_REG_CNT_INDEX: rd_data[VDL_CNT_INDEX_W-1:0] = cnt_index;
        VDL_REG_CNT_LO: rd_data = obs_rd_data[VDL_AXIL_DATA_W-1:0];
        VDL_REG_CNT_HI: rd_data[CNT_HI_W-1:0] = cnt_hi;
        default: ;
      endcase
    end
  end

  // Configuration outputs
  assign cfg_mac = {mac_hi, mac_lo};
  assign cfg_ip = ip_addr;
  assign cfg_udp_port = udp_port;
  assign cfg_tx_enable = ctrl[VDL_CTRL_TX_ENABLE];
  assign cfg_rx_enable = ctrl[VDL_CTRL_RX_ENABLE];
  assign cfg_tick = tick;
  assign cfg_rto_min = rto_min;
  assign cfg_rto_max = rto_max;
  assign cfg_rto_init = rto_init;

  genvar slot;
  generate
    for (slot = 0; slot < VDL_NUM_CLASS; slot = slot + 1) begin : g_class
      assign cfg_class_type[slot*VDL_CLASS_TYPE_W+:VDL_CLASS_TYPE_W] = class_type[slot];
      assign cfg_class_share[slot*VDL_SHARE_W+:VDL_SHARE_W] = class_share[slot];
      assign cfg_class_rate[slot*VDL_RATE_W+:VDL_RATE_W] = class_rate[slot];
      assign cfg_pool_resv[slot*VDL_POOL_BLOCK_W+:VDL_POOL_BLOCK_W] = pool_resv[slot];
      assign cfg_pool_limit[slot*POOL_LIMIT_W+:POOL_LIMIT_W] = pool_limit[slot];
    end
    for (slot = 0; slot < VDL_NUM_CNT_QP; slot = slot + 1) begin : g_cnt_sel
      assign cfg_cnt_qp_sel[slot*VDL_QPN_W+:VDL_QPN_W] = cnt_sel[slot];
    end
  endgenerate

endmodule
