// Emplectite-EGR transaction-level reference model, called over DPI-C.
// The model keeps its own register file and a sparse copy of memory. A TAIL
// write to an enabled queue runs every newly posted descriptor at once, in
// ring order, and leaves outputs, completion records, counters, interrupt
// status and log entries as the block must leave them once it is idle.
//
// Floating point uses C float, one operation per call so that the compiler
// can never fuse or reorder them. Build with -ffp-contract=off and without
// -ffast-math so every operation is binary32 round to nearest even.

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <math.h>

#ifdef __cplusplus
extern "C" {
#endif
void emp_model_reset(void);
void emp_model_mem_write(unsigned long long addr, unsigned long long data);
unsigned long long emp_model_mem_read(unsigned long long addr);
void emp_model_set_read_error(unsigned long long base, unsigned long long size, unsigned int resp);
void emp_model_set_write_error(unsigned long long base, unsigned long long size, unsigned int resp);
void emp_model_set_read_error_domain(unsigned long long base, unsigned long long size, unsigned int resp,
                                     int domain);
void emp_model_set_abort_entry(int queue, long long entry);
int emp_model_apb_write(unsigned int addr, unsigned int data, unsigned int strb, unsigned int prot);
unsigned int emp_model_apb_read(unsigned int addr);
int emp_model_log_count(void);
int emp_model_history_count(void);
void emp_model_history_get(int idx, unsigned int *info, unsigned long long *cookie, unsigned long long *detail);
void emp_model_log_get(int idx, unsigned int *info, unsigned long long *cookie,
                       unsigned long long *detail);
int emp_model_job(unsigned int q, unsigned int n, unsigned long long *cpl_addr,
                  unsigned long long *out_addr, unsigned int *bag_bytes,
                  unsigned int *num_bags, unsigned int *code, unsigned int *bag);
#ifdef __cplusplus
}
#endif

#define NOINLINE __attribute__((noinline))

// Counts and widths
#define NUM_QUEUES          16
#define NUM_DOMAINS         8
#define SLOTS_PER_DOMAIN    4
#define WINDOWS_PER_DOMAIN  2
#define NUM_TAGS            256
#define ROB_LINES           512
#define MIN_QUOTA           33
#define RSV_TAG_LIMIT       (NUM_TAGS - MIN_QUOTA)
#define RSV_LINE_LIMIT      (ROB_LINES - MIN_QUOTA)
#define NUM_ENTS            128
#define RSV_ENT_LIMIT       (NUM_ENTS - 1)
#define ADDR_W              48
#define ADDR_MASK           ((1ULL << ADDR_W) - 1)
#define LINE_BYTES          64ULL
#define DESC_BYTES          64ULL
#define CPL_BYTES           16ULL
#define OUT_ALIGN_BYTES     16ULL
#define MAX_DIM             512
#define MIN_DIM             8
#define MAX_COUNT           ((1U << 24) - 1)
#define MIN_RING_LOG2       1
#define MAX_RING_LOG2       12
#define LOG_DEPTH           16
#define PARTIALS            4
#define FP32_QNAN           0x7FC00000U
#define BF16_QNAN           0x7FC0U
#define FP16_QNAN           0x7E00U
#define FP32_ONE            0x3F800000U
#define UPD_LANES           16
#define STATE_BYTES         4

// Formats and modes
#define FMT_FP32  0
#define FMT_FP16  1
#define FMT_BF16  2
#define FMT_INT8  3
#define MODE_SUM  0
#define MODE_WSUM 1
#define MODE_MEAN 2
#define MODE_MAX  3

// Codes
#define CODE_OK          0x00
#define CODE_DESC_READ   0x01
#define CODE_BAD_SLOT    0x02
#define CODE_BAD_FIELD   0x03
#define CODE_BAD_ALIGN   0x04
#define CODE_BAD_RANGE   0x05
#define CODE_BAD_COUNT   0x06
#define CODE_INDEX_OOB   0x10
#define CODE_BAD_OFFSETS 0x11
#define CODE_ARRAY_READ  0x12
#define CODE_ROW_READ    0x13
#define CODE_WRITE_ERR   0x14
#define CODE_ABORTED     0x20

// Register map
#define REG_ID            0x0000
#define REG_IRQ_PENDING   0x0008
#define REG_LOG_STATUS    0x0020
#define REG_LOG_INFO      0x0024
#define REG_LOG_COOKIE_LO 0x0028
#define REG_LOG_COOKIE_HI 0x002C
#define REG_LOG_DETAIL_LO 0x0030
#define REG_LOG_DETAIL_HI 0x0034
#define REG_LOG_CTRL      0x0038
#define REG_CACHE_INVAL   0x0040
#define ID_VALUE          0x454D0100U
#define DOMAIN_BASE       0x1000
#define DOMAIN_STRIDE     0x0100
#define DREG_WEIGHT       0x00
#define DREG_TAG_RSV      0x04
#define DREG_TAG_MAX      0x08
#define DREG_LINE_RSV     0x0C
#define DREG_LINE_MAX     0x10
#define DREG_WAY_MASK     0x14
#define DREG_ENT_RSV      0x18
#define DREG_ENT_MAX      0x1C
#define DREG_WIN_BASE     0x20
#define DREG_WIN_STRIDE   0x10
#define DREG_SLOT_BASE    0x40
#define DREG_SLOT_STRIDE  0x20
#define QUEUE_BASE        0x2000
#define QUEUE_STRIDE      0x0040
#define QREG_RING_LO      0x00
#define QREG_RING_HI      0x04
#define QREG_CPL_LO       0x08
#define QREG_CPL_HI       0x0C
#define QREG_CFG          0x10
#define QREG_CTRL         0x14
#define QREG_STATUS       0x18
#define QREG_HEAD         0x1C
#define QREG_TAIL         0x20
#define QREG_CPL_COUNT    0x24
#define QREG_IRQ_STATUS   0x28
#define QREG_IRQ_ENABLE   0x2C

// Fields
#define SLOT_CFG_DIM_MASK   0x3FFU
#define SLOT_CFG_FMT_LSB    16
#define SLOT_CFG_MASK       0x870303FFU
#define SLOT_CFG_CACHEABLE  0x01000000U
#define SLOT_CFG_UPDATE     0x02000000U
#define SLOT_CFG_STATE      0x04000000U
#define SLOT_CFG_VALID      0x80000000U
#define SLOT_STRIDE_MASK    0xFFFFFU
#define QCFG_LOG2_MASK      0xFU
#define QCFG_DOMAIN_LSB     8
#define QCFG_OOB_FAULT      0x10000U
#define QCFG_MASK           0x1070FU
#define QCTRL_ENABLE        0x1U
#define QCTRL_ABORT         0x2U
#define QIRQ_CPL            0x1U
#define QIRQ_ERR            0x2U
#define QIRQ_ABORT          0x4U
#define QIRQ_MASK           0x7U
#define LOG_CTRL_POP        0x1U
#define LOG_CTRL_CLEAR      0x2U
#define LOG_OVERFLOW_MAX    0xFFFFU
#define HI_MASK             0xFFFFU
#define BASE_LOW_BITS       0x3FU

// Descriptor layout
#define DESC_CTRL_RSVD_MASK 0xFFFCECCCU
#define DESC_CTRL_UPDATE    0x00010000U
#define DESC_CTRL_ADAGRAD   0x00020000U
#define STATUS_WERR         0x100U
#define DESC_ADDR_HI_MASK   0xFFFF000000000000ULL

// ---------------------------------------------------------------------------
// State

typedef struct {
    uint32_t weight;
    uint32_t tag_rsv;
    uint32_t tag_max;
    uint32_t line_rsv;
    uint32_t line_max;
    uint32_t way_mask;
    uint32_t ent_rsv;
    uint32_t ent_max;
    uint64_t win_base[WINDOWS_PER_DOMAIN];
    uint64_t win_size[WINDOWS_PER_DOMAIN];
    uint64_t slot_base[SLOTS_PER_DOMAIN];
    uint32_t slot_rows[SLOTS_PER_DOMAIN];
    uint32_t slot_stride[SLOTS_PER_DOMAIN];
    uint32_t slot_cfg[SLOTS_PER_DOMAIN];
} domain_state;

typedef struct {
    uint64_t cpl_addr;
    uint64_t out_addr;
    uint32_t bag_bytes;
    uint32_t num_bags;
    uint32_t code;
    uint32_t bag;
} job_record;

typedef struct {
    uint64_t ring;
    uint64_t cpl;
    uint32_t cfg;
    int enable;
    uint32_t head;
    uint32_t tail;
    uint32_t cpl_count;
    uint32_t irq_status;
    uint32_t irq_enable;
    int phase;
    job_record *jobs;
    size_t job_count;
    size_t job_capacity;
} queue_state;

typedef struct {
    uint32_t info;
    uint64_t cookie;
    uint64_t detail;
} log_entry;

#define ANY_DOMAIN (-1)

typedef struct {
    uint64_t base;
    uint64_t size;
    uint32_t resp;
    int domain;
} error_region;

typedef struct {
    error_region *items;
    size_t count;
    size_t capacity;
} region_list;

