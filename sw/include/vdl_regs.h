/* vidalia-rdma registers, host structures and codes */
#ifndef VDL_REGS_H
#define VDL_REGS_H

#include <stdint.h>

/* Global registers */
#define VDL_REG_ID            0x0000u
#define VDL_REG_CTRL          0x0004u
#define VDL_REG_STATUS        0x0008u
#define VDL_REG_MAC_LO        0x0010u
#define VDL_REG_MAC_HI        0x0014u
#define VDL_REG_IP_ADDR       0x0018u
#define VDL_REG_UDP_PORT      0x001Cu
#define VDL_REG_SQ_DOORBELL   0x0020u
#define VDL_REG_RQ_DOORBELL   0x0024u
#define VDL_REG_TICK          0x0028u
#define VDL_REG_RTO_MIN       0x002Cu
#define VDL_REG_RTO_MAX       0x0030u
#define VDL_REG_RTO_INIT      0x0034u
#define VDL_REG_IRQ_STATUS    0x0040u
#define VDL_REG_IRQ_ENABLE    0x0044u
#define VDL_REG_ERR_QP        0x0048u
#define VDL_REG_XLATE_HITS    0x004Cu
#define VDL_REG_XLATE_MISSES  0x0050u
#define VDL_ID_VALUE          0x56444C01u

#define VDL_CTRL_TX_ENABLE    (1u << 0)
#define VDL_CTRL_RX_ENABLE    (1u << 1)
#define VDL_STATUS_INIT_DONE  (1u << 0)
#define VDL_STATUS_CMD_BUSY   (1u << 1)
#define VDL_IRQ_CQ_OVERFLOW   (1u << 0)
#define VDL_IRQ_QP_ERROR      (1u << 1)
#define VDL_IRQ_AXI_ERROR     (1u << 2)

/* Doorbell word */
#define VDL_DOORBELL(qpn, index) (((uint32_t)(index) << 16) | ((uint32_t)(qpn) & 0x3FFu))

/* Commands */
#define VDL_REG_CMD_ARG(n)    (0x0080u + 4u * (n))
#define VDL_CMD_NUM_ARG       32
#define VDL_REG_CMD           0x0100u
#define VDL_REG_CMD_STATUS    0x0104u
#define VDL_REG_CMD_RES(n)    (0x0140u + 4u * (n))
#define VDL_CMD_NUM_RES       16
#define VDL_CMD_BUSY          (1u << 31)

#define VDL_CMD_MODIFY_QP     1u
#define VDL_CMD_QUERY_QP      2u
#define VDL_CMD_WRITE_REGION  3u
#define VDL_CMD_WRITE_CQ      4u
#define VDL_CMD_SET_PACER     5u

#define VDL_CST_OK            0u
#define VDL_CST_BAD_STATE     1u
#define VDL_CST_BAD_FIELD     2u
#define VDL_CST_BAD_ARG       3u
#define VDL_CST_NOT_DRAINED   4u
#define VDL_CST_BAD_COMMAND   5u

/* Modify QP argument words */
#define VDL_MQ_ARG_QPN        0
#define VDL_MQ_ARG_MASK       1
#define VDL_MQ_ARG_STATE      2
#define VDL_MQ_ARG_DMAC_LO    3
#define VDL_MQ_ARG_DMAC_HI    4
#define VDL_MQ_ARG_DEST_IP    5
#define VDL_MQ_ARG_SRC_PORT   6
#define VDL_MQ_ARG_REMOTE_QPN 7
#define VDL_MQ_ARG_SQ_BASE_LO 8
#define VDL_MQ_ARG_SQ_BASE_HI 9
#define VDL_MQ_ARG_SQ_LOG     10
#define VDL_MQ_ARG_RQ_BASE_LO 11
#define VDL_MQ_ARG_RQ_BASE_HI 12
#define VDL_MQ_ARG_RQ_LOG     13
#define VDL_MQ_ARG_BASIC      14
#define VDL_MQ_ARG_PD         15
#define VDL_MQ_ARG_LOSS       16
#define VDL_MQ_ARG_ACK        17
#define VDL_MQ_ARG_SEND_PSN   18
#define VDL_MQ_ARG_RECV_PSN   19

#define VDL_MQ_STATE          (1u << 0)
#define VDL_MQ_PATH           (1u << 1)
#define VDL_MQ_SQ             (1u << 2)
#define VDL_MQ_RQ             (1u << 3)
#define VDL_MQ_BASIC          (1u << 4)
#define VDL_MQ_LOSS           (1u << 5)
#define VDL_MQ_ACK            (1u << 6)
#define VDL_MQ_PSN            (1u << 7)

#define VDL_MQ_BASIC_WORD(mtu, cls, send_cq, recv_cq, pool_cap) \
  (((uint32_t)(mtu) & 7u) | (((uint32_t)(cls) & 7u) << 4) | \
   (((uint32_t)(send_cq) & 63u) << 8) | (((uint32_t)(recv_cq) & 63u) << 16) | \
   (((uint32_t)(pool_cap) & 3u) << 24))
#define VDL_MQ_LOSS_WORD(mode, dupack, retry, rnr_limit, rnr_delay) \
  (((uint32_t)(mode) & 3u) | (((uint32_t)(dupack) & 15u) << 4) | \
   (((uint32_t)(retry) & 7u) << 8) | (((uint32_t)(rnr_limit) & 7u) << 12) | \
   (((uint32_t)(rnr_delay) & 0xFFFFu) << 16))
#define VDL_MQ_ACK_WORD(count, time) \
  (((uint32_t)(count) & 31u) | (((uint32_t)(time) & 0xFFFFu) << 8))

