/* Tornio-CE register map */
#ifndef TCE_REGS_H
#define TCE_REGS_H

#include <stdint.h>

#define TCE_ID_VALUE 0x54434501u

/* Register offsets on the AXI4-Lite port */
#define TCE_REG_ID             0x000u
#define TCE_REG_CTRL           0x004u
#define TCE_REG_STATUS         0x008u
#define TCE_REG_IRQ_ENABLE     0x00Cu
#define TCE_REG_IRQ_STATUS     0x010u
#define TCE_REG_DOORBELL_LO    0x014u
#define TCE_REG_DOORBELL_HI    0x018u
#define TCE_REG_QUEUE_STATUS   0x01Cu
#define TCE_REG_ABORT          0x020u
#define TCE_REG_SLOT_TIMER     0x024u
#define TCE_REG_SYMBOL_PERIOD  0x028u
#define TCE_REG_LATE_MARGIN    0x02Cu
#define TCE_REG_DEADLINE       0x030u
#define TCE_REG_RETRY_LIMIT    0x034u
#define TCE_REG_JOB_STATUS     0x038u
#define TCE_REG_REJECT         0x03Cu
#define TCE_REG_REC_BASE_LO    0x040u
#define TCE_REG_REC_BASE_HI    0x044u
#define TCE_REG_REC_SIZE       0x048u
#define TCE_REG_REC_WR_PTR     0x04Cu
#define TCE_REG_REC_RD_PTR     0x050u
#define TCE_REG_CNT_ECC_CORR   0x060u
#define TCE_REG_CNT_ECC_UNCORR 0x064u
#define TCE_REG_CNT_SATURATE   0x068u
#define TCE_REG_CNT_DROPPED    0x06Cu
#define TCE_REG_CNT_IDLE       0x070u
#define TCE_REG_CNT_REC_LOST   0x074u
#define TCE_REG_CNT_JOBS_DONE  0x078u
#define TCE_REG_CNT_JOBS_REJ   0x07Cu
#define TCE_REG_CNT_DMA_ERR    0x080u
#define TCE_REG_CNT_MIRROR_MISS 0x084u
#define TCE_REG_ECC_INJECT     0x090u
#define TCE_REG_FSMOOTH_WINDOW 0x0A0u
#define TCE_REG_EST_RULE         0x0B0u
#define TCE_REG_BANK_ADDR_LO     0x0C0u
#define TCE_REG_BANK_ADDR_HI     0x0C4u
#define TCE_REG_BANK_CTRL        0x0C8u
#define TCE_REG_BANK_STATUS      0x0CCu
#define TCE_REG_REPORT_CTRL    0x0D0u
#define TCE_REG_CNT_REPORTS    0x0D4u
#define TCE_REG_CNT_REPORT_DROP 0x0D8u
#define TCE_REG_EST_LMMSE_GAIN(j) (0x0E0u + 4u * (j))
#define TCE_REG_EST_BIAS(i)       (0x400u + 4u * (i))

/* Reset values */
#define TCE_SLOT_TIMER_RESET    0xFFu
#define TCE_SYMBOL_PERIOD_RESET 13166u
#define TCE_LATE_MARGIN_RESET   2048u
#define TCE_DEADLINE_RESET      53000u
#define TCE_RETRY_LIMIT_RESET   2u
#define TCE_FSMOOTH_WINDOW_RESET 512u
#define TCE_EST_RULE_RESET       2u

/* CTRL */
#define TCE_CTRL_ENABLE     (1u << 0)
#define TCE_CTRL_SOFT_RESET (1u << 1)

/* STATUS */
#define TCE_STATUS_CTX_VALID(c)  (1u << (c))
#define TCE_STATUS_CTX_LOADED(c) (1u << (2 + (c)))
#define TCE_STATUS_SOFT_RESET    (1u << 4)
#define TCE_STATUS_DMA_IDLE      (1u << 5)
#define TCE_STATUS_QUEUE_SHIFT   8
#define TCE_STATUS_QUEUE_MASK    (0x7u << TCE_STATUS_QUEUE_SHIFT)

/* IRQ_ENABLE and IRQ_STATUS */
#define TCE_IRQ_RECORD     (1u << 0)
#define TCE_IRQ_REC_FULL   (1u << 1)
#define TCE_IRQ_REC_LOST   (1u << 2)
#define TCE_IRQ_JOB_DONE   (1u << 3)
#define TCE_IRQ_JOB_REJECT (1u << 4)
#define TCE_IRQ_QUEUE_OVF  (1u << 5)
#define TCE_IRQ_SOFT_RESET (1u << 6)
#define TCE_IRQ_DMA_ERROR  (1u << 7)

