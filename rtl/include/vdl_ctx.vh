// Context entry fields, LSB and width
localparam VDL_CX_STATE_LSB = 0;
localparam VDL_CX_STATE_W = 3;
localparam VDL_CX_ERR_CAUSE_LSB = 3;
localparam VDL_CX_ERR_CAUSE_W = 4;
localparam VDL_CX_DRAINED_LSB = 7;
localparam VDL_CX_CLASS_LSB = 8;
localparam VDL_CX_CLASS_W = 3;
localparam VDL_CX_PD_LSB = 11;
localparam VDL_CX_PD_W = 16;
localparam VDL_CX_SEND_CQ_LSB = 27;
localparam VDL_CX_RECV_CQ_LSB = 33;
localparam VDL_CX_CQ_W = 6;
localparam VDL_CX_MTU_LSB = 39;
localparam VDL_CX_MTU_W = 3;
localparam VDL_CX_LOSS_MODE_LSB = 42;
localparam VDL_CX_LOSS_MODE_W = 2;
localparam VDL_CX_DUPACK_THR_LSB = 44;
localparam VDL_CX_DUPACK_THR_W = 4;
localparam VDL_CX_RETRY_LIMIT_LSB = 48;
localparam VDL_CX_RETRY_LIMIT_W = 3;
localparam VDL_CX_RNR_LIMIT_LSB = 51;
localparam VDL_CX_RNR_LIMIT_W = 3;
localparam VDL_CX_ACK_COUNT_LSB = 54;
localparam VDL_CX_ACK_COUNT_W = 5;
localparam VDL_CX_ACK_TIME_LSB = 59;
localparam VDL_CX_ACK_TIME_W = 16;
localparam VDL_CX_POOL_CAP_LSB = 75;
localparam VDL_CX_POOL_CAP_W = 2;
localparam VDL_CX_RNR_DELAY_LSB = 77;
localparam VDL_CX_RNR_DELAY_W = 16;

// Requester fields
localparam VDL_CX_NEXT_PSN_LSB = 93;
localparam VDL_CX_UNA_LSB = 117;
localparam VDL_CX_SEND_MSN_LSB = 141;
localparam VDL_CX_SR_MSN_LSB = 165;
localparam VDL_CX_RETRY_CNT_LSB = 189;
localparam VDL_CX_RETRY_CNT_W = 3;
localparam VDL_CX_RNR_CNT_LSB = 192;
localparam VDL_CX_RNR_CNT_W = 3;
localparam VDL_CX_BACKOFF_LSB = 195;
localparam VDL_CX_BACKOFF_W = 4;
localparam VDL_CX_DUPACK_CNT_LSB = 199;
localparam VDL_CX_DUPACK_CNT_W = 4;
localparam VDL_CX_IN_RECOVERY_LSB = 203;
// Bitmap mode keeps its round-open flag in the recovery bit, which only duplicate-ACK mode uses
localparam VDL_CX_ROUND_OPEN_LSB = 203;
localparam VDL_CX_RECOVERY_PSN_LSB = 204;
localparam VDL_CX_ROUND_TS_LSB = 228;
localparam VDL_CX_SACK_LSB = 260;
localparam VDL_CX_RETX_LSB = 388;
localparam VDL_CX_RDRESP_LSB = 516;

// Responder fields
localparam VDL_CX_EPSN_LSB = 644;
localparam VDL_CX_RX_MSN_LSB = 668;
localparam VDL_CX_PKT_SINCE_ACK_LSB = 692;
localparam VDL_CX_PKT_SINCE_ACK_W = 5;
localparam VDL_CX_ECHO_TS_LSB = 697;
localparam VDL_CX_ACK_PENDING_LSB = 729;
localparam VDL_CX_NAK_PENDING_LSB = 730;
localparam VDL_CX_NAK_SYN_LSB = 731;
localparam VDL_CX_NAK_PSN_LSB = 734;
localparam VDL_CX_BLOCK_VALID_LSB = 758;
localparam VDL_CX_BLOCK_EVEN_LSB = 760;
localparam VDL_CX_BLOCK_ODD_LSB = 768;

// Highest cumulative PSN, as its offset above UNA
localparam VDL_CX_CUM_OFFSET_LSB = 776;
localparam VDL_CX_CUM_OFFSET_W = 8;
localparam VDL_CX_W = 784;

// Message ends that an EPSN move passes, counted in modify 2 per group of eight PSNs of the
// two-block window and summed at write-back
localparam VDL_END_GROUP = 8;
localparam VDL_END_GROUPS = 32;
localparam VDL_END_GROUP_W = 4;

