#ifndef HG_REGS_H
#define HG_REGS_H

#include <stdint.h>

#define HG_ID_VALUE 0x48475445u

/* global registers */
#define HG_REG_ID             0x0000u
#define HG_REG_STATUS         0x0004u
#define HG_REG_CONTROL        0x0008u
#define HG_REG_IRQ_STATUS     0x0010u
#define HG_REG_IRQ_ENABLE     0x0014u
#define HG_REG_FREE_CELLS     0x0018u
#define HG_REG_LOST_CELLS     0x001Cu
#define HG_REG_CYCLE_LEN      0x0020u
#define HG_REG_INCREMENT_FRAC 0x0024u
#define HG_REG_INCREMENT_NS   0x0028u
#define HG_REG_TIME_SET_LO    0x0030u
#define HG_REG_TIME_SET_HI    0x0034u
#define HG_REG_TIME_NS_LO     0x0040u
#define HG_REG_TIME_NS_HI     0x0044u
#define HG_REG_TIME_FRAC      0x0048u
#define HG_REG_TIME_CYCLE_NUM 0x004Cu
#define HG_REG_TIME_CYCLE_NS  0x0050u
#define HG_REG_TIME_CONT_LO   0x0054u
#define HG_REG_TIME_CONT_HI   0x0058u
#define HG_REG_ECC_INJECT     0x0060u
#define HG_REG_ECC_CLEAR      0x0064u

/* per port, p = 0..8 with 8 the host port */
#define HG_PORTS 9u
#define HG_REG_DEFAULT_VID(p) (0x0100u + 0x10u * (p))
#define HG_REG_DRR_QUANTUM(p) (0x0104u + 0x10u * (p))
#define HG_REG_ARRIVAL_LO(p)  (0x0108u + 0x10u * (p))
#define HG_REG_ARRIVAL_HI(p)  (0x010Cu + 0x10u * (p))

/* per bank and port */
#define HG_REG_BE_RATE(b, p)  (0x0200u + 0x100u * (b) + 0x8u * (p))
#define HG_REG_BE_BURST(b, p) (0x0204u + 0x100u * (b) + 0x8u * (p))

/* per port and class, c = 0..8 */
#define HG_CLASSES 9u
#define HG_REG_SHARE(p, c) (0x0400u + 0x40u * (p) + 0x4u * (c))

/* per RAM, r = 0..3 */
#define HG_ECC_RAMS 4u
#define HG_REG_ECC_CORR_COUNT(r)   (0x0700u + 0x20u * (r))
#define HG_REG_ECC_UNCORR_COUNT(r) (0x0704u + 0x20u * (r))
#define HG_REG_ECC_FIRST(r)        (0x0708u + 0x20u * (r))
#define HG_REG_ECC_LAST(r)         (0x070Cu + 0x20u * (r))

/* indirect table access */
#define HG_REG_TBL_COMMAND          0x0800u
#define HG_REG_TBL_STATUS           0x0804u
#define HG_REG_TBL_MAC_LO           0x0808u
#define HG_REG_TBL_MAC_HI           0x080Cu
#define HG_REG_TBL_VID              0x0810u
#define HG_REG_TBL_STREAM           0x0814u
#define HG_REG_TBL_REC_CTRL         0x0820u
#define HG_REG_TBL_REC_MAX_LEN      0x0824u
#define HG_REG_TBL_REC_WINDOW_OPEN  0x0828u
#define HG_REG_TBL_REC_WINDOW_CLOSE 0x082Cu
#define HG_REG_TBL_REC_RC_INTERVAL  0x0830u
#define HG_REG_TBL_REC_RC_JITTER    0x0834u
#define HG_REG_TBL_RES_CTRL         0x0840u
#define HG_REG_TBL_RES_MAX_LEN      0x0844u
#define HG_REG_TBL_RES_WINDOW_OPEN  0x0848u
#define HG_REG_TBL_RES_WINDOW_CLOSE 0x084Cu
#define HG_REG_TBL_RES_RC_INTERVAL  0x0850u
#define HG_REG_TBL_RES_RC_JITTER    0x0854u

