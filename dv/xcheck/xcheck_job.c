// Stimulus and expected results of the X-start check, from the reference model

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "emp_regs.h"

void emp_model_reset(void);
void emp_model_mem_write(unsigned long long addr, unsigned long long data);
unsigned long long emp_model_mem_read(unsigned long long addr);
int emp_model_apb_write(unsigned int addr, unsigned int data, unsigned int strb, unsigned int prot);
unsigned int emp_model_apb_read(unsigned int addr);
int emp_model_job(unsigned int q, unsigned int n, unsigned long long *cpl_addr, unsigned long long *out_addr,
                  unsigned int *bag_bytes, unsigned int *num_bags, unsigned int *code, unsigned int *bag);

// Memory the testbench models, 1,024 lines of 64 bytes
#define MEM_BYTES   0x10000u
#define LINE_BYTES  64u

// Layout inside domain 0's window 0
#define WIN_BASE    0x0000u
#define WIN_SIZE    0x8000u
#define RING_BASE   0x1000u
#define CPL_BASE    0x1400u
#define INDEX_BASE  0x2000u
#define OFFSET_BASE 0x2400u
#define OUT_BASE    0x3000u
#define TABLE_BASE  0x8000u

#define LOG2_SIZE   2u
#define TABLE_ROWS  64u
#define DIM         32u
#define STRIDE      (DIM * 2u)
#define COOKIE      0x0123456789ABCDEFull

// Operation codes of ops.hex
#define OP_WRITE    1u
#define OP_READ     2u
#define OP_WAIT_IRQ 3u
#define OP_END      0u
#define MAX_OPS     256

static FILE *ops;
static int op_count;
static uint32_t seed = 1;

static uint32_t next_random(void)
{
    seed = seed * 1103515245u + 12345u;
    return seed >> 8;
}

static void write_op(uint32_t op, uint32_t addr, uint32_t data, uint32_t flag)
{
    fprintf(ops, "%08x\n%08x\n", (op << 28) | (flag << 24) | addr, data);
    op_count++;
}

static void apb_write(uint32_t addr, uint32_t data)
{
    int slverr = emp_model_apb_write(addr, data, 0xF, 1);
    write_op(OP_WRITE, addr, data, (uint32_t)slverr);
}

static void apb_check(uint32_t addr)
{
    write_op(OP_READ, addr, emp_model_apb_read(addr), 0);
}

static void mem_write32(uint64_t addr, uint32_t value)
{
    uint64_t word = emp_model_mem_read(addr & ~7ull);
    int shift = (int)(addr & 4u) * 8;
    word = (word & ~(0xFFFFFFFFull << shift)) | ((uint64_t)value << shift);
    emp_model_mem_write(addr & ~7ull, word);
}

static void mem_write64(uint64_t addr, uint64_t value)
{
    emp_model_mem_write(addr, value);
}

// One line per 64-byte line, byte 63 first, as $readmemh reads a 512-bit word
static int dump_image(const char *path)
{
    FILE *f = fopen(path, "w");
    if (!f) {
        perror(path);
        return 1;
    }
    for (uint32_t line = 0; line < MEM_BYTES; line += LINE_BYTES) {
        for (int word = 7; word >= 0; word--) {
            fprintf(f, "%016llx", emp_model_mem_read(line + 8u * (uint32_t)word));
        }
        fputc('\n', f);
    }
    return fclose(f) != 0;
}