#define PAGE_SHIFT 12
#define PAGE_BYTES (1U << PAGE_SHIFT)

typedef struct {
    uint64_t key;
    uint8_t *data;
} page_slot;

static int model_ready;
static domain_state domains[NUM_DOMAINS];
static queue_state queues[NUM_QUEUES];
static log_entry log_entries[LOG_DEPTH];
static int log_count;
static uint32_t log_overflow;
static log_entry *history;
static size_t history_count;
static size_t history_capacity;
static region_list read_errors;
static region_list write_errors;
static int reading_domain;
static int64_t abort_entry[NUM_QUEUES];
static page_slot *pages;
static size_t page_capacity;
static size_t page_count;
static uint64_t last_page_key;
static uint8_t *last_page;

// ---------------------------------------------------------------------------
// Sparse memory

static size_t page_hash(uint64_t key)
{
    uint64_t h = key * 0x9E3779B97F4A7C15ULL;
    return (size_t)(h >> 20) & (page_capacity - 1);
}

static void pages_free(void)
{
    size_t i;
    for (i = 0; i < page_capacity; i++)
        free(pages[i].data);
    free(pages);
    pages = NULL;
    page_capacity = 0;
    page_count = 0;
    last_page = NULL;
}

static void pages_grow(void)
{
    page_slot *old = pages;
    size_t old_capacity = page_capacity;
    size_t i;

    page_capacity = old_capacity ? old_capacity * 2 : 1024;
    pages = (page_slot *)calloc(page_capacity, sizeof(page_slot));
    if (!pages) {
        fprintf(stderr, "emp_model: out of memory\n");
        abort();
    }
    for (i = 0; i < old_capacity; i++) {
        if (old[i].data) {
            size_t h = page_hash(old[i].key);
            while (pages[h].data)
                h = (h + 1) & (page_capacity - 1);
            pages[h] = old[i];
        }
    }
    free(old);
}

// Page holding addr, or NULL when it was never written and create is clear
static uint8_t *page_find(uint64_t addr, int create)
{
    uint64_t key = (addr & ADDR_MASK) >> PAGE_SHIFT;
    size_t h;

    if (last_page && last_page_key == key)
        return last_page;
    if (page_capacity == 0) {
        if (!create)
            return NULL;
        pages_grow();
    }
    h = page_hash(key);
    while (pages[h].data) {
        if (pages[h].key == key) {
            last_page_key = key;
            last_page = pages[h].data;
            return last_page;
        }
        h = (h + 1) & (page_capacity - 1);
    }
    if (!create)
        return NULL;
    if (2 * (page_count + 1) > page_capacity) {
        pages_grow();
        h = page_hash(key);
        while (pages[h].data)
            h = (h + 1) & (page_capacity - 1);
    }
    pages[h].key = key;
    pages[h].data = (uint8_t *)calloc(PAGE_BYTES, 1);
    if (!pages[h].data) {
        fprintf(stderr, "emp_model: out of memory\n");
        abort();
    }
    page_count++;
    return pages[h].data;
}

static uint8_t mem_byte(uint64_t addr)
{
    uint8_t *page = page_find(addr, 0);
    return page ? page[addr & (PAGE_BYTES - 1)] : 0;
}

static void mem_set_byte(uint64_t addr, uint8_t value)
{
    uint8_t *page;
    if (value == 0 && !page_find(addr, 0))
        return;
    page = page_find(addr, 1);
    page[addr & (PAGE_BYTES - 1)] = value;
}

// Little-endian value of n bytes
static uint64_t mem_load(uint64_t addr, int n)
{
    uint64_t value = 0;
    int i;
    for (i = n - 1; i >= 0; i--)
        value = (value << 8) | mem_byte((addr + (uint64_t)i) & ADDR_MASK);
    return value;
}

static void mem_store(uint64_t addr, uint64_t value, int n)
{
    int i;
    for (i = 0; i < n; i++) {
        mem_set_byte((addr + (uint64_t)i) & ADDR_MASK, (uint8_t)(value & 0xFF));
        value >>= 8;
    }
}

// ---------------------------------------------------------------------------
// Error regions

static void region_set(region_list *list, uint64_t base, uint64_t size, uint32_t resp, int domain)
{
    size_t i;

    // Removal takes out every region that meets the given range, or the
    // region with the same base when the range is empty.
    if (resp == 0) {
        size_t kept = 0;
        for (i = 0; i < list->count; i++) {
            error_region *r = &list->items[i];
            int meets = size ? (r->base < base + size && base < r->base + r->size)
                             : (r->base == base);
            if (!meets)
                list->items[kept++] = *r;
        }
        list->count = kept;
        return;
    }

    for (i = 0; i < list->count; i++) {
        if (list->items[i].base == base && list->items[i].size == size && list->items[i].domain == domain) {
            list->items[i].resp = resp;
            return;
        }
    }
    if (list->count == list->capacity) {
        list->capacity = list->capacity ? list->capacity * 2 : 16;
        list->items = (error_region *)realloc(list->items, list->capacity * sizeof(error_region));
        if (!list->items) {
            fprintf(stderr, "emp_model: out of memory\n");
            abort();
        }
    }
    list->items[list->count].base = base;
    list->items[list->count].size = size;
    list->items[list->count].resp = resp;
    list->items[list->count].domain = domain;
    list->count++;
}

// Response of the 64-byte line at line_addr to a read of reading_domain (any write), zero for OKAY
static uint32_t line_resp(const region_list *list, uint64_t line_addr)
{
    size_t i;
    for (i = 0; i < list->count; i++) {
        const error_region *r = &list->items[i];
        if (r->domain != ANY_DOMAIN && r->domain != reading_domain)
            continue;
        if (r->size && r->base < line_addr + LINE_BYTES && line_addr < r->base + r->size)
            return r->resp;
    }
    return 0;
}

static uint64_t line_of(uint64_t addr)
{
    return addr & ~(LINE_BYTES - 1);
}

static int read_fails(uint64_t addr)
{
    return line_resp(&read_errors, line_of(addr)) != 0;
}

// First failing line of [addr, addr + bytes), or -1 when every line is OKAY
static int64_t first_failing_line(const region_list *list, uint64_t addr, uint64_t bytes)
{
    uint64_t line;
    if (list->count == 0 || bytes == 0)
        return -1;
    for (line = line_of(addr); line < addr + bytes; line += LINE_BYTES)
        if (line_resp(list, line & ADDR_MASK))
            return (int64_t)(line & ADDR_MASK);
    return -1;
}

// ---------------------------------------------------------------------------
// Binary32 arithmetic

static float bits_to_float(uint32_t bits)
{
    float value;
    memcpy(&value, &bits, sizeof(value));
    return value;
}

static uint32_t float_to_bits(float value)
{
    uint32_t bits;
    memcpy(&bits, &value, sizeof(bits));
    return bits;
}

static int fp_is_nan(uint32_t a)
{
    return (a & 0x7F800000U) == 0x7F800000U && (a & 0x007FFFFFU) != 0;
}

static uint32_t fp_canonical(uint32_t a)
{
    return fp_is_nan(a) ? FP32_QNAN : a;
}

static NOINLINE uint32_t fp_add(uint32_t a, uint32_t b)
{
    volatile float result = bits_to_float(a) + bits_to_float(b);
    return fp_canonical(float_to_bits(result));
}

static NOINLINE uint32_t fp_mul(uint32_t a, uint32_t b)
{
    volatile float result = bits_to_float(a) * bits_to_float(b);
    return fp_canonical(float_to_bits(result));
}

static NOINLINE uint32_t fp_recip_count(uint32_t len)
{
    volatile float result = 1.0f / (float)len;
    return float_to_bits(result);
}

static NOINLINE uint32_t fp_sub(uint32_t a, uint32_t b)
{
    volatile float result = bits_to_float(a) - bits_to_float(b);
    return fp_canonical(float_to_bits(result));
}

static NOINLINE uint32_t fp_recip(uint32_t a)
{
    volatile float result = 1.0f / bits_to_float(a);
    return fp_canonical(float_to_bits(result));
}

static NOINLINE uint32_t fp_sqrt(uint32_t a)
{
    volatile float result = sqrtf(bits_to_float(a));
    return fp_canonical(float_to_bits(result));
}

// Strict ordering with -0 below +0, for non-NaN operands
static int fp_greater(uint32_t a, uint32_t b)
{
    float fa = bits_to_float(a);
    float fb = bits_to_float(b);
    if (fa > fb)
        return 1;
    if (fa == fb && fa == 0.0f)
        return (a >> 31) == 0 && (b >> 31) == 1;
    return 0;
}

static uint32_t widen_fp16(uint32_t h)
{
    uint32_t sign = (h >> 15) & 1;
    uint32_t exponent = (h >> 10) & 0x1F;
    uint32_t mantissa = h & 0x3FF;

    if (exponent == 0x1F)
        return mantissa ? FP32_QNAN : (sign << 31) | 0x7F800000U;
    if (exponent == 0) {
        int shift = 0;
        if (mantissa == 0)
            return sign << 31;
        // Subnormal half: normalize into a binary32 normal
        while (!(mantissa & 0x400)) {
            mantissa <<= 1;
            shift++;
        }
        mantissa &= 0x3FF;
        return (sign << 31) | ((uint32_t)(127 - 15 + 1 - shift) << 23) | (mantissa << 13);
    }
    return (sign << 31) | ((exponent - 15 + 127) << 23) | (mantissa << 13);
}

