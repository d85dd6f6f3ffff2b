// Global registers
localparam VDL_REG_ID = 16'h0000;
localparam VDL_REG_CTRL = 16'h0004;
localparam VDL_REG_STATUS = 16'h0008;
localparam VDL_REG_MAC_LO = 16'h0010;
localparam VDL_REG_MAC_HI = 16'h0014;
localparam VDL_REG_IP_ADDR = 16'h0018;
localparam VDL_REG_UDP_PORT = 16'h001C;
localparam VDL_REG_SQ_DOORBELL = 16'h0020;
localparam VDL_REG_RQ_DOORBELL = 16'h0024;
localparam VDL_REG_TICK = 16'h0028;
localparam VDL_REG_RTO_MIN = 16'h002C;
localparam VDL_REG_RTO_MAX = 16'h0030;
localparam VDL_REG_RTO_INIT = 16'h0034;
localparam VDL_REG_IRQ_STATUS = 16'h0040;
localparam VDL_REG_IRQ_ENABLE = 16'h0044;
localparam VDL_REG_ERR_QP = 16'h0048;
localparam VDL_REG_XLATE_HITS = 16'h004C;
localparam VDL_REG_XLATE_MISSES = 16'h0050;
localparam VDL_ID_VALUE = 32'h56444C01;

// CTRL bits
localparam VDL_CTRL_TX_ENABLE = 0;
localparam VDL_CTRL_RX_ENABLE = 1;

// STATUS bits
localparam VDL_STATUS_INIT_DONE = 0;
localparam VDL_STATUS_CMD_BUSY = 1;

// IRQ_STATUS bits, write one to clear
localparam VDL_IRQ_CQ_OVERFLOW = 0;
localparam VDL_IRQ_QP_ERROR = 1;
localparam VDL_IRQ_AXI_ERROR = 2;

// Command staging
localparam VDL_REG_CMD_ARG0 = 16'h0080;
localparam VDL_CMD_NUM_ARG = 32;
localparam VDL_REG_CMD = 16'h0100;
localparam VDL_REG_CMD_STATUS = 16'h0104;
localparam VDL_REG_CMD_RES0 = 16'h0140;
localparam VDL_CMD_NUM_RES = 16;
localparam VDL_CMD_BUSY_BIT = 31;

// Command codes
localparam VDL_CMD_W = 4;
localparam VDL_CMD_NOP = 4'h0;
localparam VDL_CMD_MODIFY_QP = 4'h1;
localparam VDL_CMD_QUERY_QP = 4'h2;
localparam VDL_CMD_WRITE_REGION = 4'h3;
localparam VDL_CMD_WRITE_CQ = 4'h4;
localparam VDL_CMD_SET_PACER = 4'h5;

// Command status
localparam VDL_CST_W = 4;
localparam VDL_CST_OK = 4'h0;
localparam VDL_CST_BAD_STATE = 4'h1;
localparam VDL_CST_BAD_FIELD = 4'h2;
localparam VDL_CST_BAD_ARG = 4'h3;
localparam VDL_CST_NOT_DRAINED = 4'h4;
localparam VDL_CST_BAD_COMMAND = 4'h5;

// Modify QP argument words
localparam VDL_MQ_ARG_QPN = 0;
localparam VDL_MQ_ARG_MASK = 1;
localparam VDL_MQ_ARG_STATE = 2;
localparam VDL_MQ_ARG_DMAC_LO = 3;
localparam VDL_MQ_ARG_DMAC_HI = 4;
localparam VDL_MQ_ARG_DEST_IP = 5;
localparam VDL_MQ_ARG_SRC_PORT = 6;
localparam VDL_MQ_ARG_REMOTE_QPN = 7;
localparam VDL_MQ_ARG_SQ_BASE_LO = 8;
localparam VDL_MQ_ARG_SQ_BASE_HI = 9;
localparam VDL_MQ_ARG_SQ_LOG = 10;
localparam VDL_MQ_ARG_RQ_BASE_LO = 11;
localparam VDL_MQ_ARG_RQ_BASE_HI = 12;
localparam VDL_MQ_ARG_RQ_LOG = 13;
localparam VDL_MQ_ARG_BASIC = 14;
localparam VDL_MQ_ARG_PD = 15;
localparam VDL_MQ_ARG_LOSS = 16;
localparam VDL_MQ_ARG_ACK = 17;
localparam VDL_MQ_ARG_SEND_PSN = 18;
localparam VDL_MQ_ARG_RECV_PSN = 19;

