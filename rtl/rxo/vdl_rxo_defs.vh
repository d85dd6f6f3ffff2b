// Slot and record sizes
localparam RXO_NUM_SLOT = 16;
localparam RXO_SLOT_W = 4;
localparam RXO_NUM_REC = 32;
localparam RXO_REC_W = 5;
localparam RXO_REC_RESERVE = 4;
localparam RXO_REC_QP = 8;

// Share of a QP that waits: slots that wait for its own translations or receive WQEs
localparam RXO_QP_SLOTS = 4;
localparam RXO_QP_SLOTS_MAX = 8;
localparam RXO_SLOTS_SHARED = 8;

// Share of all waiting QPs together: waiting slots, and the buffer chunks of those slots and of
// the held packets
localparam RXO_WAIT_SLOTS = 12;
localparam RXO_WAIT_CHUNKS = 176;
localparam RXO_CHUNK_W = 5;
localparam RXO_CHUNK_SUM_W = 9;

// Hold queue of the one QP past its share
localparam RXO_HOLD_DEPTH = 32;
localparam RXO_HOLD_ADDR_W = 5;

// A translation or receive WQE read outstanding this long is a host read, never a cache hit
localparam RXO_LONG_WAIT = 128;
localparam RXO_AGE_W = 8;

// READ jobs of the responder, and how many must stay free for a QP that already holds one
localparam RXO_NUM_JOB = 32;
localparam RXO_JOB_W = 5;
localparam RXO_JOB_SHARE_FREE = 8;

// Packet kinds
localparam RXO_KIND_W = 3;
localparam RXO_KIND_WRITE = 3'd0;
localparam RXO_KIND_WRITE_IMM = 3'd1;
localparam RXO_KIND_SEND = 3'd2;
localparam RXO_KIND_READ_REQ = 3'd3;
localparam RXO_KIND_READ_RESP = 3'd4;
localparam RXO_KIND_DROP = 3'd5;

// Op fields of a slot
localparam RXO_OPF_QPN_LSB = 0;
localparam RXO_OPF_PSN_LSB = 10;
localparam RXO_OPF_TS_LSB = 34;
localparam RXO_OPF_COUNT_LSB = 66;
localparam RXO_OPF_NEEDS_OP = 71;
localparam RXO_OPF_READ = 72;
localparam RXO_OPF_ACK_REQ = 73;
localparam RXO_OPF_MSG_END = 74;
localparam RXO_OPF_SR_END = 75;
localparam RXO_OPF_RNR = 76;
localparam RXO_OPF_CHECK_OK = 77;
localparam RXO_OPF_SYN_LSB = 78;
localparam RXO_OPF_CAUSE_LSB = 81;
localparam RXO_OPF_RETX = 85;
localparam RXO_OPF_W = 86;

// Placement fields of a slot
localparam RXO_PLF_QPN_LSB = 0;
localparam RXO_PLF_KIND_LSB = 10;
localparam RXO_PLF_DROP_LSB = 13;
localparam RXO_PLF_PSN_LSB = 17;
localparam RXO_PLF_PAY_LEN_LSB = 41;
localparam RXO_PLF_HANDLE_LSB = 54;
localparam RXO_PLF_OFFSET_LSB = 62;
localparam RXO_PLF_MSG_LEN_LSB = 94;
localparam RXO_PLF_RADDR_LSB = 126;
localparam RXO_PLF_RKEY_LSB = 190;
localparam RXO_PLF_SINK_ADDR_LSB = 222;
localparam RXO_PLF_SINK_KEY_LSB = 286;
localparam RXO_PLF_COUNT_LSB = 318;
localparam RXO_PLF_HAS_REC = 323;
localparam RXO_PLF_REC_LSB = 324;
localparam RXO_PLF_STAMP_LSB = 329;
localparam RXO_PLF_W = 361;

// Items on the placement queue
localparam RXO_PQ_SLOT_LSB = 0;
localparam RXO_PQ_HAS_OP = 4;
localparam RXO_PQ_ACCEPT = 5;
localparam RXO_PQ_EXECUTE = 6;
localparam RXO_PQ_CLASS_LSB = 7;
localparam RXO_PQ_DROP_LSB = 9;
localparam RXO_PQ_MOVED = 13;
localparam RXO_PQ_EPSN_LSB = 14;
localparam RXO_PQ_RESERVED = 38;
localparam RXO_PQ_QP_ERROR = 39;
localparam RXO_PQ_QPN_LSB = 40;
localparam RXO_PQ_W = 50;

function [RXO_KIND_W-1:0] rxo_kind;
  input [7:0] opcode;
  begin
    case (opcode)
      8'h00, 8'h01, 8'h02, 8'h03: rxo_kind = RXO_KIND_SEND;
      8'h06, 8'h07, 8'h08, 8'h0A: rxo_kind = RXO_KIND_WRITE;
      8'h09, 8'h0B: rxo_kind = RXO_KIND_WRITE_IMM;
      8'h0C: rxo_kind = RXO_KIND_READ_REQ;
      8'h0D, 8'h0E, 8'h0F, 8'h10: rxo_kind = RXO_KIND_READ_RESP;
      default: rxo_kind = RXO_KIND_DROP;
    endcase
  end
endfunction

function [RXO_OPF_W-1:0] rxo_op_pack;
  input [9:0] qpn;
  input [23:0] psn;
  input [31:0] ts;
  input [4:0] count;
  input needs_op;
  input read;
  input ack_req;
  input msg_end;
  input sr_end;
  input rnr;
  input check_ok;
  input [2:0] syn;
  input [3:0] cause;
  input retx;
  begin
    rxo_op_pack = {retx, cause, syn, check_ok, rnr, sr_end, msg_end, ack_req, read, needs_op, count,
                   ts, psn, qpn};
  end
endfunction

function [RXO_PLF_W-1:0] rxo_place_pack;
  input [9:0] qpn;
  input [2:0] kind;
  input [3:0] drop;
  input [23:0] psn;
  input [12:0] pay_len;
  input [7:0] handle;
  input [31:0] offset;
  input [31:0] msg_len;
  input [63:0] raddr;
  input [31:0] rkey;
  input [63:0] sink_addr;
  input [31:0] sink_key;
  input [4:0] count;
  input has_rec;
  input [4:0] rec;
  input [31:0] stamp;
  begin
    rxo_place_pack = {stamp, rec, has_rec, count, sink_key, sink_addr, rkey, raddr, msg_len, offset,
                      handle, pay_len, psn, drop, kind, qpn};
  end
endfunction

// Receive buffer chunks of a packet, one per 256 payload bytes and at least one
function [RXO_CHUNK_W-1:0] rxo_chunks;
  input [12:0] pay_len;
  begin
    rxo_chunks = pay_len[12:8] + {4'd0, pay_len[7:0] != 8'd0};
    if (pay_len == 13'd0) rxo_chunks = 5'd1;
  end
endfunction