/* QP states */
#define VDL_QPS_RESET         0u
#define VDL_QPS_INIT          1u
#define VDL_QPS_RTR           2u
#define VDL_QPS_RTS           3u
#define VDL_QPS_ERROR         4u

/* Loss modes and MTU codes */
#define VDL_LOSS_DUPACK       0u
#define VDL_LOSS_BITMAP       1u
#define VDL_LOSS_TIMEOUT      2u
#define VDL_MTU_256           0u
#define VDL_MTU_512           1u
#define VDL_MTU_1024          2u
#define VDL_MTU_2048          3u
#define VDL_MTU_4096          4u

/* Write region argument words and bits */
#define VDL_WR_ARG_INDEX      0
#define VDL_WR_ARG_KEY        1
#define VDL_WR_ARG_PD         2
#define VDL_WR_ARG_RIGHTS     3
#define VDL_WR_ARG_VA_LO      4
#define VDL_WR_ARG_VA_HI      5
#define VDL_WR_ARG_LEN_LO     6
#define VDL_WR_ARG_LEN_HI     7
#define VDL_WR_ARG_PHYS_LO    8
#define VDL_WR_ARG_PHYS_HI    9
#define VDL_WR_ARG_MODE       10
#define VDL_RIGHT_LOCAL_READ   (1u << 0)
#define VDL_RIGHT_LOCAL_WRITE  (1u << 1)
#define VDL_RIGHT_REMOTE_READ  (1u << 2)
#define VDL_RIGHT_REMOTE_WRITE (1u << 3)
#define VDL_REGION_VALID       (1u << 0)
#define VDL_REGION_PAGE_2M     (1u << 1)
#define VDL_REGION_CONTIGUOUS  (1u << 2)

/* Write CQ argument words */
#define VDL_WC_ARG_CQ         0
#define VDL_WC_ARG_BASE_LO    1
#define VDL_WC_ARG_BASE_HI    2
#define VDL_WC_ARG_LOG        3
#define VDL_WC_ARG_MOD_COUNT  4
#define VDL_WC_ARG_MOD_TIME   5
#define VDL_WC_ARG_IRQ_ENABLE 6

/* Set pacer argument words */
#define VDL_SP_ARG_QPN        0
#define VDL_SP_ARG_RATE       1
#define VDL_SP_ARG_BURST      2

/* Scheduler classes */
#define VDL_REG_CLASS_CFG(c)  (0x0200u + 16u * (c))
#define VDL_REG_CLASS_RATE(c) (0x0204u + 16u * (c))
#define VDL_REG_CLASS_POOL(c) (0x0208u + 16u * (c))
#define VDL_CLASS_EXACT       0u
#define VDL_CLASS_MINIMUM     1u
#define VDL_CLASS_BEST_EFFORT 2u
#define VDL_CLASS_OFF         3u
#define VDL_CLASS_CFG_WORD(type, share) (((uint32_t)(type) & 3u) | (((uint32_t)(share) & 0xFFu) << 8))

/* Counters */
#define VDL_REG_CNT_QP_SEL(i) (0x0400u + 4u * (i))
#define VDL_REG_CNT_INDEX     0x0500u
#define VDL_REG_CNT_LO        0x0504u
#define VDL_REG_CNT_HI        0x0508u
#define VDL_CNT_INDEX_CLASS(c, event) ((((uint32_t)(c) & 7u) << 8) | ((uint32_t)(event) & 63u))
#define VDL_CNT_INDEX_QP(slot, event) ((1u << 14) | (((uint32_t)(slot) & 63u) << 8) | ((uint32_t)(event) & 63u))

/* Completion queues */
#define VDL_REG_CQ_CI(q)      (0x1000u + 8u * (q))
#define VDL_REG_CQ_PI(q)      (0x1004u + 8u * (q))
#define VDL_CQ_ARM            (1u << 31)
#define VDL_CQ_OVERFLOW       (1u << 31)

/* Send WQE, 64 bytes */
struct vdl_send_wqe {
  uint8_t opcode;
  uint8_t reserved0[3];
  uint32_t length;
  uint64_t local_addr;
  uint32_t local_key;
  uint32_t immediate;
  uint64_t remote_addr;
  uint32_t remote_key;
  uint8_t software[28];
};

#define VDL_WOP_SEND          0u
#define VDL_WOP_WRITE         1u
#define VDL_WOP_WRITE_IMM     2u
#define VDL_WOP_READ          3u

/* Receive WQE, 32 bytes */
struct vdl_recv_wqe {
  uint64_t addr;
  uint32_t length;
  uint32_t local_key;
  uint8_t software[16];
};

/* CQE, 32 bytes */
struct vdl_cqe {
  uint8_t opcode;
  uint8_t status;
  uint16_t wqe_index;
  uint32_t qpn;
  uint32_t byte_len;
  uint32_t immediate;
  uint8_t reserved[15];
  uint8_t phase;
};

#define VDL_COP_SEND          0u
#define VDL_COP_WRITE         1u
#define VDL_COP_WRITE_IMM     2u
#define VDL_COP_READ          3u
#define VDL_COP_RECV          4u
#define VDL_COP_RECV_IMM      5u

#define VDL_ST_OK               0u
#define VDL_ST_FLUSH            1u
#define VDL_ST_RETRY_EXCEEDED   2u
#define VDL_ST_RNR_EXCEEDED     3u
#define VDL_ST_REMOTE_ACCESS    4u
#define VDL_ST_REMOTE_INVALID   5u
#define VDL_ST_LOCAL_PROTECTION 6u
#define VDL_ST_AXI_ERROR        7u
#define VDL_ST_CQ_OVERFLOW      8u
#define VDL_ST_LOCAL_LENGTH     9u
#define VDL_ST_HOST_REQUEST     10u
#define VDL_ST_REMOTE_SEQUENCE  11u

#endif