/* counter snapshots */
#define HG_REG_CNT_SELECT    0x0900u
#define HG_REG_CNT_STATUS    0x0904u
#define HG_REG_CNT_FRAMES_LO 0x0910u
#define HG_REG_CNT_FRAMES_HI 0x0914u
#define HG_REG_CNT_BYTES_LO  0x0918u
#define HG_REG_CNT_BYTES_HI  0x091Cu
#define HG_REG_CNT_DROPS_LO  0x0920u
#define HG_REG_CNT_DROPS_HI  0x0924u

/* STATUS */
#define HG_STATUS_READY       (1u << 0)
#define HG_STATUS_SYNCED      (1u << 1)
#define HG_STATUS_CYCLE_VALID (1u << 2)
#define HG_STATUS_TBL_BUSY    (1u << 3)
#define HG_STATUS_CNT_BUSY    (1u << 4)

/* CONTROL */
#define HG_CONTROL_SYNC_ENABLE      (1u << 0)
#define HG_CONTROL_ACTIVE_BANK      (1u << 1)
#define HG_CONTROL_SCHEDULE_STARTED (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define HG_IRQ_ECC_UNCORR(r)    (1u << (r))
#define HG_IRQ_ECC_CORR(r)      (1u << (4u + (r)))
#define HG_IRQ_CELLS_LOST       (1u << 8)
#define HG_IRQ_QUEUE_DISCARD    (1u << 9)
#define HG_IRQ_TBL_DONE         (1u << 10)
#define HG_IRQ_WRITE_REFUSED    (1u << 11)
#define HG_IRQ_INJECT_DONE      (1u << 12)
#define HG_IRQ_ALL              0x00001FFFu

/* FREE_CELLS, LOST_CELLS, CYCLE_LEN */
#define HG_CELLS_MASK     0x00003FFFu
#define HG_CYCLE_LEN_MASK 0x3FFFFFFFu
#define HG_CYCLE_NS_MASK  0x3FFFFFFFu

/* ECC_INJECT and ECC_CLEAR */
#define HG_ECC_RAM_DATA   0u
#define HG_ECC_RAM_LINK_A 1u
#define HG_ECC_RAM_LINK_B 2u
#define HG_ECC_RAM_QLINK  3u
#define HG_ECC_INJECT_ARM(r)  (1u << (r))
#define HG_ECC_INJECT_DOUBLE  (1u << 8)
#define HG_ECC_CLEAR_RAM(r)   (1u << (r))

/* ECC_FIRST and ECC_LAST */
#define HG_ECC_LOG_ADDRESS(v)  ((v) & 0x3FFFFu)
#define HG_ECC_LOG_SYNDROME(v) (((v) >> 18) & 0xFFu)
#define HG_ECC_LOG_UNCORR      (1u << 30)
#define HG_ECC_LOG_VALID       (1u << 31)

/* DEFAULT_VID and DRR_QUANTUM */
#define HG_VID_MASK             0x0FFFu
#define HG_DRR_QUANTUM(be0, be1) \
  ((((uint32_t)(be1) & 0xFFFFu) << 16) | ((uint32_t)(be0) & 0xFFFFu))

/* BE_RATE and BE_BURST */
#define HG_BE_RATE_ENABLE  (1u << 31)
#define HG_BE_RATE_MASK    0x00FFFFFFu
#define HG_BE_BURST_MASK   0x00FFFFFFu

/* SHARE */
#define HG_SHARE(reserved, threshold) \
  ((((uint32_t)(threshold) & 0x3FFFu) << 16) | ((uint32_t)(reserved) & 0x3FFFu))
