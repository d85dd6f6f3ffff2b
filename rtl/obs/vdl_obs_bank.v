// Counter bank of one event source. Each event is looked up (QP class, selected slot) and then
// added to its class counter and, for a selected QP, its slot counter, with a packet's byte
// count going to the byte counters alongside. Every RAM runs a read-modify-write with a
// one-deep bypass, so an event can arrive on every cycle. Counter reads from the host use a
// read port in a cycle when the event pipeline leaves it free.
module vdl_obs_bank (
    clk,
    rst_n,
    clear,
    clear_addr,
    evt_valid,
    evt_id,
    evt_qpn,
    evt_bytes,
    evt_cause,
    cnt_qp_sel,
    upd_valid,
    upd_qpn,
    upd_class,
    rd_req,
    rd_ram,
    rd_addr,
    rd_ack,
    rd_data
);

  // The shared include files hold every project constant, and a module uses few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "vdl_params.vh"
  `include "vdl_ctx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CODE_W = 5;
  localparam SLOT_W = $clog2(VDL_NUM_CNT_QP);
  localparam ADDR_W = SLOT_W + CODE_W;
  localparam CLASS_ADDR_W = VDL_CLASS_W + CODE_W;
  localparam CLASS_BYTES_W = VDL_CLASS_W + 1;
  localparam SLOT_BYTES_W = SLOT_W + 1;
  localparam NUM_RAM = 4;

  // Counter RAMs
  localparam RAM_CLASS = 0;
  localparam RAM_SLOT = 1;
  localparam RAM_CLASS_BYTES = 2;
  localparam RAM_SLOT_BYTES = 3;

  input wire clk;
  input wire rst_n;

  // Clearing sweep
  input wire clear;
  input wire [ADDR_W-1:0] clear_addr;

  // Events
  input wire evt_valid;
  input wire [VDL_EVT_W-1:0] evt_id;
  input wire [VDL_QPN_W-1:0] evt_qpn;
  input wire [VDL_CHARGE_W-1:0] evt_bytes;
  input wire [VDL_RETX_CAUSE_W-1:0] evt_cause;
  input wire [VDL_NUM_CNT_QP*VDL_QPN_W-1:0] cnt_qp_sel;

  // QP class changes
  input wire upd_valid;
  input wire [VDL_QPN_W-1:0] upd_qpn;
  input wire [VDL_CLASS_W-1:0] upd_class;

  // Host read
  input wire rd_req;
  input wire [1:0] rd_ram;
  input wire [ADDR_W-1:0] rd_addr;
  output reg rd_ack;
  output reg [VDL_CNT_W-1:0] rd_data;

  // Stage 0, event and class lookup
  reg e0_valid;
  reg [VDL_EVT_W-1:0] e0_id;
  reg [VDL_QPN_W-1:0] e0_qpn;
  reg [VDL_CHARGE_W-1:0] e0_bytes;
  wire [VDL_CLASS_W-1:0] e0_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid <= 1'b0;
      e0_id <= {VDL_EVT_W{1'b0}};
      e0_qpn <= {VDL_QPN_W{1'b0}};
      e0_bytes <= {VDL_CHARGE_W{1'b0}};
    end else begin
      e0_valid <= evt_valid && !clear;
      if (evt_valid) begin
        e0_id <= evt_id;
        e0_qpn <= evt_qpn;
        e0_bytes <= evt_bytes;
      end
    end
  end

  // Only the first 1,024 cycles of the sweep clear the class table, to class 0 as the context
  // sweep leaves every QP. That sweep runs from the same reset at one entry per cycle, so class
  // updates start only after this part, and the rest of the sweep must not overwrite them.
  wire class_clear = clear && clear_addr[ADDR_W-1:VDL_QPN_W] == {(ADDR_W - VDL_QPN_W) {1'b0}};

  vdl_ram_1r1w #(
      .WIDTH (VDL_CLASS_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_class (
      .clk    (clk),
      .wr_en  (class_clear || upd_valid),
      .wr_addr(class_clear ? clear_addr[VDL_QPN_W-1:0] : upd_qpn),
      .wr_data(class_clear ? {VDL_CLASS_W{1'b0}} : upd_class),
      .rd_en  (evt_valid),
      .rd_addr(evt_qpn),
      .rd_data(e0_class)
  );

  // Selected slot, the lowest one when a QP is selected twice
  wire [VDL_NUM_CNT_QP-1:0] slot_match;
  wire slot_hit;
  wire [SLOT_W-1:0] slot_index;

  genvar slot;
  generate
    for (slot = 0; slot < VDL_NUM_CNT_QP; slot = slot + 1) begin : g_match
      assign slot_match[slot] = cnt_qp_sel[slot*VDL_QPN_W+:VDL_QPN_W] == e0_qpn;
    end
  endgenerate

  vdl_pri_enc #(
      .N    (VDL_NUM_CNT_QP),
      .IDX_W(SLOT_W)
  ) u_slot (
      .vec  (slot_match),
      .found(slot_hit),
      .index(slot_index)
  );

  // Event decode
  // A retransmission's cause comes a cycle after the event and moves it to its own counter.
  wire [CODE_W-1:0] e0_code = e0_id == VDL_EVT_RETX_DUPACK ?
      e0_id[CODE_W-1:0] + {{(CODE_W - VDL_RETX_CAUSE_W) {1'b0}}, evt_cause} : e0_id[CODE_W-1:0];
  wire e0_counted = e0_id <= VDL_EVT_NAK_SENT || (e0_id >= VDL_EVT_DROP_BASE && e0_id < VDL_NUM_EVT);
  wire e0_packet = e0_id == VDL_EVT_TX_PACKET || e0_id == VDL_EVT_RX_PACKET;

  // Stage 1, counter reads
  reg e1_count;
  reg e1_bytes_count;
  reg e1_hit;
  reg e1_max;
  reg [VDL_CLASS_W-1:0] e1_class;
  reg [SLOT_W-1:0] e1_slot;
  reg [CODE_W-1:0] e1_code;
  reg e1_dir;
  reg [VDL_CHARGE_W-1:0] e1_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_count <= 1'b0;
      e1_bytes_count <= 1'b0;
      e1_hit <= 1'b0;
      e1_max <= 1'b0;
      e1_class <= {VDL_CLASS_W{1'b0}};
      e1_slot <= {SLOT_W{1'b0}};
      e1_code <= {CODE_W{1'b0}};
      e1_dir <= 1'b0;
      e1_bytes <= {VDL_CHARGE_W{1'b0}};
    end else begin
      e1_count <= e0_valid && e0_counted;
      e1_bytes_count <= e0_valid && e0_packet;
      e1_hit <= slot_hit;
      e1_max <= e0_id == VDL_EVT_POOL_HIGH;
      e1_class <= e0_class;
      e1_slot <= slot_index;
      e1_code <= e0_code;
      e1_dir <= e0_id == VDL_EVT_RX_PACKET;
      e1_bytes <= e0_bytes;
    end
  end

  wire [NUM_RAM-1:0] use_ram;
  wire [ ADDR_W-1:0] event_addr[0:NUM_RAM-1];

  assign use_ram[RAM_CLASS] = e1_count;
  assign use_ram[RAM_SLOT] = e1_count && e1_hit;
  assign use_ram[RAM_CLASS_BYTES] = e1_bytes_count;
  assign use_ram[RAM_SLOT_BYTES] = e1_bytes_count && e1_hit;
  assign event_addr[RAM_CLASS] = {{(ADDR_W - CLASS_ADDR_W) {1'b0}}, e1_class, e1_code};
  assign event_addr[RAM_SLOT] = {e1_slot, e1_code};
  assign event_addr[RAM_CLASS_BYTES] = {{(ADDR_W - CLASS_BYTES_W) {1'b0}}, e1_class, e1_dir};
  assign event_addr[RAM_SLOT_BYTES] = {{(ADDR_W - SLOT_BYTES_W) {1'b0}}, e1_slot, e1_dir};

  // Host read, in a cycle the event leaves the port free
  reg  rd_served;
  wire rd_issue = rd_req && !rd_served && !use_ram[rd_ram];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_served <= 1'b0;
    end else if (rd_issue) begin
      rd_served <= 1'b1;
    end else if (!rd_req) begin
      rd_served <= 1'b0;
    end
  end

  // Stage 2, add and write back
  reg [NUM_RAM-1:0] e2_use;
  reg [ADDR_W-1:0] e2_addr[0:NUM_RAM-1];
  reg e2_max;
  reg [VDL_CHARGE_W-1:0] e2_bytes;
  reg [NUM_RAM-1:0] host_s2;
  reg [1:0] host_ram_s2;
  wire [VDL_CNT_W-1:0] ram_data[0:NUM_RAM-1];
  wire [VDL_CNT_W-1:0] new_data[0:NUM_RAM-1];

  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_use <= {NUM_RAM{1'b0}};
      e2_max <= 1'b0;
      e2_bytes <= {VDL_CHARGE_W{1'b0}};
      host_s2 <= {NUM_RAM{1'b0}};
      host_ram_s2 <= 2'd0;
      rd_ack <= 1'b0;
      rd_data <= {VDL_CNT_W{1'b0}};
      for (index = 0; index < NUM_RAM; index = index + 1) e2_addr[index] <= {ADDR_W{1'b0}};
    end else begin
      e2_use   <= use_ram;
      e2_max   <= e1_max;
      e2_bytes <= e1_bytes;
      for (index = 0; index < NUM_RAM; index = index + 1) e2_addr[index] <= event_addr[index];
      host_s2 <= {NUM_RAM{rd_issue}} & ({{(NUM_RAM - 1) {1'b0}}, 1'b1} << rd_ram);
      host_ram_s2 <= rd_ram;
      rd_ack <= |host_s2;
      if (|host_s2) rd_data <= ram_data[host_ram_s2];
    end
  end

  genvar ram;
  generate
    for (ram = 0; ram < NUM_RAM; ram = ram + 1) begin : g_ram
      localparam DEPTH_W = ram == RAM_CLASS ? CLASS_ADDR_W : ram == RAM_SLOT ? ADDR_W :
          ram == RAM_CLASS_BYTES ? CLASS_BYTES_W : SLOT_BYTES_W;
      localparam BYTE_COUNTER = ram == RAM_CLASS_BYTES || ram == RAM_SLOT_BYTES;

      // A write in the cycle of the read of the same counter is forwarded.
      reg bypass_valid;
      reg [DEPTH_W-1:0] bypass_addr;
      reg [VDL_CNT_W-1:0] bypass_data;
      wire [VDL_CNT_W-1:0] raw;
      wire [DEPTH_W-1:0] addr_s2 = e2_addr[ram][DEPTH_W-1:0];
      wire [VDL_CNT_W-1:0] old = bypass_valid && bypass_addr == addr_s2 ? bypass_data : raw;
      wire [VDL_CNT_W-1:0] value = {{(VDL_CNT_W - VDL_CHARGE_W) {1'b0}}, e2_bytes};
      wire write = e2_use[ram];

      if (BYTE_COUNTER) begin : g_sum
        assign new_data[ram] = old + value;
      end else begin : g_count
        assign new_data[ram] = e2_max ? (value > old ? value : old) : old + 1'b1;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_valid <= 1'b0;
          bypass_addr  <= {DEPTH_W{1'b0}};
          bypass_data  <= {VDL_CNT_W{1'b0}};
        end else begin
          bypass_valid <= write;
          bypass_addr  <= addr_s2;
          bypass_data  <= new_data[ram];
        end
      end

      vdl_ram_1r1w #(
          .WIDTH (VDL_CNT_W),
          .DEPTH (1 << DEPTH_W),
          .ADDR_W(DEPTH_W)
      ) u_counter (
          .clk    (clk),
          .wr_en  (clear || write),
          .wr_addr(clear ? clear_addr[DEPTH_W-1:0] : addr_s2),
          .wr_data(clear ? {VDL_CNT_W{1'b0}} : new_data[ram]),
          .rd_en  (use_ram[ram] || (rd_issue && rd_ram == ram)),
          .rd_addr(use_ram[ram] ? event_addr[ram][DEPTH_W-1:0] : rd_addr[DEPTH_W-1:0]),
          .rd_data(raw)
      );

      assign ram_data[ram] = raw;
    end
  endgenerate

endmodule