static uint32_t widen_bf16(uint32_t b)
{
    return fp_canonical(b << 16);
}

static uint32_t round_bf16(uint32_t a)
{
    if (fp_is_nan(a))
        return BF16_QNAN;
    return (a + 0x7FFFU + ((a >> 16) & 1)) >> 16;
}

// Nearest even, overflow to infinity, half subnormals kept
static uint32_t round_fp16(uint32_t a)
{
    uint32_t sign = (a >> 16) & 0x8000U;
    int exponent = (int)((a >> 23) & 0xFF) - 127;
    uint32_t mantissa = a & 0x7FFFFFU;
    uint32_t significand = mantissa | 0x800000U;
    uint32_t value;
    uint32_t rest;
    uint32_t half;
    int shift;

    if (fp_is_nan(a))
        return FP16_QNAN;
    if (exponent == 128)
        return sign | 0x7C00U;
    if (exponent > 15)
        return sign | 0x7C00U;
    if (exponent == -127)
        return sign;
    if (exponent >= -14) {
        value = ((uint32_t)(exponent + 15) << 10) | (mantissa >> 13);
        rest = mantissa & 0x1FFFU;
        if (rest > 0x1000U || (rest == 0x1000U && (value & 1)))
            value++;
        return sign | value;
    }

    // Counts of 2^-24, the half subnormal step
    shift = -(exponent + 1);
    if (shift > 25)
        return sign;
    value = significand >> shift;
    rest = significand & ((1U << shift) - 1);
    half = 1U << (shift - 1);
    if (rest > half || (rest == half && (value & 1)))
        value++;
    return sign | value;
}

// ---------------------------------------------------------------------------
// Error log and completions

static void log_push(int queue, uint32_t code, uint64_t cookie, uint64_t detail)
{
    // Every entry also goes to the history, which never overflows
    if (history_count == history_capacity) {
        history_capacity = history_capacity ? history_capacity * 2 : 256;
        history = (log_entry *)realloc(history, history_capacity * sizeof(log_entry));
        if (!history) {
            fprintf(stderr, "emp_model: out of memory\n");
            abort();
        }
    }
    history[history_count].info = (code & 0xFF) | ((uint32_t)queue << 8);
    history[history_count].cookie = cookie;
    history[history_count].detail = detail;
    history_count++;

    if (log_count == LOG_DEPTH) {
        if (log_overflow < LOG_OVERFLOW_MAX)
            log_overflow++;
        return;
    }
    log_entries[log_count].info = (code & 0xFF) | ((uint32_t)queue << 8);
    log_entries[log_count].cookie = cookie;
    log_entries[log_count].detail = detail;
    log_count++;
}

static void log_pop(void)
{
    if (log_count == 0)
        return;
    memmove(&log_entries[0], &log_entries[1], (size_t)(log_count - 1) * sizeof(log_entry));
    log_count--;
    memset(&log_entries[log_count], 0, sizeof(log_entry));
}

static void job_append(queue_state *q, const job_record *job)
{
    if (q->job_count == q->job_capacity) {
        q->job_capacity = q->job_capacity ? q->job_capacity * 2 : 64;
        q->jobs = (job_record *)realloc(q->jobs, q->job_capacity * sizeof(job_record));
        if (!q->jobs) {
            fprintf(stderr, "emp_model: out of memory\n");
            abort();
        }
    }
    q->jobs[q->job_count++] = *job;
}

// ---------------------------------------------------------------------------
// Register helpers

static uint32_t ring_log2(const queue_state *q)
{
    return q->cfg & QCFG_LOG2_MASK;
}

static uint32_t queue_domain(const queue_state *q)
{
    return (q->cfg >> QCFG_DOMAIN_LSB) & (NUM_DOMAINS - 1);
}

// The model finishes every job at once, so a queue is active only while enabled
static int queue_active(int q)
{
    return queues[q].enable;
}

static int domain_active(uint32_t d)
{
    int q;
    for (q = 0; q < NUM_QUEUES; q++)
        if (queue_active(q) && queue_domain(&queues[q]) == d)
            return 1;
    return 0;
}

static int in_one_window(const domain_state *dom, uint64_t addr, uint64_t bytes)
{
    int w;
    for (w = 0; w < WINDOWS_PER_DOMAIN; w++) {
        uint64_t base = dom->win_base[w];
        uint64_t size = dom->win_size[w];
        if (size && addr >= base && addr + bytes <= base + size)
            return 1;
    }
    return 0;
}

static uint32_t irq_lines(void)
{
    uint32_t lines = 0;
    int q;
    for (q = 0; q < NUM_QUEUES; q++)
        if (queues[q].irq_status & queues[q].irq_enable)
            lines |= 1U << q;
    return lines;
}

static uint32_t strobe_mask(uint32_t strb)
{
    uint32_t mask = 0;
    int i;
    for (i = 0; i < 4; i++)
        if (strb & (1U << i))
            mask |= 0xFFU << (8 * i);
    return mask;
}

// ---------------------------------------------------------------------------
// Job execution

typedef struct {
    int queue;
    uint64_t desc_addr;
    uint32_t ctrl;
    uint32_t num_bags;
    uint32_t num_indices;
    uint64_t index_addr;
    uint64_t offset_addr;
    uint64_t weight_addr;
    uint64_t out_addr;
    uint64_t cookie;
    uint32_t slot;
    uint32_t mode;
    int idx64;
    int off64;
    int out_bf16;
    uint64_t table_base;
    uint32_t rows;
    uint32_t stride;
    uint32_t dim;
    uint32_t format;
    int oob_fault;
    int update;
    int adagrad;
    int state;
    uint32_t lr;
    uint32_t eps;
} job_context;

// For update jobs bag holds ENTRY
typedef struct {
    uint32_t code;
    uint32_t bag;
    uint64_t detail;
    int werr;
} job_result;

static uint32_t row_bytes_of(uint32_t format, uint32_t dim)
{
    switch (format) {
    case FMT_FP32:
        return 4 * dim;
    case FMT_FP16:
    case FMT_BF16:
        return 2 * dim;
    default:
        return dim + 8;
    }
}

// Element values of the row at addr
static void load_row(const job_context *job, uint64_t addr, uint32_t *values)
{
    uint32_t e;
    switch (job->format) {
    case FMT_FP32:
        for (e = 0; e < job->dim; e++)
            values[e] = (uint32_t)mem_load(addr + 4ULL * e, 4);
        break;
    case FMT_FP16:
        for (e = 0; e < job->dim; e++)
            values[e] = widen_fp16((uint32_t)mem_load(addr + 2ULL * e, 2));
        break;
    case FMT_BF16:
        for (e = 0; e < job->dim; e++)
            values[e] = widen_bf16((uint32_t)mem_load(addr + 2ULL * e, 2));
        break;
    default: {
        uint32_t scale = (uint32_t)mem_load(addr + job->dim, 4);
        uint32_t bias = (uint32_t)mem_load(addr + job->dim + 4, 4);
        for (e = 0; e < job->dim; e++) {
            int8_t q = (int8_t)mem_byte((addr + e) & ADDR_MASK);
            uint32_t qf = float_to_bits((float)q);
            values[e] = fp_add(fp_mul(qf, scale), bias);
        }
        break;
    }
    }
}

// Sign-extended array entry, so a negative int32 ranks above every legal value
static uint64_t load_entry(uint64_t addr, int wide)
{
    if (wide)
        return mem_load(addr, 8);
    return (uint64_t)(int64_t)(int32_t)(uint32_t)mem_load(addr, 4);
}

static void store_bag(const job_context *job, uint32_t bag, const uint32_t *result,
                      int64_t *first_write_error)
{
    uint32_t out_bytes = job->out_bf16 ? 2 : 4;
    uint64_t bag_addr = (job->out_addr + (uint64_t)bag * job->dim * out_bytes) & ADDR_MASK;
    uint64_t bag_bytes = (uint64_t)job->dim * out_bytes;
    uint32_t e;

    for (e = 0; e < job->dim; e++) {
        uint64_t addr = (bag_addr + (uint64_t)e * out_bytes) & ADDR_MASK;
        uint64_t value = job->out_bf16 ? round_bf16(result[e]) : result[e];
        if (write_errors.count && line_resp(&write_errors, line_of(addr)))
            continue;
        mem_store(addr, value, (int)out_bytes);
    }

    if (*first_write_error < 0)
        *first_write_error = first_failing_line(&write_errors, bag_addr, bag_bytes);
}