#define HG_SHARE_RESERVED(v)  ((v) & 0x3FFFu)
#define HG_SHARE_THRESHOLD(v) (((v) >> 16) & 0x3FFFu)

/* TBL_COMMAND */
#define HG_TBL_OP_INSERT       0u
#define HG_TBL_OP_DELETE       1u
#define HG_TBL_OP_LOOKUP       2u
#define HG_TBL_OP_STREAM_WRITE 3u
#define HG_TBL_OP_STREAM_READ  4u
#define HG_TBL_COMMAND(op, bank) \
  (((uint32_t)(op) & 0x7u) | (((uint32_t)(bank) & 0x1u) << 8))

/* TBL_STATUS */
#define HG_TBL_STATUS_BUSY      (1u << 0)
#define HG_TBL_STATUS_CODE(v)   (((v) >> 4) & 0x7u)
#define HG_TBL_STATUS_STREAM(v) (((v) >> 16) & 0xFFFu)
#define HG_TBL_OK        0u
#define HG_TBL_FULL      1u
#define HG_TBL_EXISTS    2u
#define HG_TBL_NOT_FOUND 3u
#define HG_TBL_LOCKED    4u

/* TBL_REC_CTRL and TBL_RES_CTRL */
#define HG_REC_VALID          (1u << 0)
#define HG_REC_CLASS(v)       (((uint32_t)(v) & 0xFu) << 4)
#define HG_REC_PCP(v)         (((uint32_t)(v) & 0x7u) << 8)
#define HG_REC_PCP_REWRITE    (1u << 11)
#define HG_REC_PORT_MASK(v)   (((uint32_t)(v) & 0x1FFu) << 16)
#define HG_REC_GET_CLASS(v)     (((v) >> 4) & 0xFu)
#define HG_REC_GET_PCP(v)       (((v) >> 8) & 0x7u)
#define HG_REC_GET_PORT_MASK(v) (((v) >> 16) & 0x1FFu)
#define HG_CLASS_BE(n) (n)
#define HG_CLASS_RC0   6u
#define HG_CLASS_RC1   7u
#define HG_CLASS_TT    8u

/* CNT_SELECT */
#define HG_CNT_BLOCK_INGRESS 0u
#define HG_CNT_BLOCK_EGRESS  1u
#define HG_CNT_BLOCK_STREAM  2u
#define HG_CNT_SELECT(block, row) \
  ((((uint32_t)(block) & 0x3u) << 16) | ((uint32_t)(row) & 0xFFFu))
#define HG_CNT_ROW_INGRESS(p, reason) (16u * (p) + (reason))
#define HG_CNT_ROW_EGRESS(p, kind)    (8u * (p) + (kind))
#define HG_CNT_STATUS_BUSY (1u << 0)

/* ingress reasons */
#define HG_IN_FORWARDED      0u
#define HG_IN_FCS            1u
#define HG_IN_RUNT           2u
#define HG_IN_OVERSIZE       3u
#define HG_IN_CODE           4u
#define HG_IN_TRUNCATED      5u
#define HG_IN_MISS           6u
#define HG_IN_STREAM_INVALID 7u
#define HG_IN_TT_WINDOW      8u
#define HG_IN_TT_LENGTH      9u
#define HG_IN_TT_UNSYNC      10u
#define HG_IN_TT_SLOT_FULL   11u
#define HG_IN_RC_POLICED     12u
#define HG_IN_BE_RATE        13u
#define HG_IN_BUFFER         14u
#define HG_IN_RX_DROPPED     15u

/* egress kinds */
#define HG_EG_SENT          0u
#define HG_EG_ECC_ABORT     1u
#define HG_EG_TT_LATE       2u
#define HG_EG_RESET_DROP    3u
#define HG_EG_LATE_LAUNCH   4u
#define HG_EG_QUEUE_DISCARD 5u
#define HG_EG_SCRUBBED      6u
#define HG_EG_OVERSIZE_DROP 7u

#endif