// Clients
localparam VDL_CLIENT_RX = 0;
localparam VDL_CLIENT_ACK = 1;
localparam VDL_CLIENT_TMR = 2;
localparam VDL_CLIENT_TX = 3;
localparam VDL_CLIENT_MAINT = 4;

// Op codes
localparam VDL_OP_W = 4;
localparam VDL_OP_TX_NEW = 4'h0;
localparam VDL_OP_TX_RETX = 4'h1;
localparam VDL_OP_TX_VALIDATE = 4'h2;
localparam VDL_OP_TX_RDRESP = 4'h3;
localparam VDL_OP_RX_REQ = 4'h4;
localparam VDL_OP_ACK_ACK = 4'h5;
localparam VDL_OP_ACK_NAK = 4'h6;
localparam VDL_OP_ACK_RDRESP = 4'h7;
localparam VDL_OP_ACK_BUILD = 4'h8;
localparam VDL_OP_TMR_RTO = 4'h9;
localparam VDL_OP_TMR_RNR = 4'hA;
localparam VDL_OP_TMR_ACK = 4'hB;
localparam VDL_OP_MT_MODIFY = 4'hC;
localparam VDL_OP_MT_QUERY = 4'hD;
localparam VDL_OP_MT_ERROR = 4'hE;
localparam VDL_OP_MT_DRAINED = 4'hF;

// Operand and result widths
localparam VDL_CTX_ARG_W = 256;
localparam VDL_CTX_RES_W = 256;

// TX_NEW operands and results
localparam VDL_A_NEW_COUNT_LSB = 0;
localparam VDL_A_NEW_COUNT_W = 5;
localparam VDL_A_NEW_READ = 5;
localparam VDL_A_NEW_SR = 6;
localparam VDL_A_NEW_MSG_START = 7;
localparam VDL_R_NEW_PSN_LSB = 0;
localparam VDL_R_NEW_TS_LSB = 24;
localparam VDL_R_NEW_UNA_LSB = 56;
localparam VDL_R_NEW_MSN_LSB = 80;
localparam VDL_R_NEW_SR_MSN_LSB = 104;

// TX_RETX results
localparam VDL_R_RETX_PSN_LSB = 0;
localparam VDL_R_RETX_TS_LSB = 24;
localparam VDL_R_RETX_MORE = 56;
localparam VDL_R_RETX_READ = 57;

// TX_VALIDATE operands
localparam VDL_A_VAL_PSN_LSB = 0;

// RX_REQ operands
localparam VDL_A_RX_PSN_LSB = 0;
localparam VDL_A_RX_TS_LSB = 24;
localparam VDL_A_RX_COUNT_LSB = 56;
localparam VDL_A_RX_COUNT_W = 5;
localparam VDL_A_RX_READ = 61;
localparam VDL_A_RX_ACK_REQ = 62;
localparam VDL_A_RX_MSG_END = 63;
localparam VDL_A_RX_SR_END = 64;
localparam VDL_A_RX_CHECK_OK = 65;
localparam VDL_A_RX_SYN_LSB = 66;
localparam VDL_A_RX_CAUSE_LSB = 69;
localparam VDL_A_RX_RNR = 73;
localparam VDL_A_RX_NO_JOB = 74;
localparam VDL_A_RX_NEXT_NAK = 75;

// RX_REQ results
localparam VDL_RXC_W = 2;
localparam VDL_RXC_EXPECTED = 2'd0;
localparam VDL_RXC_AHEAD = 2'd1;
localparam VDL_RXC_DUPLICATE = 2'd2;
localparam VDL_RXC_OUTSIDE = 2'd3;
localparam VDL_R_RX_CLASS_LSB = 0;
localparam VDL_R_RX_ACCEPT = 2;
localparam VDL_R_RX_EXECUTE = 3;
localparam VDL_R_RX_ACK_QUEUE = 4;
localparam VDL_R_RX_ACK_TIMER = 5;
localparam VDL_R_RX_NAK = 6;
localparam VDL_R_RX_TO_ERROR = 7;
localparam VDL_R_RX_DROP_LSB = 8;
localparam VDL_R_RX_EPSN_OLD_LSB = 12;
localparam VDL_R_RX_EPSN_NEW_LSB = 36;
localparam VDL_R_RX_ACK_TIME_LSB = 84;
localparam VDL_R_RX_STATE_LSB = 100;

// ACK_ACK, ACK_NAK and ACK_RDRESP operands
localparam VDL_A_ACK_PSN_LSB = 0;
localparam VDL_A_ACK_ECHO_TS_LSB = 24;
localparam VDL_A_ACK_SYN_LSB = 56;
localparam VDL_A_ACK_SACK_LSB = 64;