/* DOORBELL_LO and DOORBELL_HI; writing HI pushes the address */
#define TCE_DOORBELL_LO_MASK 0xFFFFFFF0u
#define TCE_DOORBELL_HI_MASK 0x000000FFu

/* QUEUE_STATUS */
#define TCE_QUEUE_COUNT_MASK 0x7u
#define TCE_QUEUE_FULL       (1u << 8)
#define TCE_QUEUE_OVERFLOW   (1u << 16)
#define TCE_QUEUE_DEPTH      4u

/* ABORT */
#define TCE_ABORT_SLOT_SHIFT  0
#define TCE_ABORT_SLOT_MASK   0xFFu
#define TCE_ABORT_WHOLE_SLOT  (1u << 8)
#define TCE_ABORT_USERS_SHIFT 16
#define TCE_ABORT_USERS_MASK  0xFFFF0000u

/* SLOT_TIMER and RETRY_LIMIT */
#define TCE_SLOT_TIMER_MASK  0xFFu
#define TCE_RETRY_LIMIT_MASK 0xFu

/* JOB_STATUS */
#define TCE_JOB_STATUS_SLOT_MASK      0xFFu
#define TCE_JOB_STATUS_ACCEPTED       (1u << 8)
#define TCE_JOB_STATUS_REJECTED       (1u << 9)
#define TCE_JOB_STATUS_CTX            (1u << 12)
#define TCE_JOB_STATUS_REJ_USERS_SHIFT 16
#define TCE_JOB_STATUS_REJ_USERS_MASK 0xFFFF0000u

/* REJECT, reason of the last whole-job rejection */
#define TCE_REJECT_MASK      0xFu
#define TCE_REJECT_NONE      0u
#define TCE_REJECT_USERS     1u
#define TCE_REJECT_CARRIER   2u
#define TCE_REJECT_PILOTS    3u
#define TCE_REJECT_SLOT      4u
#define TCE_REJECT_DESC_READ 5u
#define TCE_REJECT_RING      6u

/* REC_BASE, REC_SIZE and the record pointers */
#define TCE_REC_BASE_LO_MASK 0xFFFFFFF0u
#define TCE_REC_BASE_HI_MASK 0x000000FFu
#define TCE_REC_PTR_MASK     0xFFFFu
#define TCE_REC_BYTES        16u

/* ECC_INJECT */
#define TCE_ECC_INJECT_MODE_MASK  0x3u
#define TCE_ECC_INJECT_ONE_BIT    1u
#define TCE_ECC_INJECT_TWO_BITS   2u
#define TCE_ECC_INJECT_ARM        (1u << 2)
#define TCE_ECC_INJECT_COPY_SHIFT 4
#define TCE_ECC_INJECT_COPY_MASK  0x30u
#define TCE_ECC_INJECT_MAIN       (0u << 4)
#define TCE_ECC_INJECT_MIRROR     (1u << 4)
#define TCE_ECC_INJECT_BOTH       (2u << 4)
#define TCE_ECC_INJECT_SC_SHIFT   16
#define TCE_ECC_INJECT_SC_MASK    0x0FFF0000u

/* EST_RULE default estimator of an unmeasured adaptive user */
#define TCE_EST_RULE_DEFAULT_MASK 0x7u

/* EST_BIAS index and bytes, a bias of -a/4 dB */
#define TCE_EST_BIAS_INDEX(dc, pc, zc, sc) (32u * (dc) + 16u * (pc) + 4u * (zc) + (sc))
#define TCE_EST_BIAS_SHIFT(est)            (8u * ((est) - 1u))
#define TCE_EST_BIAS_WORDS                 96u

/* EST_LMMSE_GAIN byte 3 b + dc, a gain of -g/4 dB */
#define TCE_EST_GAIN_BYTE(bank, dc) (3u * (bank) + (dc))
#define TCE_EST_GAIN_WORDS          6u

/* Estimator codes, as in the descriptor and EST_RULE */
#define TCE_EST_ADAPTIVE  0u
#define TCE_EST_LINEAR    1u
#define TCE_EST_AVERAGING 2u
#define TCE_EST_DFT       3u
#define TCE_EST_LMMSE     4u

