// Global sizes
localparam VDL_NUM_QP = 1024;
localparam VDL_QPN_W = 10;
localparam VDL_QPN_WIRE_W = 24;
localparam VDL_PSN_W = 24;
localparam VDL_MSN_W = 24;
localparam VDL_WINDOW = 128;
localparam VDL_WINDOW_W = 7;
localparam VDL_NUM_CLASS = 8;
localparam VDL_CLASS_W = 3;
localparam VDL_NUM_CQ = 64;
localparam VDL_CQ_W = 6;
localparam VDL_PD_W = 16;
localparam VDL_KEY_W = 32;
localparam VDL_NUM_REGION = 4096;
localparam VDL_REGION_W = 12;
localparam VDL_ADDR_W = 64;
localparam VDL_LEN_W = 32;
localparam VDL_TS_W = 32;
localparam VDL_TICK_W = 16;
localparam VDL_DATA_W = 512;
localparam VDL_KEEP_W = 64;
localparam VDL_BEAT_BYTES = 64;
localparam VDL_WQE_IDX_W = 16;
localparam VDL_RING_LOG_W = 4;
localparam VDL_MTU_W = 3;
localparam VDL_NUM_POOL_BLOCK = 256;
localparam VDL_POOL_BLOCK_W = 8;
localparam VDL_POOL_BITS = 128;
localparam VDL_AXI_ID_W = 6;
localparam VDL_AXI_LEN_W = 8;
localparam VDL_AXIL_ADDR_W = 16;
localparam VDL_AXIL_DATA_W = 32;
localparam VDL_WSEQ_W = 16;
localparam VDL_DMA_LEN_W = 13;
localparam VDL_BUF_HANDLE_W = 8;
localparam VDL_FRAME_LEN_W = 14;

// MTU codes, payload bytes = 256 << code
localparam VDL_MTU_256 = 3'd0;
localparam VDL_MTU_512 = 3'd1;
localparam VDL_MTU_1024 = 3'd2;
localparam VDL_MTU_2048 = 3'd3;
localparam VDL_MTU_4096 = 3'd4;

// Queue pair states
localparam VDL_QPS_W = 3;
localparam VDL_QPS_RESET = 3'd0;
localparam VDL_QPS_INIT = 3'd1;
localparam VDL_QPS_RTR = 3'd2;
localparam VDL_QPS_RTS = 3'd3;
localparam VDL_QPS_ERROR = 3'd4;

// Loss detection modes
localparam VDL_LOSS_W = 2;
localparam VDL_LOSS_DUPACK = 2'd0;
localparam VDL_LOSS_BITMAP = 2'd1;
localparam VDL_LOSS_TIMEOUT = 2'd2;

// Scheduler class types
localparam VDL_CLASS_TYPE_W = 2;
localparam VDL_CLASS_EXACT = 2'd0;
localparam VDL_CLASS_MINIMUM = 2'd1;
localparam VDL_CLASS_BEST_EFFORT = 2'd2;
localparam VDL_CLASS_OFF = 2'd3;

// Counter events
localparam VDL_EVT_W = 6;
localparam VDL_EVT_TX_PACKET = 6'd0;
localparam VDL_EVT_RX_PACKET = 6'd1;
localparam VDL_EVT_RETX_DUPACK = 6'd2;
localparam VDL_EVT_RETX_BITMAP = 6'd3;
localparam VDL_EVT_RETX_RTO = 6'd4;
localparam VDL_EVT_RETX_RNR = 6'd5;
localparam VDL_EVT_TIMEOUT = 6'd6;
localparam VDL_EVT_DUPLICATE = 6'd7;
localparam VDL_EVT_ECN = 6'd8;
localparam VDL_EVT_POOL_HIGH = 6'd9;
localparam VDL_EVT_ACK_SENT = 6'd10;
localparam VDL_EVT_NAK_SENT = 6'd11;
localparam VDL_EVT_DROP_BASE = 6'd16;
localparam VDL_NUM_EVT = 32;

// Scheduler grant kinds
localparam VDL_GRANT_W = 2;
localparam VDL_GRANT_NEW = 2'd0;
localparam VDL_GRANT_RETX = 2'd1;
localparam VDL_GRANT_RDRESP = 2'd2;

// Snapshot width: context entry, then even and odd pool blocks
localparam VDL_SNAP_W = 1040;

// Field widths between units
localparam VDL_TAG_W = 8;
localparam VDL_MAC_W = 48;
localparam VDL_IP_W = 32;
localparam VDL_PORT_W = 16;
localparam VDL_IMM_W = 32;
localparam VDL_FLAGS_W = 8;
localparam VDL_SHARE_W = 8;
localparam VDL_RATE_W = 32;
localparam VDL_CHARGE_W = 16;
localparam VDL_ACCESS_W = 4;
localparam VDL_SEG_COUNT_W = 2;
localparam VDL_COUNT_W = 5;
localparam VDL_TMR_CMD_W = 2;
localparam VDL_CNT_W = 48;
localparam VDL_CNT_INDEX_W = 16;
localparam VDL_NUM_CNT_QP = 64;
localparam VDL_WR_NUM_ARG = 11;

// Timer commands from vdl_loss
localparam VDL_TMR_RESTART = 2'd0;
localparam VDL_TMR_CANCEL = 2'd1;
localparam VDL_TMR_RNR = 2'd2;
localparam VDL_TMR_SET_RTO = 2'd3;
