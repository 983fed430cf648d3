/* Emplectite-EGR register map, descriptor and completion layouts. */
#ifndef EMP_REGS_H
#define EMP_REGS_H

#include <stdint.h>

#define EMP_NUM_QUEUES          16u
#define EMP_NUM_DOMAINS         8u
#define EMP_SLOTS_PER_DOMAIN    4u
#define EMP_WINDOWS_PER_DOMAIN  2u

/* Global block */
#define EMP_REG_ID              0x0000u
#define EMP_REG_IRQ_PENDING     0x0008u
#define EMP_REG_LOG_STATUS      0x0020u
#define EMP_REG_LOG_INFO        0x0024u
#define EMP_REG_LOG_COOKIE_LO   0x0028u
#define EMP_REG_LOG_COOKIE_HI   0x002Cu
#define EMP_REG_LOG_DETAIL_LO   0x0030u
#define EMP_REG_LOG_DETAIL_HI   0x0034u
#define EMP_REG_LOG_CTRL        0x0038u
#define EMP_REG_CACHE_INVAL     0x0040u
#define EMP_ID_VALUE            0x454D0100u
#define EMP_LOG_DEPTH           16u

#define EMP_LOG_STATUS_COUNT(v)     ((v) & 0x1Fu)
#define EMP_LOG_STATUS_OVERFLOW(v)  (((v) >> 16) & 0xFFFFu)
#define EMP_LOG_INFO_CODE(v)        ((v) & 0xFFu)
#define EMP_LOG_INFO_QUEUE(v)       (((v) >> 8) & 0xFu)
#define EMP_LOG_CTRL_POP            (1u << 0)
#define EMP_LOG_CTRL_CLEAR          (1u << 1)

/* CACHE_INVAL bit of slot s in domain d */
#define EMP_CACHE_INVAL_SLOT(d, s)  (1u << ((d) * 4u + (s)))

/* Domain block */
#define EMP_DOMAIN(d)               (0x1000u + (d) * 0x100u)
#define EMP_DREG_WEIGHT(d)          (EMP_DOMAIN(d) + 0x00u)
#define EMP_DREG_TAG_RSV(d)         (EMP_DOMAIN(d) + 0x04u)
#define EMP_DREG_TAG_MAX(d)         (EMP_DOMAIN(d) + 0x08u)
#define EMP_DREG_LINE_RSV(d)        (EMP_DOMAIN(d) + 0x0Cu)
#define EMP_DREG_LINE_MAX(d)        (EMP_DOMAIN(d) + 0x10u)
#define EMP_DREG_WAY_MASK(d)        (EMP_DOMAIN(d) + 0x14u)
#define EMP_DREG_ENT_RSV(d)         (EMP_DOMAIN(d) + 0x18u)
#define EMP_DREG_ENT_MAX(d)         (EMP_DOMAIN(d) + 0x1Cu)

/* Domain registers that do not reset to zero */
#define EMP_WEIGHT_RESET            1u
#define EMP_TAG_MAX_RESET           256u
#define EMP_LINE_MAX_RESET          512u
#define EMP_WAY_MASK_RESET          0xFu
#define EMP_ENT_MAX_RESET           128u

/*
 * Quotas. Each maximum is 33 to the total, and the reservations of all
 * domains together may use at most the total minus 33, so one largest
 * request always fits in the shared pool. Set the maximum before raising
 * the reservation.
 */
#define EMP_NUM_TAGS                256u
#define EMP_NUM_LINES               512u
#define EMP_QUOTA_MIN               33u
#define EMP_TAG_RSV_SUM_MAX         (EMP_NUM_TAGS - EMP_QUOTA_MIN)
#define EMP_LINE_RSV_SUM_MAX        (EMP_NUM_LINES - EMP_QUOTA_MIN)

/*
 * Update table entries follow the same rules with a largest request of one
 * entry: ENT_MAX is 1 to 128 and the ENT_RSV of all domains sum to at most 127.
 */