/* LMMSE bank image and BANK_* registers */
#define TCE_BANK_ADDR_LO_MASK  0xFFFFFFF0u
#define TCE_BANK_ADDR_HI_MASK  0x000000FFu
#define TCE_BANK_CTRL_LOAD     (1u << 0)
#define TCE_BANK_STATUS_BUSY    (1u << 0)
#define TCE_BANK_STATUS_LOADED  (1u << 1)
#define TCE_BANK_STATUS_FAILED  (1u << 2)
#define TCE_BANK_STATUS_IGNORED (1u << 3)
#define TCE_BANK_COUNT         8u
#define TCE_BANK_ROWS          24u
#define TCE_BANK_ROW_BYTES     48u
#define TCE_BANK_IMAGE_BEATS   1728u
#define TCE_BANK_IMAGE_BYTES   (TCE_BANK_IMAGE_BEATS * 16u)
#define TCE_BANK_COEF_FRAC     14
/* Byte offset of row k of the matrix for comb factor 2 << m in bank b */
#define TCE_BANK_ROW_OFFSET(b, m, k) \
  (TCE_BANK_ROW_BYTES * (72u * (b) + 24u * (m) + (k)))

/* REPORT_CTRL */
#define TCE_REPORT_CTRL_ENABLE (1u << 0)

/* Sounding report: 22 + n x prb_count beats of 16 bytes at the user's report address */
#define TCE_REPORT_HEADER_BEATS 22u
#define TCE_REPORT_BYTES(n, prb_count) ((TCE_REPORT_HEADER_BEATS + (n) * (prb_count)) * 16u)
#define TCE_REPORT_MEAS_BEAT(j, q)     (2u + 4u * (j) + (q))
#define TCE_REPORT_DOPPLER_BEAT(j)     (18u + (j))
#define TCE_REPORT_SINR_BEAT(j, prb_count, k) (22u + (j) * (prb_count) + (k))

/* Record codes: fault records below 0x40, count records from 0x40 */
#define TCE_REC_NONE           0x00u
#define TCE_REC_NO_JOB         0x01u
#define TCE_REC_JOB_INVALID    0x02u
#define TCE_REC_USER_INVALID   0x03u
#define TCE_REC_SYM_MISSING    0x04u
#define TCE_REC_SYM_SHORT      0x05u
#define TCE_REC_SYM_LONG       0x06u
#define TCE_REC_SYM_DUP        0x07u
#define TCE_REC_SYM_LATE       0x08u
#define TCE_REC_PILOT_LATE     0x09u
#define TCE_REC_PILOT_LOST     0x0Au
#define TCE_REC_DESC_ERROR     0x0Bu
#define TCE_REC_PILOT_ERROR    0x0Cu
#define TCE_REC_BANK_ERROR     0x0Du
#define TCE_REC_REPORT_ERROR   0x0Eu
#define TCE_REC_ECC_PILOT      0x0Fu
#define TCE_REC_ECC_DATA       0x10u
#define TCE_REC_DEADLINE       0x11u
#define TCE_REC_RING_FULL      0x12u
#define TCE_REC_SW_ABORT_USER  0x13u
#define TCE_REC_SW_ABORT_SLOT  0x14u
#define TCE_REC_FALLBACK       0x15u
#define TCE_REC_SHARED_FLAGGED 0x16u
#define TCE_REC_JOB_LATE       0x17u
#define TCE_REC_COUNT_NO_JOB   0x40u
#define TCE_REC_COUNT_SYMBOL   0x41u
#define TCE_REC_COUNT_ABORTED  0x42u
#define TCE_REC_COUNT_FLUSHED  0x43u

/* User rejection reasons, as held in the job context */
#define TCE_REJ_NONE         0u
#define TCE_REJ_PRB_RANGE    1u
#define TCE_REJ_ZERO_PRB     2u
#define TCE_REJ_LAYERS       3u
#define TCE_REJ_PORT_COLLIDE 4u
#define TCE_REJ_NOT_ORTHO    5u
#define TCE_REJ_SYM_RANGE    6u
#define TCE_REJ_NO_PILOT     7u
#define TCE_REJ_UNSUPPORTED  8u
#define TCE_REJ_PILOT_COUNT  9u

/* Error record, 16 bytes, as four little-endian words */
typedef struct {
  uint32_t info;    /* code 7:0, slot 15:8, user 19:16, symbol 23:20, flags 27:24 */
  uint32_t count;
  uint32_t cycle;
  uint32_t seq_num;
} tce_record_t;