static void run_job(const job_context *job, job_result *res)
{
    static uint32_t row[MAX_DIM];
    static uint32_t partial[PARTIALS][MAX_DIM];
    static uint32_t result[MAX_DIM];
    static uint8_t saw_nan[MAX_DIM];
    uint32_t row_bytes = row_bytes_of(job->format, job->dim);
    uint32_t osize = job->off64 ? 8 : 4;
    uint32_t isize = job->idx64 ? 8 : 4;
    int64_t first_write_error = -1;
    uint32_t b;

    res->code = CODE_OK;
    res->bag = job->num_bags;
    res->detail = 0;

    for (b = 0; b < job->num_bags; b++) {
        uint64_t lo_addr = (job->offset_addr + (uint64_t)b * osize) & ADDR_MASK;
        uint64_t hi_addr = (job->offset_addr + (uint64_t)(b + 1) * osize) & ADDR_MASK;
        uint64_t lo;
        uint64_t hi;
        uint32_t len;
        uint32_t p;
        uint32_t e;

        // Bag bounds
        if (read_fails(lo_addr) || read_fails(hi_addr)) {
            res->code = CODE_ARRAY_READ;
            res->detail = read_fails(lo_addr) ? line_of(lo_addr) : line_of(hi_addr);
            res->bag = b;
            return;
        }
        lo = load_entry(lo_addr, job->off64);
        hi = load_entry(hi_addr, job->off64);
        if (lo > hi || hi > job->num_indices) {
            res->code = CODE_BAD_OFFSETS;
            res->detail = b;
            res->bag = b;
            return;
        }
        len = (uint32_t)(hi - lo);

        for (e = 0; e < job->dim; e++) {
            partial[0][e] = partial[1][e] = partial[2][e] = partial[3][e] = 0;
            saw_nan[e] = 0;
        }

        // Positions in order
        for (p = 0; p < len; p++) {
            uint64_t j = lo + p;
            uint64_t index_addr = (job->index_addr + j * isize) & ADDR_MASK;
            uint64_t index;
            int out_of_bounds;
            uint32_t weight = 0;

            if (read_fails(index_addr)) {
                res->code = CODE_ARRAY_READ;
                res->detail = line_of(index_addr);
                res->bag = b;
                return;
            }
            index = load_entry(index_addr, job->idx64);
            out_of_bounds = index >= job->rows;
            if (out_of_bounds && job->oob_fault) {
                res->code = CODE_INDEX_OOB;
                res->detail = index;
                res->bag = b;
                return;
            }
            if (job->mode == MODE_WSUM) {
                uint64_t weight_addr = (job->weight_addr + j * 4) & ADDR_MASK;
                if (read_fails(weight_addr)) {
                    res->code = CODE_ARRAY_READ;
                    res->detail = line_of(weight_addr);
                    res->bag = b;
                    return;
                }
                weight = (uint32_t)mem_load(weight_addr, 4);
            }
            if (out_of_bounds) {
                memset(row, 0, sizeof(uint32_t) * job->dim);
            } else {
                uint64_t row_addr = (job->table_base + index * job->stride) & ADDR_MASK;
                if (first_failing_line(&read_errors, row_addr, row_bytes) >= 0) {
                    res->code = CODE_ROW_READ;
                    res->detail = row_addr;
                    res->bag = b;
                    return;
                }
                load_row(job, row_addr, row);
            }

            // Accumulate
            if (job->mode == MODE_MAX) {
                for (e = 0; e < job->dim; e++) {
                    if (fp_is_nan(row[e]))
                        saw_nan[e] = 1;
                    else if (p == 0 || fp_greater(row[e], partial[0][e]))
                        partial[0][e] = row[e];
                }
            } else {
                uint32_t *acc = partial[p % PARTIALS];
                for (e = 0; e < job->dim; e++) {
                    uint32_t x = job->mode == MODE_WSUM ? fp_mul(weight, row[e]) : row[e];
                    acc[e] = fp_add(acc[e], x);
                }
            }
        }

        // Finish
        if (job->mode == MODE_MAX) {
            for (e = 0; e < job->dim; e++)
                result[e] = saw_nan[e] ? FP32_QNAN : partial[0][e];
        } else {
            for (e = 0; e < job->dim; e++)
                result[e] = fp_add(fp_add(partial[0][e], partial[1][e]),
                                   fp_add(partial[2][e], partial[3][e]));
            if (job->mode == MODE_MEAN && len > 0) {
                uint32_t inverse = fp_recip_count(len);
                for (e = 0; e < job->dim; e++)
                    result[e] = fp_mul(result[e], inverse);
            }
        }

        store_bag(job, b, result, &first_write_error);
    }

    if (first_write_error >= 0) {
        res->code = CODE_WRITE_ERR;
        res->detail = (uint64_t)first_write_error;
    }
}

// ---------------------------------------------------------------------------
// Update jobs

// Sum of squares in the order of the 16 update lanes: four partials per lane by group,
// then a pairwise tree over the lanes
static uint32_t grad_square_sum(const uint32_t *grad, uint32_t dim)
{
    uint32_t acc[UPD_LANES][PARTIALS];
    uint32_t lane_sum[UPD_LANES];
    uint32_t width;
    uint32_t d;
    int k;

    memset(acc, 0, sizeof(acc));
    for (d = 0; d < dim; d++) {
        uint32_t *a = &acc[d % UPD_LANES][(d / UPD_LANES) % PARTIALS];
        *a = fp_add(*a, fp_mul(grad[d], grad[d]));
    }
    for (k = 0; k < UPD_LANES; k++)
        lane_sum[k] = fp_add(fp_add(acc[k][0], acc[k][1]), fp_add(acc[k][2], acc[k][3]));
    for (width = UPD_LANES / 2; width >= 1; width /= 2)
        for (k = 0; k < (int)width; k++)
            lane_sum[k] = fp_add(lane_sum[2 * k], lane_sum[2 * k + 1]);
    return lane_sum[0];
}

static void store_element(const job_context *job, uint64_t addr, uint32_t value)
{
    switch (job->format) {
    case FMT_FP16:
        mem_store(addr, round_fp16(value), 2);
        break;
    case FMT_BF16:
        mem_store(addr, round_bf16(value), 2);
        break;
    default:
        mem_store(addr, value, 4);
        break;
    }
}

// Write bursts of [addr, addr + bytes): one, or two split at 4 KB. Returns the address of the
// first burst answered with an error, or -1.
static int64_t failed_write_burst(uint64_t addr, uint64_t bytes)
{
    uint64_t first = line_of(addr);
    uint64_t split = (addr & ~(uint64_t)(PAGE_BYTES - 1)) + PAGE_BYTES;
    if (first_failing_line(&write_errors, addr, bytes) < 0)
        return -1;
    if (addr + bytes > split && first_failing_line(&write_errors, addr, split - addr) < 0)
        return (int64_t)split;
    return (int64_t)first;
}

// One position: read the row (and state word), step it and write it back. Bytes on lines that
// answer the write with an error are not written.
static void update_row(const job_context *job, uint64_t row_addr, uint32_t scale, uint32_t grad_scale,
                       const uint32_t *grad, int64_t *first_write_error)
{
    static uint32_t row[MAX_DIM];
    uint32_t row_bytes = row_bytes_of(job->format, job->dim);
    uint32_t elem_bytes = job->format == FMT_FP32 ? 4 : 2;
    uint32_t step;
    uint32_t state = 0;
    uint64_t bytes = row_bytes + (job->adagrad ? STATE_BYTES : 0);
    int64_t failed;
    uint32_t e;

    load_row(job, row_addr, row);
    if (job->adagrad) {
        uint32_t v = (uint32_t)mem_load(row_addr + row_bytes, 4);
        uint32_t m = fp_mul(fp_mul(scale, scale), grad_scale);
        uint32_t root;
        state = fp_add(v, m);
        root = fp_sqrt(state);
        step = fp_mul(fp_mul(job->lr, scale), fp_recip(fp_add(root, job->eps)));
    } else {
        step = fp_mul(job->lr, scale);
    }

    for (e = 0; e < job->dim; e++) {
        uint64_t addr = (row_addr + (uint64_t)e * elem_bytes) & ADDR_MASK;
        uint32_t value = fp_sub(row[e], fp_mul(step, grad[e]));
        if (write_errors.count && line_resp(&write_errors, line_of(addr)))
            continue;
        store_element(job, addr, value);
    }
    if (job->adagrad) {
        uint64_t addr = (row_addr + row_bytes) & ADDR_MASK;
        if (!(write_errors.count && line_resp(&write_errors, line_of(addr))))
            mem_store(addr, state, 4);
    }

    failed = write_errors.count ? failed_write_burst(row_addr, bytes) : -1;
    if (failed >= 0 && *first_write_error < 0)
        *first_write_error = failed;
}

