// Frame byte offsets (byte k of a beat is tdata[8k+7:8k])
localparam VDL_ETH_DST = 0;
localparam VDL_ETH_SRC = 6;
localparam VDL_ETH_TYPE = 12;
localparam VDL_IP_OFS = 14;
localparam VDL_UDP_OFS = 34;
localparam VDL_THDR_OFS = 42;
localparam VDL_THDR_LEN = 64;
localparam VDL_HDR_LEN = 106;
localparam VDL_CRC_LEN = 4;
localparam VDL_MIN_FRAME = 110;
localparam VDL_ETHERTYPE_IPV4 = 16'h0800;

// IPv4 fixed fields
localparam VDL_IP_VER_IHL = 8'h45;
localparam VDL_IP_TTL = 8'd64;
localparam VDL_IP_PROTO_UDP = 8'd17;
localparam VDL_IP_FLAGS_DF = 16'h4000;
localparam VDL_ECN_ECT0 = 2'b10;
localparam VDL_ECN_CE = 2'b11;

// Wire overheads outside the frame: preamble 8, FCS 4, gap 12
localparam VDL_WIRE_EXTRA = 24;

// Transport header byte offsets, multi-byte fields big-endian
localparam VDL_TH_OPCODE = 0;
localparam VDL_TH_FLAGS = 1;
localparam VDL_TH_VERSION = 2;
localparam VDL_TH_SYNDROME = 3;
localparam VDL_TH_QPN = 4;
localparam VDL_TH_PSN = 8;
localparam VDL_TH_MSN = 12;
localparam VDL_TH_OFFSET = 16;
localparam VDL_TH_MSG_LEN = 20;
localparam VDL_TH_RADDR = 24;
localparam VDL_TH_RKEY = 32;
localparam VDL_TH_IMM = 36;
localparam VDL_TH_TS = 40;
localparam VDL_TH_SINK_ADDR = 44;
localparam VDL_TH_SINK_KEY = 52;
localparam VDL_TH_SACK = 44;
localparam VDL_TH_ECHO_TS = 60;
localparam VDL_TH_VERSION_VALUE = 8'h01;

// Header flags
localparam VDL_FLAG_ACK_REQ = 0;
localparam VDL_FLAG_RETX = 1;

// Opcodes
localparam VDL_OPC_W = 8;
localparam VDL_OPC_SEND_FIRST = 8'h00;
localparam VDL_OPC_SEND_MIDDLE = 8'h01;
localparam VDL_OPC_SEND_LAST = 8'h02;
localparam VDL_OPC_SEND_ONLY = 8'h03;
localparam VDL_OPC_WRITE_FIRST = 8'h06;
localparam VDL_OPC_WRITE_MIDDLE = 8'h07;
localparam VDL_OPC_WRITE_LAST = 8'h08;
localparam VDL_OPC_WRITE_LAST_IMM = 8'h09;
localparam VDL_OPC_WRITE_ONLY = 8'h0A;
localparam VDL_OPC_WRITE_ONLY_IMM = 8'h0B;
localparam VDL_OPC_READ_REQ = 8'h0C;
localparam VDL_OPC_READ_RESP_FIRST = 8'h0D;
localparam VDL_OPC_READ_RESP_MIDDLE = 8'h0E;
localparam VDL_OPC_READ_RESP_LAST = 8'h0F;
localparam VDL_OPC_READ_RESP_ONLY = 8'h10;
localparam VDL_OPC_ACK = 8'h11;
localparam VDL_OPC_NAK = 8'h12;

// NAK syndromes
localparam VDL_SYN_W = 3;
localparam VDL_SYN_NONE = 3'd0;
localparam VDL_SYN_SEQ_ERR = 3'd1;
localparam VDL_SYN_RNR = 3'd2;
localparam VDL_SYN_REMOTE_ACCESS = 3'd3;
localparam VDL_SYN_INVALID_REQ = 3'd4;

// Receive drop reasons (counter index)
localparam VDL_DROP_W = 4;
localparam VDL_DROP_NOT_READY = 4'd0;
localparam VDL_DROP_FCS = 4'd1;
localparam VDL_DROP_MAC = 4'd2;
localparam VDL_DROP_ETHERTYPE = 4'd3;
localparam VDL_DROP_IP_HEADER = 4'd4;
localparam VDL_DROP_IP_CHECKSUM = 4'd5;
localparam VDL_DROP_UDP_PORT = 4'd6;
localparam VDL_DROP_LENGTH = 4'd7;
localparam VDL_DROP_CRC = 4'd8;
localparam VDL_DROP_OPCODE = 4'd9;
localparam VDL_DROP_QPN = 4'd10;
localparam VDL_DROP_BUFFER_FULL = 4'd11;
localparam VDL_DROP_DUPLICATE = 4'd12;
localparam VDL_DROP_OUTSIDE = 4'd13;
localparam VDL_DROP_POOL = 4'd14;
localparam VDL_DROP_QP_STATE = 4'd15;