#define EMP_NUM_ENTS                128u
#define EMP_ENT_MAX_MIN             1u
#define EMP_ENT_RSV_SUM_MAX         (EMP_NUM_ENTS - 1u)

#define EMP_WREG_BASE_LO(d, w)      (EMP_DOMAIN(d) + 0x20u + (w) * 0x10u + 0x0u)
#define EMP_WREG_BASE_HI(d, w)      (EMP_DOMAIN(d) + 0x20u + (w) * 0x10u + 0x4u)
#define EMP_WREG_SIZE_LO(d, w)      (EMP_DOMAIN(d) + 0x20u + (w) * 0x10u + 0x8u)
#define EMP_WREG_SIZE_HI(d, w)      (EMP_DOMAIN(d) + 0x20u + (w) * 0x10u + 0xCu)
#define EMP_SREG_BASE_LO(d, s)      (EMP_DOMAIN(d) + 0x40u + (s) * 0x20u + 0x00u)
#define EMP_SREG_BASE_HI(d, s)      (EMP_DOMAIN(d) + 0x40u + (s) * 0x20u + 0x04u)
#define EMP_SREG_ROWS(d, s)         (EMP_DOMAIN(d) + 0x40u + (s) * 0x20u + 0x08u)
#define EMP_SREG_STRIDE(d, s)       (EMP_DOMAIN(d) + 0x40u + (s) * 0x20u + 0x0Cu)
#define EMP_SREG_CFG(d, s)          (EMP_DOMAIN(d) + 0x40u + (s) * 0x20u + 0x10u)

/*
 * A write that would leave a VALID slot breaking these rules is refused: DIM
 * a multiple of 8 from EMP_DIM_MIN to EMP_DIM_MAX, rows and stride non-zero,
 * and the extent, base + (rows - 1) * stride + row bytes (plus the 4-byte
 * state word with STATE), ending at or below EMP_ADDR_TOP. An UPDATE slot
 * must also be neither CACHEABLE nor INT8, with a stride of at least the row
 * bytes plus the state word. The check covers SLOT_CFG with VALID set and
 * base, rows and stride writes to a VALID slot. To change a valid slot,
 * write SLOT_CFG with VALID clear, then base, rows and stride, then
 * SLOT_CFG with VALID set.
 */
#define EMP_ADDR_TOP                (1ull << 48)
#define EMP_DIM_MIN                 8u
#define EMP_DIM_MAX                 512u
#define EMP_SLOT_CFG_DIM(n)         ((uint32_t)(n) & 0x3FFu)
#define EMP_SLOT_CFG_FMT(f)         (((uint32_t)(f) & 0x3u) << 16)
#define EMP_SLOT_CFG_CACHEABLE      (1u << 24)
#define EMP_SLOT_CFG_UPDATE         (1u << 25)
#define EMP_SLOT_CFG_STATE          (1u << 26)
#define EMP_STATE_BYTES             4u
#define EMP_SLOT_CFG_VALID          (1u << 31)

/* Queue block */
#define EMP_QUEUE(q)                (0x2000u + (q) * 0x40u)
#define EMP_QREG_RING_LO(q)         (EMP_QUEUE(q) + 0x00u)
#define EMP_QREG_RING_HI(q)         (EMP_QUEUE(q) + 0x04u)
#define EMP_QREG_CPL_LO(q)          (EMP_QUEUE(q) + 0x08u)
#define EMP_QREG_CPL_HI(q)          (EMP_QUEUE(q) + 0x0Cu)
#define EMP_QREG_CFG(q)             (EMP_QUEUE(q) + 0x10u)
#define EMP_QREG_CTRL(q)            (EMP_QUEUE(q) + 0x14u)
#define EMP_QREG_STATUS(q)          (EMP_QUEUE(q) + 0x18u)
#define EMP_QREG_HEAD(q)            (EMP_QUEUE(q) + 0x1Cu)
#define EMP_QREG_TAIL(q)            (EMP_QUEUE(q) + 0x20u)
#define EMP_QREG_CPL_COUNT(q)       (EMP_QUEUE(q) + 0x24u)
#define EMP_QREG_IRQ_STATUS(q)      (EMP_QUEUE(q) + 0x28u)
#define EMP_QREG_IRQ_ENABLE(q)      (EMP_QUEUE(q) + 0x2Cu)