// ACK_ACK, ACK_NAK and ACK_RDRESP results
localparam VDL_R_ACK_UNA_OLD_LSB = 0;
localparam VDL_R_ACK_UNA_NEW_LSB = 24;
localparam VDL_R_ACK_NEXT_PSN_LSB = 48;
localparam VDL_R_ACK_PROGRESS = 72;
localparam VDL_R_ACK_RETX_SET = 73;
localparam VDL_R_ACK_ALL_ACKED = 74;
localparam VDL_R_ACK_TO_ERROR = 75;
localparam VDL_R_ACK_RNR = 76;
localparam VDL_R_ACK_RTT_VALID = 77;
localparam VDL_R_ACK_RETX_CAUSE_LSB = 78;
localparam VDL_R_ACK_RETX_COUNT_LSB = 80;
localparam VDL_R_ACK_RNR_DELAY_LSB = 88;

// Retransmission causes
localparam VDL_RETX_CAUSE_W = 2;
localparam VDL_RETX_DUPACK = 2'd0;
localparam VDL_RETX_BITMAP = 2'd1;
localparam VDL_RETX_RTO = 2'd2;
localparam VDL_RETX_RNR = 2'd3;

// ACK_BUILD results
localparam VDL_ACKK_W = 2;
localparam VDL_ACKK_NONE = 2'd0;
localparam VDL_ACKK_ACK = 2'd1;
localparam VDL_ACKK_NAK = 2'd2;
localparam VDL_R_AB_KIND_LSB = 0;
localparam VDL_R_AB_SYN_LSB = 2;
localparam VDL_R_AB_PSN_LSB = 8;
localparam VDL_R_AB_MSN_LSB = 32;
localparam VDL_R_AB_ECHO_TS_LSB = 56;
localparam VDL_R_AB_CLASS_LSB = 88;
localparam VDL_R_AB_SACK_LSB = 96;

// TMR_RTO, TMR_RNR and TMR_ACK results
localparam VDL_R_TMR_FIRED = 0;
localparam VDL_R_TMR_TO_ERROR = 1;
localparam VDL_R_TMR_OUTSTANDING = 2;
localparam VDL_R_TMR_ACK_QUEUE = 3;
localparam VDL_R_TMR_BACKOFF_LSB = 4;
localparam VDL_R_TMR_RNR_DELAY_LSB = 8;
localparam VDL_R_TMR_ACK_TIME_LSB = 24;

// MT_MODIFY operands: mask, state and the argument words in the order of
// the modify QP command, packed by field
localparam VDL_A_MQ_MASK_LSB = 0;
localparam VDL_A_MQ_STATE_LSB = 8;
localparam VDL_A_MQ_MTU_LSB = 11;
localparam VDL_A_MQ_CLASS_LSB = 14;
localparam VDL_A_MQ_SEND_CQ_LSB = 17;
localparam VDL_A_MQ_RECV_CQ_LSB = 23;
localparam VDL_A_MQ_POOL_CAP_LSB = 29;
localparam VDL_A_MQ_PD_LSB = 31;
localparam VDL_A_MQ_LOSS_MODE_LSB = 47;
localparam VDL_A_MQ_DUPACK_LSB = 49;
localparam VDL_A_MQ_RETRY_LSB = 53;
localparam VDL_A_MQ_RNR_LIMIT_LSB = 56;
localparam VDL_A_MQ_RNR_DELAY_LSB = 59;
localparam VDL_A_MQ_ACK_COUNT_LSB = 75;
localparam VDL_A_MQ_ACK_TIME_LSB = 80;
localparam VDL_A_MQ_SEND_PSN_LSB = 96;
localparam VDL_A_MQ_RECV_PSN_LSB = 120;
localparam VDL_A_MQ_RING_BAD = 144;

// MT_ERROR operands
localparam VDL_A_ERR_CAUSE_LSB = 0;
localparam VDL_A_ERR_SYN_LSB = 4;
localparam VDL_A_ERR_PSN_LSB = 8;
localparam VDL_A_ERR_RESEND = 32;

// MT_MODIFY and MT_QUERY results
localparam VDL_R_MQ_STATUS_LSB = 0;
localparam VDL_R_MQ_STATE_LSB = 4;
localparam VDL_R_MQ_CAUSE_LSB = 7;
localparam VDL_R_MQ_DRAINED = 11;
localparam VDL_R_MQ_NEXT_PSN_LSB = 12;
localparam VDL_R_MQ_UNA_LSB = 36;
localparam VDL_R_MQ_EPSN_LSB = 60;
localparam VDL_R_MQ_RETRY_CNT_LSB = 84;
localparam VDL_R_MQ_CLASS_LSB = 88;

// MT_ERROR result
localparam VDL_R_MQ_ACK_QUEUE = 92;