int main(int argc, char **argv)
{
    static const uint32_t lens[] = {3, 0, 1, 5, 4};
    const uint32_t num_bags = sizeof lens / sizeof lens[0];
    uint32_t num_indices = 0;
    unsigned long long cpl_addr, out_addr;
    unsigned int bag_bytes, bags, code, bag;

    if (argc != 2) {
        fprintf(stderr, "usage: %s OUTPUT_DIR\n", argv[0]);
        return 2;
    }
    char path[4096];
    emp_model_reset();

    // Memory outside the job's data is filled too, so a stray write shows
    for (uint32_t addr = 0; addr < MEM_BYTES; addr += 8) {
        mem_write64(addr, ((uint64_t)next_random() << 32) | next_random());
    }

    // BF16 rows of modest exponents, so sums stay finite
    for (uint32_t row = 0; row < TABLE_ROWS; row++) {
        for (uint32_t element = 0; element < DIM; element += 2) {
            uint32_t low = ((next_random() & 1u) << 15) | ((118u + next_random() % 16u) << 7) | (next_random() & 0x7Fu);
            uint32_t high = ((next_random() & 1u) << 15) | ((118u + next_random() % 16u) << 7) | (next_random() & 0x7Fu);
            mem_write32(TABLE_BASE + row * STRIDE + element * 2u, low | (high << 16));
        }
    }

    // Offsets and int32 indices
    for (uint32_t b = 0; b <= num_bags; b++) {
        mem_write32(OFFSET_BASE + 4u * b, num_indices);
        if (b < num_bags) {
            for (uint32_t i = 0; i < lens[b]; i++) {
                mem_write32(INDEX_BASE + 4u * (num_indices + i), next_random() % TABLE_ROWS);
            }
            num_indices += lens[b];
        }
    }

    // Descriptor in ring slot 0
    mem_write32(RING_BASE + 0, EMP_DESC_CTRL_SLOT(0) | EMP_DESC_CTRL_MODE(EMP_MODE_SUM));
    mem_write32(RING_BASE + 4, num_bags);
    mem_write32(RING_BASE + 8, num_indices);
    mem_write32(RING_BASE + 12, 0);
    mem_write64(RING_BASE + 16, INDEX_BASE);
    mem_write64(RING_BASE + 24, OFFSET_BASE);
    mem_write64(RING_BASE + 32, 0);
    mem_write64(RING_BASE + 40, OUT_BASE);
    mem_write64(RING_BASE + 48, COOKIE);
    mem_write64(RING_BASE + 56, 0);

    snprintf(path, sizeof path, "%s/mem_init.hex", argv[1]);
    if (dump_image(path)) {
        return 1;
    }

    snprintf(path, sizeof path, "%s/ops.hex", argv[1]);
    ops = fopen(path, "w");
    if (!ops) {
        perror(path);
        return 1;
    }

    // Identity and reset values
    apb_check(EMP_REG_ID);
    apb_check(EMP_DREG_TAG_MAX(0));
    apb_check(EMP_QREG_STATUS(0));

    // Domain 0, slot 0 and queue 0
    apb_write(EMP_WREG_BASE_LO(0, 0), WIN_BASE);
    apb_write(EMP_WREG_SIZE_LO(0, 0), WIN_SIZE);
    apb_write(EMP_SREG_BASE_LO(0, 0), TABLE_BASE);
    apb_write(EMP_SREG_ROWS(0, 0), TABLE_ROWS);
    apb_write(EMP_SREG_STRIDE(0, 0), STRIDE);
    apb_write(EMP_SREG_CFG(0, 0), EMP_SLOT_CFG_VALID | EMP_SLOT_CFG_FMT(EMP_FMT_BF16) | EMP_SLOT_CFG_DIM(DIM));
    apb_write(EMP_QREG_RING_LO(0), RING_BASE);
    apb_write(EMP_QREG_CPL_LO(0), CPL_BASE);
    apb_write(EMP_QREG_CFG(0), EMP_QCFG_LOG2_SIZE(LOG2_SIZE) | EMP_QCFG_DOMAIN(0));
    apb_write(EMP_QREG_IRQ_ENABLE(0), EMP_QIRQ_CPL | EMP_QIRQ_ERR);
    apb_write(EMP_QREG_CTRL(0), EMP_QCTRL_ENABLE);

    // A refused write, the slot is frozen now
    apb_write(EMP_SREG_ROWS(0, 0), 1);
    apb_check(EMP_SREG_ROWS(0, 0));

    // Doorbell, then the state the model leaves once the job has completed
    apb_write(EMP_QREG_TAIL(0), 1);
    write_op(OP_WAIT_IRQ, 0, 1, 0);
    apb_check(EMP_QREG_HEAD(0));
    apb_check(EMP_QREG_CPL_COUNT(0));
    apb_check(EMP_QREG_IRQ_STATUS(0));
    apb_check(EMP_QREG_STATUS(0));
    apb_check(EMP_REG_LOG_STATUS);
    apb_check(EMP_REG_IRQ_PENDING);
    while (op_count < MAX_OPS) {
        write_op(OP_END, 0, 0, 0);
    }
    if (fclose(ops) != 0) {
        return 1;
    }

    if (!emp_model_job(0, 0, &cpl_addr, &out_addr, &bag_bytes, &bags, &code, &bag) || code != EMP_CODE_OK ||
        bags != num_bags) {
        fprintf(stderr, "reference model did not complete the job\n");
        return 1;
    }

    snprintf(path, sizeof path, "%s/mem_expect.hex", argv[1]);
    return dump_image(path);
}
