// JTAG snapshot requests against obs_snap_check in the simulator, with TAP resets and, when
// CORE_RESETS is set, core resets at random times
module obs_snap_tb #(
    parameter SNAPSHOTS = 300,
    parameter CORE_RESETS = 0
);

  `include "vdl_params.vh"

  localparam [3:0] IR_SNAP_QPN = 4'b1000;
  localparam [3:0] IR_SNAP_DATA = 4'b1001;

  logic clk;
  logic tck;
  logic rst_n;
  logic trst_n;
  logic tms;
  logic tdi;
  logic snap_ready;
  logic [1:0] done_delay;
  logic [7:0] snap_value;
  int captures;

  obs_snap_check u_check (
      .clk       (clk),
      .tck       (tck),
      .rst_n     (rst_n),
      .trst_n    (trst_n),
      .tms       (tms),
      .tdi       (tdi),
      .snap_ready(snap_ready),
      .done_delay(done_delay),
      .snap_value(snap_value)
  );

  // 384 MHz core and 25 MHz TAP
  initial clk = 1'b0;

  always #1.302 clk = !clk;

  initial tck = 1'b0;

  always #20 tck = !tck;

  // Context side of the snapshot op
  always @(negedge clk) begin
    snap_ready <= $urandom_range(2) == 0;
    done_delay <= 2'($urandom);
    snap_value <= 8'($urandom);
  end

  // One tck cycle with the given TMS and TDI, changed on the falling edge
  task automatic clock_tap(input logic tms_value, input logic tdi_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
  endtask

  task automatic load_ir(input logic [3:0] code);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
    clock_tap(1'b0, 1'b0);
    for (int bit_index = 0; bit_index < 4; bit_index++) clock_tap(bit_index == 3, code[bit_index]);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
  endtask

  // Shift the QPN and pass Update-DR, which starts a snapshot
  task automatic request(input logic [VDL_QPN_W-1:0] qpn);
    load_ir(IR_SNAP_QPN);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
    clock_tap(1'b0, 1'b0);
    for (int bit_index = 0; bit_index < VDL_QPN_W; bit_index++) begin
      clock_tap(bit_index == VDL_QPN_W - 1, qpn[bit_index]);
    end
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
  endtask

  // Capture-DR of SNAP_DATA without shifting it out
  task automatic capture();
    load_ir(IR_SNAP_DATA);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b1, 1'b0);
    clock_tap(1'b0, 1'b0);
    captures++;
  endtask

  initial begin
    rst_n    = 1'b0;
    trst_n   = 1'b0;
    tms      = 1'b1;
    tdi      = 1'b0;
    captures = 0;
    #100;
    @(negedge clk);
    rst_n = 1'b1;
    #30;
    trst_n = 1'b1;
    clock_tap(1'b0, 1'b0);

    for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
      request(VDL_QPN_W'($urandom));
      repeat ($urandom_range(12)) clock_tap(1'b0, 1'b0);
      repeat ($urandom_range(3, 1)) capture();

      // A TAP reset by TRST or by five TMS-high clocks
      if ($urandom_range(9) == 0) begin
        if ($urandom_range(1)) begin
          trst_n = 1'b0;
          #50;
          trst_n = 1'b1;
        end else begin
          repeat (5) clock_tap(1'b1, 1'b0);
        end
        clock_tap(1'b0, 1'b0);
      end
    end

    $display("obs_snap_tb: %0d snapshots, %0d captures", SNAPSHOTS, captures);
    $finish;
  end

  // Core resets at any time, each released on a falling clk edge as the synchronizer would
  initial begin
    if (CORE_RESETS) begin
      forever begin
        #($urandom_range(20000, 2000));
        rst_n = 1'b0;
        #($urandom_range(50, 5));
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
  end

endmodule