// Modify QP mask bits
localparam VDL_MQ_MASK_W = 8;
localparam VDL_MQ_STATE = 0;
localparam VDL_MQ_PATH = 1;
localparam VDL_MQ_SQ = 2;
localparam VDL_MQ_RQ = 3;
localparam VDL_MQ_BASIC = 4;
localparam VDL_MQ_LOSS = 5;
localparam VDL_MQ_ACK = 6;
localparam VDL_MQ_PSN = 7;

// BASIC word fields
localparam VDL_MQ_MTU_LSB = 0;
localparam VDL_MQ_CLASS_LSB = 4;
localparam VDL_MQ_SEND_CQ_LSB = 8;
localparam VDL_MQ_RECV_CQ_LSB = 16;
localparam VDL_MQ_POOL_CAP_LSB = 24;

// LOSS word fields
localparam VDL_MQ_LOSS_MODE_LSB = 0;
localparam VDL_MQ_DUPACK_LSB = 4;
localparam VDL_MQ_RETRY_LSB = 8;
localparam VDL_MQ_RNR_LIMIT_LSB = 12;
localparam VDL_MQ_RNR_DELAY_LSB = 16;

// ACK word fields
localparam VDL_MQ_ACK_COUNT_LSB = 0;
localparam VDL_MQ_ACK_TIME_LSB = 8;

// Write region argument words
localparam VDL_WR_ARG_INDEX = 0;
localparam VDL_WR_ARG_KEY = 1;
localparam VDL_WR_ARG_PD = 2;
localparam VDL_WR_ARG_RIGHTS = 3;
localparam VDL_WR_ARG_VA_LO = 4;
localparam VDL_WR_ARG_VA_HI = 5;
localparam VDL_WR_ARG_LEN_LO = 6;
localparam VDL_WR_ARG_LEN_HI = 7;
localparam VDL_WR_ARG_PHYS_LO = 8;
localparam VDL_WR_ARG_PHYS_HI = 9;
localparam VDL_WR_ARG_MODE = 10;

// Region rights and mode bits
localparam VDL_RIGHT_LOCAL_READ = 0;
localparam VDL_RIGHT_LOCAL_WRITE = 1;
localparam VDL_RIGHT_REMOTE_READ = 2;
localparam VDL_RIGHT_REMOTE_WRITE = 3;
localparam VDL_REGION_VALID = 0;
localparam VDL_REGION_PAGE_2M = 1;
localparam VDL_REGION_CONTIGUOUS = 2;

// Write CQ argument words
localparam VDL_WC_ARG_CQ = 0;
localparam VDL_WC_ARG_BASE_LO = 1;
localparam VDL_WC_ARG_BASE_HI = 2;
localparam VDL_WC_ARG_LOG = 3;
localparam VDL_WC_ARG_MOD_COUNT = 4;
localparam VDL_WC_ARG_MOD_TIME = 5;
localparam VDL_WC_ARG_IRQ_ENABLE = 6;

// Set pacer argument words
localparam VDL_SP_ARG_QPN = 0;
localparam VDL_SP_ARG_RATE = 1;
localparam VDL_SP_ARG_BURST = 2;

// Scheduler classes, 16 bytes each
localparam VDL_REG_CLASS_BASE = 16'h0200;
localparam VDL_REG_CLASS_STRIDE = 16;
localparam VDL_CLASS_CFG = 0;
localparam VDL_CLASS_RATE = 4;
localparam VDL_CLASS_POOL = 8;

// Counters
localparam VDL_REG_CNT_QP_SEL = 16'h0400;
localparam VDL_REG_CNT_INDEX = 16'h0500;
localparam VDL_REG_CNT_LO = 16'h0504;
localparam VDL_REG_CNT_HI = 16'h0508;

// Completion queues, 8 bytes each
localparam VDL_REG_CQ_BASE = 16'h1000;
localparam VDL_REG_CQ_STRIDE = 8;
localparam VDL_CQ_CI = 0;
localparam VDL_CQ_PI = 4;
localparam VDL_CQ_ARM_BIT = 31;
localparam VDL_CQ_OVERFLOW_BIT = 31;