#define EMP_RING_LOG2_MIN           1u
#define EMP_RING_LOG2_MAX           12u
#define EMP_QCFG_LOG2_SIZE(n)       ((uint32_t)(n) & 0xFu)
#define EMP_QCFG_DOMAIN(d)          (((uint32_t)(d) & 0x7u) << 8)
#define EMP_QCFG_OOB_FAULT          (1u << 16)
#define EMP_QCTRL_ENABLE            (1u << 0)
#define EMP_QCTRL_ABORT             (1u << 1)
#define EMP_QSTATUS_BUSY            (1u << 0)
#define EMP_QSTATUS_ABORTING        (1u << 1)
#define EMP_QIRQ_CPL                (1u << 0)
#define EMP_QIRQ_ERR                (1u << 1)
#define EMP_QIRQ_ABORT_DONE         (1u << 2)

/* Table formats, pooling modes */
enum emp_format { EMP_FMT_FP32 = 0, EMP_FMT_FP16 = 1, EMP_FMT_BF16 = 2, EMP_FMT_INT8 = 3 };
enum emp_mode { EMP_MODE_SUM = 0, EMP_MODE_WSUM = 1, EMP_MODE_MEAN = 2, EMP_MODE_MAX = 3 };

/* Completion and log codes */
enum emp_code {
    EMP_CODE_OK = 0x00,
    EMP_CODE_DESC_READ = 0x01,
    EMP_CODE_BAD_SLOT = 0x02,
    EMP_CODE_BAD_FIELD = 0x03,
    EMP_CODE_BAD_ALIGN = 0x04,
    EMP_CODE_BAD_RANGE = 0x05,
    EMP_CODE_BAD_COUNT = 0x06,
    EMP_CODE_INDEX_OOB = 0x10,
    EMP_CODE_BAD_OFFSETS = 0x11,
    EMP_CODE_ARRAY_READ = 0x12,
    EMP_CODE_ROW_READ = 0x13,
    EMP_CODE_WRITE_ERR = 0x14,
    EMP_CODE_ABORTED = 0x20
};

/* Job descriptor, 64 bytes, little-endian */
#define EMP_DESC_CTRL_SLOT(s)       ((uint32_t)(s) & 0x3u)
#define EMP_DESC_CTRL_MODE(m)       (((uint32_t)(m) & 0x3u) << 4)
#define EMP_DESC_CTRL_IDX64         (1u << 8)
#define EMP_DESC_CTRL_OFF64         (1u << 9)
#define EMP_DESC_CTRL_OUT_BF16      (1u << 12)
#define EMP_DESC_CTRL_UPDATE        (1u << 16)
#define EMP_DESC_CTRL_ADAGRAD       (1u << 17)

/*
 * In an update job out_addr is GRAD_ADDR, and lr and eps are FP32 values.
 * A gather leaves lr and eps zero.
 */
struct emp_desc {
    uint32_t ctrl;
    uint32_t num_bags;
    uint32_t num_indices;
    float lr;
    uint64_t index_addr;
    uint64_t offset_addr;
    uint64_t weight_addr;
    uint64_t out_addr;
    uint64_t cookie;
    float eps;
    uint32_t reserved;
};

/* Completion record, 16 bytes, little-endian */
#define EMP_CPL_STATUS_CODE(v)      ((v) & 0xFFu)
#define EMP_CPL_STATUS_WERR         (1u << 8)
#define EMP_CPL_STATUS_PHASE        (1u << 31)

/* bag holds ENTRY in the completion of an update job */
struct emp_cpl {
    uint64_t cookie;
    uint32_t status;
    uint32_t bag;
};

#endif