static void run_update_job(const job_context *job, job_result *res)
{
    static uint32_t grad[MAX_DIM];
    uint32_t row_bytes = row_bytes_of(job->format, job->dim);
    uint32_t read_bytes = row_bytes + (job->adagrad ? STATE_BYTES : 0);
    uint32_t osize = job->off64 ? 8 : 4;
    uint32_t isize = job->idx64 ? 8 : 4;
    uint32_t inverse_dim = fp_recip_count(job->dim);
    int64_t stop = abort_entry[job->queue];
    int64_t first_write_error = -1;
    uint64_t end_entry = 0;
    uint32_t b;

    abort_entry[job->queue] = -1;
    res->code = CODE_OK;
    res->detail = 0;
    res->werr = 0;

    for (b = 0; b < job->num_bags; b++) {
        uint64_t lo_addr = (job->offset_addr + (uint64_t)b * osize) & ADDR_MASK;
        uint64_t hi_addr = (job->offset_addr + (uint64_t)(b + 1) * osize) & ADDR_MASK;
        uint64_t grad_addr = (job->out_addr + 4ULL * b * job->dim) & ADDR_MASK;
        uint64_t lo;
        uint64_t hi;
        uint32_t len;
        uint32_t scale = FP32_ONE;
        uint32_t grad_scale = 0;
        uint32_t p;
        uint32_t e;

        // Bag bounds. A fault of the offsets at bag 0 stops before any entry.
        if (read_fails(lo_addr) || read_fails(hi_addr)) {
            res->code = CODE_ARRAY_READ;
            res->detail = read_fails(lo_addr) ? line_of(lo_addr) : line_of(hi_addr);
            res->bag = b == 0 ? 0 : (uint32_t)load_entry(lo_addr, job->off64);
            goto done;
        }
        lo = load_entry(lo_addr, job->off64);
        hi = load_entry(hi_addr, job->off64);
        if (lo > hi || hi > job->num_indices) {
            res->code = CODE_BAD_OFFSETS;
            res->detail = b;
            res->bag = b == 0 ? 0 : (uint32_t)lo;
            goto done;
        }
        len = (uint32_t)(hi - lo);
        end_entry = hi;
        if (len == 0)
            continue;

        if (stop >= 0 && lo >= (uint64_t)stop) {
            res->code = CODE_ABORTED;
            res->bag = stop == 0 ? 0 : (uint32_t)lo;
            goto done;
        }

        // Gradient, ahead of the bag's rows
        if (first_failing_line(&read_errors, grad_addr, 4ULL * job->dim) >= 0) {
            res->code = CODE_ARRAY_READ;
            res->detail = grad_addr;
            res->bag = (uint32_t)lo;
            goto done;
        }
        for (e = 0; e < job->dim; e++)
            grad[e] = (uint32_t)mem_load(grad_addr + 4ULL * e, 4);
        if (job->adagrad)
            grad_scale = fp_mul(grad_square_sum(grad, job->dim), inverse_dim);
        if (job->mode == MODE_MEAN)
            scale = fp_recip_count(len);

        // Positions in order
        for (p = 0; p < len; p++) {
            uint64_t j = lo + p;
            uint64_t index_addr = (job->index_addr + j * isize) & ADDR_MASK;
            uint64_t index;
            uint64_t row_addr;

            if (stop >= 0 && j >= (uint64_t)stop) {
                res->code = CODE_ABORTED;
                res->bag = stop == 0 ? 0 : (uint32_t)j;
                goto done;
            }
            if (read_fails(index_addr)) {
                res->code = CODE_ARRAY_READ;
                res->detail = line_of(index_addr);
                res->bag = (uint32_t)j;
                goto done;
            }
            index = load_entry(index_addr, job->idx64);
            if (index >= job->rows && job->oob_fault) {
                res->code = CODE_INDEX_OOB;
                res->detail = index;
                res->bag = (uint32_t)j;
                goto done;
            }
            if (job->mode == MODE_WSUM) {
                uint64_t weight_addr = (job->weight_addr + j * 4) & ADDR_MASK;
                if (read_fails(weight_addr)) {
                    res->code = CODE_ARRAY_READ;
                    res->detail = line_of(weight_addr);
                    res->bag = (uint32_t)j;
                    goto done;
                }
                scale = (uint32_t)mem_load(weight_addr, 4);
            }
            if (index >= job->rows)
                continue;

            row_addr = (job->table_base + index * job->stride) & ADDR_MASK;
            if (first_failing_line(&read_errors, row_addr, read_bytes) >= 0) {
                res->code = CODE_ROW_READ;
                res->detail = row_addr;
                res->bag = (uint32_t)j;
                goto done;
            }
            update_row(job, row_addr, scale, grad_scale, grad, &first_write_error);
        }
    }

    // ENTRY of a clean end is offsets[NUM_BAGS], which is the last bag's upper bound
    res->bag = (uint32_t)end_entry;
    if (first_write_error >= 0) {
        res->code = CODE_WRITE_ERR;
        res->detail = (uint64_t)first_write_error;
    }

done:
    res->werr = first_write_error >= 0;
}

// Descriptor checks in the order of the specification
static uint32_t validate(job_context *job, const uint8_t *desc)
{
    const queue_state *q = &queues[job->queue];
    const domain_state *dom = &domains[queue_domain(q)];
    uint32_t reserved0 = (uint32_t)(desc[12] | desc[13] << 8 | desc[14] << 16 | (uint32_t)desc[15] << 24);
    uint64_t reserved1 = 0;
    uint32_t slot_cfg;
    uint32_t isize;
    uint32_t osize;
    uint32_t out_bytes;
    int wsum;
    int i;

    for (i = 0; i < 8; i++)
        reserved1 |= (uint64_t)desc[56 + i] << (8 * i);

    // LR and EPS are fields of an update job, and only bytes 60 to 63 stay reserved
    job->update = (job->ctrl & DESC_CTRL_UPDATE) != 0;
    job->adagrad = (job->ctrl & DESC_CTRL_ADAGRAD) != 0;
    if (job->update) {
        job->lr = reserved0;
        job->eps = (uint32_t)reserved1;
        reserved0 = 0;
        reserved1 >>= 32;
    }

    job->slot = job->ctrl & (SLOTS_PER_DOMAIN - 1);
    job->mode = (job->ctrl >> 4) & 3;
    job->idx64 = (job->ctrl >> 8) & 1;
    job->off64 = (job->ctrl >> 9) & 1;
    job->out_bf16 = (job->ctrl >> 12) & 1;
    slot_cfg = dom->slot_cfg[job->slot];
    job->table_base = dom->slot_base[job->slot];
    job->rows = dom->slot_rows[job->slot];
    job->stride = dom->slot_stride[job->slot];
    job->dim = slot_cfg & SLOT_CFG_DIM_MASK;
    job->format = (slot_cfg >> SLOT_CFG_FMT_LSB) & 3;
    job->oob_fault = (q->cfg & QCFG_OOB_FAULT) != 0;
    job->state = (slot_cfg & SLOT_CFG_STATE) != 0;
    wsum = job->mode == MODE_WSUM;
    isize = job->idx64 ? 8 : 4;
    osize = job->off64 ? 8 : 4;
    out_bytes = job->out_bf16 ? 2 : 4;
    if (job->update)
        out_bytes = 4;

    if (!(slot_cfg & SLOT_CFG_VALID))
        return CODE_BAD_SLOT;
    if (job->update && (!(slot_cfg & SLOT_CFG_UPDATE) || (job->adagrad && !job->state)))
        return CODE_BAD_SLOT;

    if ((job->ctrl & DESC_CTRL_RSVD_MASK) || reserved0 || reserved1 || (!job->update && job->adagrad) ||
        (job->update && (job->mode == MODE_MAX || job->out_bf16)) ||
        (job->index_addr & DESC_ADDR_HI_MASK) || (job->offset_addr & DESC_ADDR_HI_MASK) ||
        (job->out_addr & DESC_ADDR_HI_MASK) || (wsum && (job->weight_addr & DESC_ADDR_HI_MASK)))
        return CODE_BAD_FIELD;

    if (job->num_bags == 0 || job->num_bags > MAX_COUNT || job->num_indices > MAX_COUNT)
        return CODE_BAD_COUNT;

    if ((job->index_addr % isize) || (job->offset_addr % osize) ||
        (wsum && (job->weight_addr % 4)) || (job->out_addr % OUT_ALIGN_BYTES))
        return CODE_BAD_ALIGN;

    if ((job->num_indices && !in_one_window(dom, job->index_addr, (uint64_t)job->num_indices * isize)) ||
        !in_one_window(dom, job->offset_addr, ((uint64_t)job->num_bags + 1) * osize) ||
        (wsum && job->num_indices && !in_one_window(dom, job->weight_addr, (uint64_t)job->num_indices * 4)) ||
        !in_one_window(dom, job->out_addr, (uint64_t)job->num_bags * job->dim * out_bytes))
        return CODE_BAD_RANGE;

    return CODE_OK;
}