#define TCE_RECORD_CODE(r)      ((r)->info & 0xFFu)
#define TCE_RECORD_SLOT(r)      (((r)->info >> 8) & 0xFFu)
#define TCE_RECORD_USER(r)      (((r)->info >> 16) & 0xFu)
#define TCE_RECORD_SYMBOL(r)    (((r)->info >> 20) & 0xFu)
#define TCE_RECORD_ALL_USERS(r) (((r)->info >> 27) & 0x1u)

/* Job descriptor: 34 beats of 16 bytes, 16-byte aligned */
#define TCE_DESC_BEATS     34u
#define TCE_DESC_BYTES     (TCE_DESC_BEATS * 16u)
#define TCE_DESC_MAX_USERS 16u

/* Descriptor beat 0, as two 64-bit little-endian words; fields in word 0 */
#define TCE_DESC_SLOT_SHIFT        0
#define TCE_DESC_SLOT_MASK         0xFFull
#define TCE_DESC_NUM_USERS_SHIFT   8
#define TCE_DESC_NUM_USERS_MASK    0x1Full
#define TCE_DESC_CARRIER_PRB_SHIFT 16
#define TCE_DESC_CARRIER_PRB_MASK  0x1FFull
#define TCE_DESC_CAUSAL_SHIFT      32
#define TCE_DESC_CAUSAL_MASK       0x1ull
#define TCE_DESC_PILOT_MASK_SHIFT  48
#define TCE_DESC_PILOT_MASK_MASK   0x3FFFull

/* Descriptor beat 1, word 0 */
#define TCE_DESC_JOB_ID_SHIFT   0
#define TCE_DESC_JOB_ID_MASK    0xFFFFFFFFull
#define TCE_DESC_DEADLINE_SHIFT 32
#define TCE_DESC_DEADLINE_MASK  0xFFFFFFFFull

/* User entry u: first beat at 2u + 2, fields in word 0 unless noted */
#define TCE_USER_PRB_START_SHIFT   0
#define TCE_USER_PRB_START_MASK    0x1FFull
#define TCE_USER_PRB_COUNT_SHIFT   16
#define TCE_USER_PRB_COUNT_MASK    0x1FFull
#define TCE_USER_SYM_FIRST_SHIFT   32
#define TCE_USER_SYM_FIRST_MASK    0xFull
#define TCE_USER_SYM_LAST_SHIFT    36
#define TCE_USER_SYM_LAST_MASK     0xFull
#define TCE_USER_LAYERS_SHIFT      40
#define TCE_USER_LAYERS_MASK       0x7ull
#define TCE_USER_COMB_SHIFT        44
#define TCE_USER_COMB_MASK         0x3ull
#define TCE_USER_COMB_OFFSET_SHIFT 48
#define TCE_USER_COMB_OFFSET_MASK  0x7ull
#define TCE_USER_RX_MODE_SHIFT     52
#define TCE_USER_RX_MODE_MASK      0x3ull
#define TCE_USER_EST_POLICY_SHIFT  56
#define TCE_USER_EST_POLICY_MASK   0x7ull
#define TCE_USER_COVER_SHIFT(p)    (60 + (p))
#define TCE_USER_COVER_MASK        0x1ull
/* Cyclic shifts are in word 1 of the first beat */
#define TCE_USER_CSHIFT_SHIFT(p)   (4 * (p))
#define TCE_USER_CSHIFT_MASK       0xFull

/* User entry u, second beat at 2u + 3: word 0 pilot address, word 1 report address */
#define TCE_USER_ADDR_MASK 0xFFFFFFFFFFull

#define TCE_COMB_2 0u
#define TCE_COMB_4 1u
#define TCE_COMB_8 2u

#define TCE_RX_MRC      0u
#define TCE_RX_MMSE     1u
#define TCE_RX_MMSE_IRC 2u

#define TCE_EST_ADAPTIVE  0u
#define TCE_EST_LINEAR    1u
#define TCE_EST_AVERAGING 2u
#define TCE_EST_DFT       3u
#define TCE_EST_LMMSE     4u

/* Pilot sequences: one block per pilot symbol of the user, 16-byte padded,
   four cplx16 values a beat, I in the low half */
#define TCE_PILOT_VALUES_PER_BEAT 4u

#endif
