// Send WQE, 64 bytes, little-endian in host memory
localparam VDL_WQE_BYTES = 64;
localparam VDL_WQE_OPCODE = 0;
localparam VDL_WQE_FLAGS = 1;
localparam VDL_WQE_LENGTH = 4;
localparam VDL_WQE_LADDR = 8;
localparam VDL_WQE_LKEY = 16;
localparam VDL_WQE_IMM = 20;
localparam VDL_WQE_RADDR = 24;
localparam VDL_WQE_RKEY = 32;

// Send WQE opcodes
localparam VDL_WOP_W = 2;
localparam VDL_WOP_SEND = 2'd0;
localparam VDL_WOP_WRITE = 2'd1;
localparam VDL_WOP_WRITE_IMM = 2'd2;
localparam VDL_WOP_READ = 2'd3;

// Receive WQE, 32 bytes
localparam VDL_RWQE_BYTES = 32;
localparam VDL_RWQE_ADDR = 0;
localparam VDL_RWQE_LENGTH = 8;
localparam VDL_RWQE_LKEY = 12;

// CQE, 32 bytes
localparam VDL_CQE_BYTES = 32;
localparam VDL_CQE_OPCODE = 0;
localparam VDL_CQE_STATUS = 1;
localparam VDL_CQE_WQE_INDEX = 2;
localparam VDL_CQE_QPN = 4;
localparam VDL_CQE_BYTE_LEN = 8;
localparam VDL_CQE_IMM = 12;
localparam VDL_CQE_PHASE = 31;

// CQE opcodes
localparam VDL_COP_W = 3;
localparam VDL_COP_SEND = 3'd0;
localparam VDL_COP_WRITE = 3'd1;
localparam VDL_COP_WRITE_IMM = 3'd2;
localparam VDL_COP_READ = 3'd3;
localparam VDL_COP_RECV = 3'd4;
localparam VDL_COP_RECV_IMM = 3'd5;

// Completion status and QP error cause
localparam VDL_ST_W = 4;
localparam VDL_ST_OK = 4'd0;
localparam VDL_ST_FLUSH = 4'd1;
localparam VDL_ST_RETRY_EXCEEDED = 4'd2;
localparam VDL_ST_RNR_EXCEEDED = 4'd3;
localparam VDL_ST_REMOTE_ACCESS = 4'd4;
localparam VDL_ST_REMOTE_INVALID = 4'd5;
localparam VDL_ST_LOCAL_PROTECTION = 4'd6;
localparam VDL_ST_AXI_ERROR = 4'd7;
localparam VDL_ST_CQ_OVERFLOW = 4'd8;
localparam VDL_ST_LOCAL_LENGTH = 4'd9;
localparam VDL_ST_HOST_REQUEST = 4'd10;
localparam VDL_ST_REMOTE_SEQUENCE = 4'd11;