static void run_descriptor(int queue, uint32_t ring_index)
{
    queue_state *q = &queues[queue];
    uint64_t ring_size = 1ULL << ring_log2(q);
    job_context job;
    job_result res;
    job_record record;
    uint8_t desc[DESC_BYTES];
    uint64_t cpl_addr = (q->cpl + CPL_BYTES * ring_index) & ADDR_MASK;
    uint64_t status;
    int i;

    memset(&job, 0, sizeof(job));
    memset(&res, 0, sizeof(res));
    memset(&record, 0, sizeof(record));
    job.queue = queue;
    reading_domain = (int)queue_domain(q);
    job.desc_addr = (q->ring + DESC_BYTES * ring_index) & ADDR_MASK;
    record.cpl_addr = cpl_addr;

    if (read_fails(job.desc_addr)) {
        res.code = CODE_DESC_READ;
        res.detail = job.desc_addr;
    } else {
        for (i = 0; i < (int)DESC_BYTES; i++)
            desc[i] = mem_byte((job.desc_addr + (uint64_t)i) & ADDR_MASK);
        job.ctrl = (uint32_t)mem_load(job.desc_addr, 4);
        job.num_bags = (uint32_t)mem_load(job.desc_addr + 4, 4);
        job.num_indices = (uint32_t)mem_load(job.desc_addr + 8, 4);
        job.index_addr = mem_load(job.desc_addr + 16, 8);
        job.offset_addr = mem_load(job.desc_addr + 24, 8);
        job.weight_addr = mem_load(job.desc_addr + 32, 8);
        job.out_addr = mem_load(job.desc_addr + 40, 8);
        job.cookie = mem_load(job.desc_addr + 48, 8);

        res.code = validate(&job, desc);
        record.num_bags = job.num_bags;
        record.out_addr = job.out_addr;
        if ((domains[queue_domain(q)].slot_cfg[job.slot] & SLOT_CFG_VALID) && !job.update)
            record.bag_bytes = job.dim * (job.out_bf16 ? 2 : 4);
        if (res.code == CODE_OK) {
            if (job.update)
                run_update_job(&job, &res);
            else
                run_job(&job, &res);
        } else {
            res.detail = job.desc_addr;
            res.bag = 0;
        }
    }
    record.code = res.code;
    record.bag = res.bag;
    job_append(q, &record);

    // Completion record
    status = res.code | (res.werr ? STATUS_WERR : 0) | ((uint64_t)(q->phase & 1) << 31);
    if (line_resp(&write_errors, line_of(cpl_addr)) == 0) {
        mem_store(cpl_addr, job.cookie, 8);
        mem_store(cpl_addr + 8, status, 4);
        mem_store(cpl_addr + 12, res.bag, 4);
    }
    q->cpl_count++;
    q->irq_status |= QIRQ_CPL;

    // A failed record write replaces the job's own code and detail in its one log entry
    if (line_resp(&write_errors, line_of(cpl_addr)) != 0) {
        q->irq_status |= QIRQ_ERR;
        log_push(queue, CODE_WRITE_ERR, job.cookie, cpl_addr);
    } else if (res.code != CODE_OK) {
        q->irq_status |= QIRQ_ERR;
        log_push(queue, res.code, job.cookie, res.detail);
    }

    if (ring_index + 1 == ring_size)
        q->phase ^= 1;
}

static void run_posted(int queue)
{
    queue_state *q = &queues[queue];
    uint32_t ring_size = 1U << ring_log2(q);
    while (q->head != q->tail) {
        run_descriptor(queue, q->head);
        q->head = (q->head + 1) & (ring_size - 1);
    }
}

// ---------------------------------------------------------------------------
// Reset

static void reset_registers(void)
{
    int d;
    int q;

    memset(domains, 0, sizeof(domains));
    for (d = 0; d < NUM_DOMAINS; d++) {
        domains[d].weight = 1;
        domains[d].tag_max = NUM_TAGS;
        domains[d].line_max = ROB_LINES;
        domains[d].way_mask = 0xF;
        domains[d].ent_max = NUM_ENTS;
    }
    for (q = 0; q < NUM_QUEUES; q++) {
        free(queues[q].jobs);
        memset(&queues[q], 0, sizeof(queue_state));
        queues[q].phase = 1;
    }
    for (q = 0; q < NUM_QUEUES; q++)
        abort_entry[q] = -1;
    memset(log_entries, 0, sizeof(log_entries));
    log_count = 0;
    log_overflow = 0;
    history_count = 0;
}

static void ensure_ready(void)
{
    if (!model_ready) {
        model_ready = 1;
        reset_registers();
    }
}

void emp_model_reset(void)
{
    model_ready = 1;
    reset_registers();
    pages_free();
    read_errors.count = 0;
    write_errors.count = 0;
}

// ---------------------------------------------------------------------------
// Memory and error region entry points

void emp_model_mem_write(unsigned long long addr, unsigned long long data)
{
    ensure_ready();
    mem_store((uint64_t)addr & ADDR_MASK & ~7ULL, (uint64_t)data, 8);
}

unsigned long long emp_model_mem_read(unsigned long long addr)
{
    ensure_ready();
    return mem_load((uint64_t)addr & ADDR_MASK & ~7ULL, 8);
}

void emp_model_set_read_error(unsigned long long base, unsigned long long size, unsigned int resp)
{
    ensure_ready();
    region_set(&read_errors, base, size, resp, ANY_DOMAIN);
}

void emp_model_set_write_error(unsigned long long base, unsigned long long size, unsigned int resp)
{
    ensure_ready();
    region_set(&write_errors, base, size, resp, ANY_DOMAIN);
}

void emp_model_set_read_error_domain(unsigned long long base, unsigned long long size, unsigned int resp,
                                     int domain)
{
    ensure_ready();
    region_set(&read_errors, base, size, resp, domain);
}

void emp_model_set_abort_entry(int queue, long long entry)
{
    ensure_ready();
    if (queue >= 0 && queue < NUM_QUEUES)
        abort_entry[queue] = entry < 0 ? -1 : entry;
}

// ---------------------------------------------------------------------------
// Register decode

enum reg_kind {
    R_NONE,
    R_ID,
    R_IRQ_PENDING,
    R_LOG_STATUS,
    R_LOG_INFO,
    R_LOG_COOKIE_LO,
    R_LOG_COOKIE_HI,
    R_LOG_DETAIL_LO,
    R_LOG_DETAIL_HI,
    R_LOG_CTRL,
    R_CACHE_INVAL,
    R_WEIGHT,
    R_TAG_RSV,
    R_TAG_MAX,
    R_LINE_RSV,
    R_LINE_MAX,
    R_WAY_MASK,
    R_ENT_RSV,
    R_ENT_MAX,
    R_WIN_BASE_LO,
    R_WIN_BASE_HI,
    R_WIN_SIZE_LO,
    R_WIN_SIZE_HI,
    R_SLOT_BASE_LO,
    R_SLOT_BASE_HI,
    R_SLOT_ROWS,
    R_SLOT_STRIDE,
    R_SLOT_CFG,
    R_RING_LO,
    R_RING_HI,
    R_CPL_LO,
    R_CPL_HI,
    R_CFG,
    R_CTRL,
    R_STATUS,
    R_HEAD,
    R_TAIL,
    R_CPL_COUNT,
    R_IRQ_STATUS,
    R_IRQ_ENABLE
};

typedef struct {
    enum reg_kind kind;
    int unit;
    int sub;
} reg_ref;

