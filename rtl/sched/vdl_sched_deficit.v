// Per-QP deficits for the round robin inside each class, and the byte charges of the classes.
// The search sees only a positive-deficit bit and an overdraw bit per QP. A grant charges its
// class at once with the length vdl_sq gave with the prepared flag, and the charge from the
// transmit op later corrects the class by the difference. The QP itself is held from grant to release, so its
// deficit is read, refilled for the rounds it missed and charged with the real length only
// then, in a read-modify-write that ends in the cycle of its release.
module vdl_sched_deficit (
    clk,
    rst_n,
    prep_valid,
    prep_qpn,
    prep_bytes,
    grant_valid,
    grant_qpn,
    grant_class,
    round_start,
    round_start_vec,
    charge_valid,
    charge_qpn,
    charge_bytes,
    positive_vec,
    usable_vec,
    estimate_valid,
    estimate_class,
    estimate_bytes,
    correct_valid,
    correct_class,
    correct_bytes
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  `include "vdl_wire.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_CLASS = VDL_NUM_CLASS;
  localparam DEF_W = 18;
  localparam ROUND_W = 8;
  localparam REFILL_W = 3;
  localparam ENTRY_W = ROUND_W + DEF_W;
  localparam CORRECT_W = VDL_CHARGE_W + 1;
  localparam PENDING_W = VDL_CLASS_W + VDL_CHARGE_W;

  // A quantum covers the longest frame, so a refilled QP is always positive.
  localparam integer LONGEST_FRAME = 4096 + VDL_HDR_LEN + VDL_CRC_LEN + VDL_WIRE_EXTRA;
  localparam integer REFILL_LIMIT = 4;
  localparam signed [DEF_W-1:0] QUANTUM = LONGEST_FRAME[DEF_W-1:0];
  localparam [REFILL_W-1:0] REFILL_MAX = REFILL_LIMIT[REFILL_W-1:0];
  localparam [ROUND_W-1:0] MISSED_MAX = REFILL_LIMIT[ROUND_W-1:0];
  localparam integer CAP_VALUE = REFILL_LIMIT * LONGEST_FRAME;
  localparam signed [DEF_W-1:0] DEF_CAP = CAP_VALUE[DEF_W-1:0];

  input wire clk;
  input wire rst_n;

  // Prepared lengths
  input wire prep_valid;
  input wire [VDL_QPN_W-1:0] prep_qpn;
  input wire [VDL_CHARGE_W-1:0] prep_bytes;

  // Grants
  input wire grant_valid;
  input wire [VDL_QPN_W-1:0] grant_qpn;
  input wire [VDL_CLASS_W-1:0] grant_class;

  // New rounds
  input wire [NUM_CLASS-1:0] round_start;
  input wire [VDL_NUM_QP-1:0] round_start_vec;

  // Charges from the transmit op
  input wire charge_valid;
  input wire [VDL_QPN_W-1:0] charge_qpn;
  input wire [VDL_CHARGE_W-1:0] charge_bytes;

  // Positive-deficit bits, and the bits of QPs that may still overdraw by up to a quantum
  output reg [VDL_NUM_QP-1:0] positive_vec;
  output reg [VDL_NUM_QP-1:0] usable_vec;

  // Class charge at the grant
  output reg estimate_valid;
  output reg [VDL_CLASS_W-1:0] estimate_class;
  output reg [VDL_CHARGE_W-1:0] estimate_bytes;

  // Class correction at the charge
  output reg correct_valid;
  output reg [VDL_CLASS_W-1:0] correct_class;
  output reg signed [CORRECT_W-1:0] correct_bytes;

  // Prepared lengths
  wire [VDL_CHARGE_W-1:0] length_rd_data;
  reg grant_valid_s1;
  reg [VDL_CLASS_W-1:0] grant_class_s1;

  vdl_ram_1r1w #(
      .WIDTH (VDL_CHARGE_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_length (
      .clk    (clk),
      .wr_en  (prep_valid),
      .wr_addr(prep_qpn),
      .wr_data(prep_bytes),
      .rd_en  (grant_valid),
      .rd_addr(grant_qpn),
      .rd_data(length_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_s1 <= 1'b0;
      grant_class_s1 <= {VDL_CLASS_W{1'b0}};
      estimate_valid <= 1'b0;
      estimate_class <= {VDL_CLASS_W{1'b0}};
      estimate_bytes <= {VDL_CHARGE_W{1'b0}};
    end else begin
      grant_valid_s1 <= grant_valid;
      grant_class_s1 <= grant_class;
      estimate_valid <= grant_valid_s1;
      estimate_class <= grant_class_s1;
      estimate_bytes <= length_rd_data;
    end
  end

  // Estimates waiting for their charge
  // Charges come back in grant order, one per grant, and at most eight grants are out.
  wire [PENDING_W-1:0] pending_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the grant cap bounds the fill, see the checker
  wire pending_valid;
  wire pending_in_ready;
  wire [3:0] pending_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  vdl_fifo #(
      .WIDTH (PENDING_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (estimate_valid),
      .in_ready (pending_in_ready),
      .in_data  ({estimate_class, estimate_bytes}),
      .out_valid(pending_valid),
      .out_ready(charge_valid),
      .out_data (pending_data),
      .count    (pending_fill)
  );

  wire [ VDL_CLASS_W-1:0] pending_class = pending_data[VDL_CHARGE_W+:VDL_CLASS_W];
  wire [VDL_CHARGE_W-1:0] pending_bytes = pending_data[VDL_CHARGE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_valid <= 1'b0;
      correct_class <= {VDL_CLASS_W{1'b0}};
      correct_bytes <= {CORRECT_W{1'b0}};
    end else begin
      correct_valid <= charge_valid && charge_bytes != pending_bytes;
      correct_class <= pending_class;
      correct_bytes <= $signed({1'b0, charge_bytes}) - $signed({1'b0, pending_bytes});
    end
  end

  // Class round numbers
  reg [ROUND_W-1:0] class_round[0:NUM_CLASS-1];

  integer round_loop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (round_loop = 0; round_loop < NUM_CLASS; round_loop = round_loop + 1)
      class_round[round_loop] <= {ROUND_W{1'b0}};
    end else begin
      for (round_loop = 0; round_loop < NUM_CLASS; round_loop = round_loop + 1)
      if (round_start[round_loop]) class_round[round_loop] <= class_round[round_loop] + 1'b1;
    end
  end

  // QP deficit read
  // The refill flag and the class round are sampled in the read cycle, so a round that
  // starts in that cycle or later counts at the next charge.
  reg [VDL_NUM_QP-1:0] refill_vec;
  reg [VDL_NUM_QP-1:0] fresh_vec;
  wire [ENTRY_W-1:0] entry_rd_data;
  reg entry_wr_en;
  reg [VDL_QPN_W-1:0] entry_wr_addr;
  reg [ENTRY_W-1:0] entry_wr_data;

  vdl_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (VDL_NUM_QP),
      .ADDR_W(VDL_QPN_W)
  ) u_entry (
      .clk    (clk),
      .wr_en  (entry_wr_en),
      .wr_addr(entry_wr_addr),
      .wr_data(entry_wr_data),
      .rd_en  (charge_valid),
      .rd_addr(charge_qpn),
      .rd_data(entry_rd_data)
  );

  reg rmw_valid_s1;
  reg [VDL_QPN_W-1:0] rmw_qpn_s1;
  reg [VDL_CHARGE_W-1:0] rmw_bytes_s1;
  reg rmw_refill_s1;
  reg rmw_fresh_s1;
  reg [ROUND_W-1:0] rmw_round_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s1 <= 1'b0;
      rmw_qpn_s1 <= {VDL_QPN_W{1'b0}};
      rmw_bytes_s1 <= {VDL_CHARGE_W{1'b0}};
      rmw_refill_s1 <= 1'b0;
      rmw_fresh_s1 <= 1'b0;
      rmw_round_s1 <= {ROUND_W{1'b0}};
    end else begin
      rmw_valid_s1 <= charge_valid;
      rmw_qpn_s1 <= charge_qpn;
      rmw_bytes_s1 <= charge_bytes;
      rmw_refill_s1 <= refill_vec[charge_qpn];
      rmw_fresh_s1 <= fresh_vec[charge_qpn];
      rmw_round_s1 <= class_round[pending_class];
    end
  end

  // Rounds missed
  // A set flag with an equal round number means the counter wrapped. A QP not charged since
  // reset has no entry yet and gets one quantum.
  wire [ROUND_W-1:0] entry_round = entry_rd_data[DEF_W+:ROUND_W];
  wire signed [DEF_W-1:0] entry_deficit = entry_rd_data[DEF_W-1:0];
  wire [ROUND_W-1:0] missed = rmw_round_s1 - entry_round;
  wire missed_many = missed == {ROUND_W{1'b0}} || missed >= MISSED_MAX;
  wire [REFILL_W-1:0] refills = !rmw_refill_s1 ? {REFILL_W{1'b0}} :
      rmw_fresh_s1 ? 3'd1 : missed_many ? REFILL_MAX : missed[REFILL_W-1:0];

  reg signed [DEF_W-1:0] refill_amount;

  always @(*) begin
    case (refills)
      3'd0: refill_amount = {DEF_W{1'b0}};
      3'd1: refill_amount = QUANTUM;
      3'd2: refill_amount = 2 * QUANTUM;
      3'd3: refill_amount = 3 * QUANTUM;
      default: refill_amount = 4 * QUANTUM;
    endcase
  end

  reg rmw_valid_s2;
  reg [VDL_QPN_W-1:0] rmw_qpn_s2;
  reg signed [DEF_W-1:0] rmw_bytes_s2;
  reg signed [DEF_W-1:0] rmw_capped_s2;
  reg signed [DEF_W-1:0] rmw_refill_s2;
  reg [ROUND_W-1:0] rmw_round_s2;
  reg signed [DEF_W-1:0] rmw_deficit_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s2 <= 1'b0;
      rmw_qpn_s2 <= {VDL_QPN_W{1'b0}};
      rmw_bytes_s2 <= {DEF_W{1'b0}};
      rmw_capped_s2 <= {DEF_W{1'b0}};
      rmw_refill_s2 <= {DEF_W{1'b0}};
      rmw_round_s2 <= {ROUND_W{1'b0}};
      rmw_deficit_s2 <= {DEF_W{1'b0}};
    end else begin
      rmw_valid_s2 <= rmw_valid_s1;
      rmw_qpn_s2 <= rmw_qpn_s1;
      rmw_bytes_s2 <= {2'b00, rmw_bytes_s1};
      rmw_capped_s2 <= DEF_CAP - $signed({2'b00, rmw_bytes_s1});
      rmw_refill_s2 <= refill_amount;
      rmw_round_s2 <= rmw_refill_s1 ? rmw_round_s1 : entry_round;
      rmw_deficit_s2 <= rmw_fresh_s1 ? {DEF_W{1'b0}} : entry_deficit;
    end
  end

  // Refill, capped so that an idle QP saves little, then the charge
  // The capped and the open result are formed side by side to keep one adder in the path.
  wire signed [DEF_W-1:0] refilled = rmw_deficit_s2 + rmw_refill_s2;
  wire signed [DEF_W-1:0] charged_open = rmw_deficit_s2 + rmw_refill_s2 - rmw_bytes_s2;
  wire signed [DEF_W-1:0] charged = refilled > DEF_CAP ? rmw_capped_s2 : charged_open;

  reg rmw_valid_s3;
  reg [VDL_QPN_W-1:0] rmw_qpn_s3;
  reg [ROUND_W-1:0] rmw_round_s3;
  reg signed [DEF_W-1:0] rmw_deficit_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s3 <= 1'b0;
      rmw_qpn_s3 <= {VDL_QPN_W{1'b0}};
      rmw_round_s3 <= {ROUND_W{1'b0}};
      rmw_deficit_s3 <= {DEF_W{1'b0}};
    end else begin
      rmw_valid_s3 <= rmw_valid_s2;
      rmw_qpn_s3 <= rmw_qpn_s2;
      rmw_round_s3 <= rmw_round_s2;
      rmw_deficit_s3 <= charged;
    end
  end

  // QP deficit write
  always @(*) begin
    entry_wr_en   = rmw_valid_s3;
    entry_wr_addr = rmw_qpn_s3;
    entry_wr_data = {rmw_round_s3, rmw_deficit_s3};
  end

  // Positive bits and refill flags
  // A new round sets both for every QP of the class and wins over a clear in the same cycle.
  wire written_positive = rmw_deficit_s3 > 0;
  wire written_usable = rmw_deficit_s3 > -QUANTUM;
  reg [VDL_NUM_QP-1:0] positive_next;
  reg [VDL_NUM_QP-1:0] usable_next;
  reg [VDL_NUM_QP-1:0] refill_next;

  always @(*) begin
    positive_next = positive_vec;
    usable_next   = usable_vec;
    refill_next   = refill_vec;
    if (charge_valid) refill_next[charge_qpn] = 1'b0;
    if (rmw_valid_s3) begin
      positive_next[rmw_qpn_s3] = written_positive || refill_vec[rmw_qpn_s3];
      usable_next[rmw_qpn_s3]   = written_usable || refill_vec[rmw_qpn_s3];
    end
    positive_next = positive_next | round_start_vec;
    usable_next   = usable_next | round_start_vec;
    refill_next   = refill_next | round_start_vec;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positive_vec <= {VDL_NUM_QP{1'b1}};
      usable_vec <= {VDL_NUM_QP{1'b1}};
      refill_vec <= {VDL_NUM_QP{1'b1}};
      fresh_vec <= {VDL_NUM_QP{1'b1}};
    end else begin
      positive_vec <= positive_next;
      usable_vec   <= usable_next;
      refill_vec   <= refill_next;
      if (charge_valid) fresh_vec[charge_qpn] <= 1'b0;
    end
  end

endmodule
