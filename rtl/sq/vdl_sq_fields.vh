// Prepared packet row, LSB and width
localparam SQ_PR_OPCODE_LSB = 0;
localparam SQ_PR_FLAGS_LSB = 8;
localparam SQ_PR_WOP_LSB = 16;
localparam SQ_PR_SR = 18;
localparam SQ_PR_READ = 19;
localparam SQ_PR_START = 20;
localparam SQ_PR_LAST = 21;
localparam SQ_PR_COUNT_LSB = 22;
localparam SQ_PR_INDEX_LSB = 27;
localparam SQ_PR_OFFSET_LSB = 43;
localparam SQ_PR_MSG_LEN_LSB = 75;
localparam SQ_PR_PAY_LEN_LSB = 107;
localparam SQ_PR_NPKTS_LSB = 120;
localparam SQ_PR_NPKTS_W = 25;
localparam SQ_PR_RADDR_LSB = 145;
localparam SQ_PR_RKEY_LSB = 209;
localparam SQ_PR_IMM_LSB = 241;
localparam SQ_PR_SINK_LSB = 273;
localparam SQ_PR_SINK_KEY_LSB = 337;
localparam SQ_PR_CLASS_LSB = 369;
localparam SQ_PR_PSN_LSB = 372;
localparam SQ_PR_MSN_LSB = 396;
localparam SQ_PR_REQ_LEN_LSB = 420;
localparam SQ_PR_MTU_LSB = 452;
localparam SQ_PR_SAVED_W = 455;
localparam SQ_PR_SEGS_LSB = 455;
localparam SQ_PR_SEG0_LSB = 457;
localparam SQ_PR_PA0_LSB = 470;
localparam SQ_PR_PA1_LSB = 534;
localparam SQ_PR_W = 598;

// Message table entry
localparam SQ_MT_VALID = 0;
localparam SQ_MT_INDEX_LSB = 1;
localparam SQ_MT_FIRST_LSB = 17;
localparam SQ_MT_LAST_LSB = 41;
localparam SQ_MT_WOP_LSB = 65;
localparam SQ_MT_LEN_LSB = 67;
localparam SQ_MT_MSN_LSB = 99;
localparam SQ_MT_FLUSH = 123;
localparam SQ_MT_W = 124;
localparam SQ_MT_SLOTS = 16;

// WQE store word, the first 36 bytes of a WQE
localparam SQ_WQE_W = 288;

// READ-response jobs
localparam SQ_RJ_NUM = 32;
localparam SQ_RJ_W = 5;