static reg_ref decode(uint32_t addr)
{
    reg_ref ref;
    ref.kind = R_NONE;
    ref.unit = 0;
    ref.sub = 0;

    if (addr & 3)
        return ref;

    if (addr < DOMAIN_BASE) {
        switch (addr) {
        case REG_ID:            ref.kind = R_ID; break;
        case REG_IRQ_PENDING:   ref.kind = R_IRQ_PENDING; break;
        case REG_LOG_STATUS:    ref.kind = R_LOG_STATUS; break;
        case REG_LOG_INFO:      ref.kind = R_LOG_INFO; break;
        case REG_LOG_COOKIE_LO: ref.kind = R_LOG_COOKIE_LO; break;
        case REG_LOG_COOKIE_HI: ref.kind = R_LOG_COOKIE_HI; break;
        case REG_LOG_DETAIL_LO: ref.kind = R_LOG_DETAIL_LO; break;
        case REG_LOG_DETAIL_HI: ref.kind = R_LOG_DETAIL_HI; break;
        case REG_LOG_CTRL:      ref.kind = R_LOG_CTRL; break;
        case REG_CACHE_INVAL:   ref.kind = R_CACHE_INVAL; break;
        default: break;
        }
        return ref;
    }

    if (addr < DOMAIN_BASE + NUM_DOMAINS * DOMAIN_STRIDE) {
        uint32_t offset = (addr - DOMAIN_BASE) % DOMAIN_STRIDE;
        ref.unit = (int)((addr - DOMAIN_BASE) / DOMAIN_STRIDE);
        if (offset < DREG_WIN_BASE) {
            switch (offset) {
            case DREG_WEIGHT:    ref.kind = R_WEIGHT; break;
            case DREG_TAG_RSV:   ref.kind = R_TAG_RSV; break;
            case DREG_TAG_MAX:   ref.kind = R_TAG_MAX; break;
            case DREG_LINE_RSV:  ref.kind = R_LINE_RSV; break;
            case DREG_LINE_MAX:  ref.kind = R_LINE_MAX; break;
            case DREG_WAY_MASK:  ref.kind = R_WAY_MASK; break;
            case DREG_ENT_RSV:   ref.kind = R_ENT_RSV; break;
            case DREG_ENT_MAX:   ref.kind = R_ENT_MAX; break;
            default: break;
            }
        } else if (offset < DREG_SLOT_BASE) {
            static const enum reg_kind window_regs[4] = {R_WIN_BASE_LO, R_WIN_BASE_HI, R_WIN_SIZE_LO, R_WIN_SIZE_HI};
            uint32_t rel = offset - DREG_WIN_BASE;
            ref.sub = (int)(rel / DREG_WIN_STRIDE);
            ref.kind = window_regs[(rel % DREG_WIN_STRIDE) / 4];
        } else if (offset < DREG_SLOT_BASE + SLOTS_PER_DOMAIN * DREG_SLOT_STRIDE) {
            static const enum reg_kind slot_regs[8] = {R_SLOT_BASE_LO, R_SLOT_BASE_HI, R_SLOT_ROWS, R_SLOT_STRIDE,
                                                       R_SLOT_CFG, R_NONE, R_NONE, R_NONE};
            uint32_t rel = offset - DREG_SLOT_BASE;
            ref.sub = (int)(rel / DREG_SLOT_STRIDE);
            ref.kind = slot_regs[(rel % DREG_SLOT_STRIDE) / 4];
        }
        return ref;
    }

    if (addr >= QUEUE_BASE && addr < QUEUE_BASE + NUM_QUEUES * QUEUE_STRIDE) {
        uint32_t offset = (addr - QUEUE_BASE) % QUEUE_STRIDE;
        ref.unit = (int)((addr - QUEUE_BASE) / QUEUE_STRIDE);
        switch (offset) {
        case QREG_RING_LO:    ref.kind = R_RING_LO; break;
        case QREG_RING_HI:    ref.kind = R_RING_HI; break;
        case QREG_CPL_LO:     ref.kind = R_CPL_LO; break;
        case QREG_CPL_HI:     ref.kind = R_CPL_HI; break;
        case QREG_CFG:        ref.kind = R_CFG; break;
        case QREG_CTRL:       ref.kind = R_CTRL; break;
        case QREG_STATUS:     ref.kind = R_STATUS; break;
        case QREG_HEAD:       ref.kind = R_HEAD; break;
        case QREG_TAIL:       ref.kind = R_TAIL; break;
        case QREG_CPL_COUNT:  ref.kind = R_CPL_COUNT; break;
        case QREG_IRQ_STATUS: ref.kind = R_IRQ_STATUS; break;
        case QREG_IRQ_ENABLE: ref.kind = R_IRQ_ENABLE; break;
        default: break;
        }
    }
    return ref;
}

static uint32_t reg_value(reg_ref ref)
{
    const domain_state *dom = &domains[ref.unit & (NUM_DOMAINS - 1)];
    const queue_state *q = &queues[ref.unit & (NUM_QUEUES - 1)];

    switch (ref.kind) {
    case R_ID:            return ID_VALUE;
    case R_IRQ_PENDING:   return irq_lines();
    case R_LOG_STATUS:    return (uint32_t)log_count | (log_overflow << 16);
    case R_LOG_INFO:      return log_entries[0].info;
    case R_LOG_COOKIE_LO: return (uint32_t)log_entries[0].cookie;
    case R_LOG_COOKIE_HI: return (uint32_t)(log_entries[0].cookie >> 32);
    case R_LOG_DETAIL_LO: return (uint32_t)log_entries[0].detail;
    case R_LOG_DETAIL_HI: return (uint32_t)(log_entries[0].detail >> 32);
    case R_WEIGHT:        return dom->weight;
    case R_TAG_RSV:       return dom->tag_rsv;
    case R_TAG_MAX:       return dom->tag_max;
    case R_LINE_RSV:      return dom->line_rsv;
    case R_LINE_MAX:      return dom->line_max;
    case R_WAY_MASK:      return dom->way_mask;
    case R_ENT_RSV:       return dom->ent_rsv;
    case R_ENT_MAX:       return dom->ent_max;
    case R_WIN_BASE_LO:   return (uint32_t)dom->win_base[ref.sub];
    case R_WIN_BASE_HI:   return (uint32_t)(dom->win_base[ref.sub] >> 32);
    case R_WIN_SIZE_LO:   return (uint32_t)dom->win_size[ref.sub];
    case R_WIN_SIZE_HI:   return (uint32_t)(dom->win_size[ref.sub] >> 32);
    case R_SLOT_BASE_LO:  return (uint32_t)dom->slot_base[ref.sub];
    case R_SLOT_BASE_HI:  return (uint32_t)(dom->slot_base[ref.sub] >> 32);
    case R_SLOT_ROWS:     return dom->slot_rows[ref.sub];
    case R_SLOT_STRIDE:   return dom->slot_stride[ref.sub];
    case R_SLOT_CFG:      return dom->slot_cfg[ref.sub];
    case R_RING_LO:       return (uint32_t)q->ring;
    case R_RING_HI:       return (uint32_t)(q->ring >> 32);
    case R_CPL_LO:        return (uint32_t)q->cpl;
    case R_CPL_HI:        return (uint32_t)(q->cpl >> 32);
    case R_CFG:           return q->cfg;
    case R_CTRL:          return q->enable ? QCTRL_ENABLE : 0;
    case R_HEAD:          return q->head;
    case R_TAIL:          return q->tail;
    case R_CPL_COUNT:     return q->cpl_count;
    case R_IRQ_STATUS:    return q->irq_status;
    case R_IRQ_ENABLE:    return q->irq_enable;
    default:              return 0;
    }
}

unsigned int emp_model_apb_read(unsigned int addr)
{
    ensure_ready();
    return reg_value(decode(addr & 0xFFFFU));
}

// ---------------------------------------------------------------------------
// Register writes. Each returns nonzero when the write is refused.

static int quotas_legal(void)
{
    uint32_t tag_sum = 0;
    uint32_t line_sum = 0;
    uint32_t ent_sum = 0;
    int d;
    for (d = 0; d < NUM_DOMAINS; d++) {
        const domain_state *dom = &domains[d];
        if (dom->tag_max < MIN_QUOTA || dom->tag_max > NUM_TAGS)
            return 0;
        if (dom->line_max < MIN_QUOTA || dom->line_max > ROB_LINES)
            return 0;
        if (dom->ent_max < 1 || dom->ent_max > NUM_ENTS)
            return 0;
        if (dom->tag_rsv > dom->tag_max || dom->line_rsv > dom->line_max || dom->ent_rsv > dom->ent_max)
            return 0;
        tag_sum += dom->tag_rsv;
        line_sum += dom->line_rsv;
        ent_sum += dom->ent_rsv;
    }
    return tag_sum <= RSV_TAG_LIMIT && line_sum <= RSV_LINE_LIMIT && ent_sum <= RSV_ENT_LIMIT;
}

// Rules of a VALID slot: DIM, rows and stride, the extent against 2^48, and
// for an UPDATE slot no CACHEABLE, no INT8 and a stride covering the row
static int slot_legal(const domain_state *dom, int s)
{
    uint32_t cfg = dom->slot_cfg[s];
    uint32_t dim = cfg & SLOT_CFG_DIM_MASK;
    uint32_t format = (cfg >> SLOT_CFG_FMT_LSB) & 3;
    uint32_t state = (cfg & SLOT_CFG_STATE) ? STATE_BYTES : 0;

    if ((dim % MIN_DIM) || dim < MIN_DIM || dim > MAX_DIM || dom->slot_rows[s] == 0 || dom->slot_stride[s] == 0)
        return 0;
    if (dom->slot_base[s] + (uint64_t)(dom->slot_rows[s] - 1) * dom->slot_stride[s] + row_bytes_of(format, dim) +
            state > (1ULL << ADDR_W))
        return 0;
    if ((cfg & SLOT_CFG_UPDATE) &&
        ((cfg & SLOT_CFG_CACHEABLE) || format == FMT_INT8 || dom->slot_stride[s] < row_bytes_of(format, dim) + state))
        return 0;
    return 1;
}

