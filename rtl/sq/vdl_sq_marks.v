// QPN and stale mark of every entry of a FIFO that it runs beside
module vdl_sq_marks #(
    parameter DEPTH  = 8,
    parameter ADDR_W = 3,
    parameter MARKS  = 1
) (
    clk,
    rst_n,
    push,
    push_qpn,
    push_stale,
    push_exempt,
    pop,
    mark_valid,
    mark_qpn,
    head_stale,
    head_marked
);

  /* verilator lint_off UNUSEDPARAM */  // the shared definitions cover every unit
  `include "vdl_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Entries, in step with the FIFO
  input wire push;
  input wire [VDL_QPN_W-1:0] push_qpn;
  input wire push_stale;
  input wire push_exempt;
  input wire pop;

  // Set-ups of QPs, which make their entries stale, one QPN per port
  input wire [MARKS-1:0] mark_valid;
  input wire [MARKS*VDL_QPN_W-1:0] mark_qpn;

  // Mark of the entry at the FIFO head, with and without a set-up in this cycle
  output wire head_stale;
  output wire head_marked;

  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  reg [DEPTH-1:0] stale;
  reg [DEPTH-1:0] exempt;
  reg [VDL_QPN_W-1:0] qpn[0:DEPTH-1];

  reg push_hit;
  reg [DEPTH-1:0] hit;
  integer index;
  integer port;

  always @(*) begin
    push_hit = 1'b0;
    hit = {DEPTH{1'b0}};
    for (port = 0; port < MARKS; port = port + 1) begin
      if (mark_valid[port] && !push_exempt && push_qpn == mark_qpn[port*VDL_QPN_W+:VDL_QPN_W]) begin
        push_hit = 1'b1;
      end
      for (index = 0; index < DEPTH; index = index + 1) begin
        if (mark_valid[port] && !exempt[index] &&
            qpn[index] == mark_qpn[port*VDL_QPN_W+:VDL_QPN_W]) begin
          hit[index] = 1'b1;
        end
      end
    end
  end

  assign head_marked = stale[read_ptr];
  assign head_stale = head_marked || hit[read_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr <= {ADDR_W{1'b0}};
      stale <= {DEPTH{1'b0}};
      exempt <= {DEPTH{1'b0}};
    end else begin
      stale <= stale | hit;
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
        stale[write_ptr] <= push_stale || push_hit;
        exempt[write_ptr] <= push_exempt;
      end
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push) qpn[write_ptr] <= push_qpn;
  end

endmodule