static int write_domain(reg_ref ref, uint32_t value)
{
    domain_state *dom = &domains[ref.unit];
    domain_state saved = *dom;
    int s = ref.sub;
    int refused = 0;

    if (ref.kind != R_WEIGHT && domain_active((uint32_t)ref.unit))
        return 1;

    switch (ref.kind) {
    case R_WEIGHT:
        dom->weight = value & 0xFF;
        refused = dom->weight == 0;
        break;
    case R_TAG_RSV:
        dom->tag_rsv = value & 0x1FF;
        refused = !quotas_legal();
        break;
    case R_TAG_MAX:
        dom->tag_max = value & 0x1FF;
        refused = !quotas_legal();
        break;
    case R_LINE_RSV:
        dom->line_rsv = value & 0x3FF;
        refused = !quotas_legal();
        break;
    case R_LINE_MAX:
        dom->line_max = value & 0x3FF;
        refused = !quotas_legal();
        break;
    case R_WAY_MASK:
        dom->way_mask = value & 0xF;
        break;
    case R_ENT_RSV:
        dom->ent_rsv = value & 0xFF;
        refused = !quotas_legal();
        break;
    case R_ENT_MAX:
        dom->ent_max = value & 0xFF;
        refused = !quotas_legal();
        break;
    case R_WIN_BASE_LO:
    case R_WIN_BASE_HI:
    case R_WIN_SIZE_LO:
    case R_WIN_SIZE_HI:
        if (ref.kind == R_WIN_BASE_LO) {
            refused = (value & BASE_LOW_BITS) != 0;
            dom->win_base[s] = (dom->win_base[s] & ~0xFFFFFFFFULL) | value;
        } else if (ref.kind == R_WIN_BASE_HI) {
            dom->win_base[s] = (dom->win_base[s] & 0xFFFFFFFFULL) | ((uint64_t)(value & HI_MASK) << 32);
        } else if (ref.kind == R_WIN_SIZE_LO) {
            refused = (value & BASE_LOW_BITS) != 0;
            dom->win_size[s] = (dom->win_size[s] & ~0xFFFFFFFFULL) | value;
        } else {
            dom->win_size[s] = (dom->win_size[s] & 0xFFFFFFFFULL) | ((uint64_t)(value & HI_MASK) << 32);
        }
        if (dom->win_base[s] + dom->win_size[s] > (1ULL << ADDR_W))
            refused = 1;
        break;
    case R_SLOT_BASE_LO:
        refused = (value & BASE_LOW_BITS) != 0;
        dom->slot_base[s] = (dom->slot_base[s] & ~0xFFFFFFFFULL) | value;
        break;
    case R_SLOT_BASE_HI:
        dom->slot_base[s] = (dom->slot_base[s] & 0xFFFFFFFFULL) | ((uint64_t)(value & HI_MASK) << 32);
        break;
    case R_SLOT_ROWS:
        dom->slot_rows[s] = value;
        break;
    case R_SLOT_STRIDE:
        dom->slot_stride[s] = value & SLOT_STRIDE_MASK;
        refused = (dom->slot_stride[s] & 3) != 0;
        break;
    case R_SLOT_CFG:
        dom->slot_cfg[s] = value & SLOT_CFG_MASK;
        break;
    default:
        refused = 1;
        break;
    }

    // Any slot write that leaves the slot VALID is checked on the slot as it
    // would be left
    if ((ref.kind == R_SLOT_BASE_LO || ref.kind == R_SLOT_BASE_HI || ref.kind == R_SLOT_ROWS ||
         ref.kind == R_SLOT_STRIDE || ref.kind == R_SLOT_CFG) &&
        (dom->slot_cfg[s] & SLOT_CFG_VALID) && !slot_legal(dom, s))
        refused = 1;

    if (refused)
        *dom = saved;
    return refused;
}

static int write_ctrl(int queue, uint32_t value)
{
    queue_state *q = &queues[queue];
    const domain_state *dom = &domains[queue_domain(q)];

    // Abort of an active queue wins over an enable in the same write
    if ((value & QCTRL_ABORT) && queue_active(queue)) {
        q->enable = 0;
        q->irq_status |= QIRQ_ABORT;
        return 0;
    }

    if (!(value & QCTRL_ENABLE)) {
        q->enable = 0;
        return 0;
    }
    if (q->enable)
        return 0;

    {
        uint32_t log2 = ring_log2(q);
        uint64_t entries = 1ULL << log2;
        if (log2 < MIN_RING_LOG2 || log2 > MAX_RING_LOG2)
            return 1;
        if (!in_one_window(dom, q->ring, DESC_BYTES * entries) || !in_one_window(dom, q->cpl, CPL_BYTES * entries))
            return 1;
    }
    q->enable = 1;
    q->head = 0;
    q->tail = 0;
    q->phase = 1;
    q->job_count = 0;
    return 0;
}

static int write_queue(reg_ref ref, uint32_t value, uint32_t raw, int privileged)
{
    queue_state *q = &queues[ref.unit];

    switch (ref.kind) {
    case R_RING_LO:
    case R_RING_HI:
    case R_CPL_LO:
    case R_CPL_HI:
    case R_CFG:
        if (!privileged || queue_active(ref.unit))
            return 1;
        if (ref.kind == R_RING_LO) {
            if (value & BASE_LOW_BITS)
                return 1;
            q->ring = (q->ring & ~0xFFFFFFFFULL) | value;
        } else if (ref.kind == R_RING_HI) {
            q->ring = (q->ring & 0xFFFFFFFFULL) | ((uint64_t)(value & HI_MASK) << 32);
        } else if (ref.kind == R_CPL_LO) {
            if (value & BASE_LOW_BITS)
                return 1;
            q->cpl = (q->cpl & ~0xFFFFFFFFULL) | value;
        } else if (ref.kind == R_CPL_HI) {
            q->cpl = (q->cpl & 0xFFFFFFFFULL) | ((uint64_t)(value & HI_MASK) << 32);
        } else {
            q->cfg = value & QCFG_MASK;
        }
        return 0;
    case R_CTRL:
        if (!privileged)
            return 1;
        return write_ctrl(ref.unit, value);
    case R_TAIL:
        if (value >= (1U << ring_log2(q)))
            return 1;
        q->tail = value;
        if (q->enable)
            run_posted(ref.unit);
        return 0;
    case R_IRQ_STATUS:
        q->irq_status &= ~(raw & QIRQ_MASK);
        return 0;
    case R_IRQ_ENABLE:
        q->irq_enable = value & QIRQ_MASK;
        return 0;
    default:
        return 1;
    }
}

int emp_model_apb_write(unsigned int addr, unsigned int data, unsigned int strb, unsigned int prot)
{
    reg_ref ref;
    uint32_t mask;
    uint32_t value;
    int privileged = (prot & 1) != 0;

    ensure_ready();
    ref = decode(addr & 0xFFFFU);
    if (ref.kind == R_NONE)
        return 1;

    // Bytes without a strobe keep their old value
    mask = strobe_mask(strb);
    value = (reg_value(ref) & ~mask) | (data & mask);

    switch (ref.kind) {
    case R_LOG_CTRL:
        if (value & LOG_CTRL_POP)
            log_pop();
        if (value & LOG_CTRL_CLEAR)
            log_overflow = 0;
        return 0;
    case R_CACHE_INVAL:
        // An invalidation changes no result, so only the privilege check shows
        return !privileged;
    case R_ID:
    case R_IRQ_PENDING:
    case R_LOG_STATUS:
    case R_LOG_INFO:
    case R_LOG_COOKIE_LO:
    case R_LOG_COOKIE_HI:
    case R_LOG_DETAIL_LO:
    case R_LOG_DETAIL_HI:
        return 1;
    case R_WEIGHT:
    case R_TAG_RSV:
    case R_TAG_MAX:
    case R_LINE_RSV:
    case R_LINE_MAX:
    case R_WAY_MASK:
    case R_ENT_RSV:
    case R_ENT_MAX:
    case R_WIN_BASE_LO:
    case R_WIN_BASE_HI:
    case R_WIN_SIZE_LO:
    case R_WIN_SIZE_HI:
    case R_SLOT_BASE_LO:
    case R_SLOT_BASE_HI:
    case R_SLOT_ROWS:
    case R_SLOT_STRIDE:
    case R_SLOT_CFG:
        if (!privileged)
            return 1;
        return write_domain(ref, value);
    default:
        // W1C takes only the strobed bytes of the written data
        return write_queue(ref, value, data & mask, privileged);
    }
}

// ---------------------------------------------------------------------------
// Log and job queries

int emp_model_log_count(void)
{
    ensure_ready();
    return log_count;
}

void emp_model_log_get(int idx, unsigned int *info, unsigned long long *cookie, unsigned long long *detail)
{
    ensure_ready();
    if (idx < 0 || idx >= log_count) {
        *info = 0;
        *cookie = 0;
        *detail = 0;
        return;
    }
    *info = log_entries[idx].info;
    *cookie = log_entries[idx].cookie;
    *detail = log_entries[idx].detail;
}

int emp_model_history_count(void)
{
    ensure_ready();
    return (int)history_count;
}

void emp_model_history_get(int idx, unsigned int *info, unsigned long long *cookie, unsigned long long *detail)
{
    ensure_ready();
    if (idx < 0 || (size_t)idx >= history_count) {
        *info = 0;
        *cookie = 0;
        *detail = 0;
        return;
    }
    *info = history[idx].info;
    *cookie = history[idx].cookie;
    *detail = history[idx].detail;
}

int emp_model_job(unsigned int q, unsigned int n, unsigned long long *cpl_addr, unsigned long long *out_addr,
                  unsigned int *bag_bytes, unsigned int *num_bags, unsigned int *code, unsigned int *bag)
{
    const job_record *job;

    ensure_ready();
    if (q >= NUM_QUEUES || n >= queues[q].job_count) {
        *cpl_addr = 0;
        *out_addr = 0;
        *bag_bytes = 0;
        *num_bags = 0;
        *code = 0;
        *bag = 0;
        return 0;
    }
    job = &queues[q].jobs[n];
    *cpl_addr = job->cpl_addr;
    *out_addr = job->out_addr;
    *bag_bytes = job->bag_bytes;
    *num_bags = job->num_bags;
    *code = job->code;
    *bag = job->bag;
    return 1;
}
