#!/usr/bin/env python3
"""Cross-checks the C reference model against NumPy and ml_dtypes."""

import ctypes
import os
import re
import subprocess
import sys

import ml_dtypes
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "v1")
MODEL_SRC = os.path.join(ROOT, "dv", "model", "emp_model.c")
GROUPS = 64
JOBS_PER_GROUP = 6
SENTINEL = 0xA5

np.seterr(all="ignore")


def read_localparams(*names):
    """Numeric localparams of the full-size build (the EMP_REDUCED branch is skipped)."""
    values = {}
    number = re.compile(r"^(?:\d+)?'([hdb])([0-9a-fA-F]+)$")
    for name in names:
        with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
            text = re.sub(r"`ifdef\s+EMP_REDUCED\b.*?`else", "", handle.read(), flags=re.S)
        for match in re.finditer(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
            value = match.group(2).strip()
            literal = number.match(value.replace("_", ""))
            if literal:
                values[match.group(1)] = int(literal.group(2), {"h": 16, "d": 10, "b": 2}[literal.group(1)])
            elif value.isdigit():
                values[match.group(1)] = int(value)
            elif value in values:
                values[match.group(1)] = values[value]
    return values


P = read_localparams("emp_defs.vh", "emp_regmap.vh")


def fail(message):
    print("MISMATCH: " + message)
    sys.exit(1)


def build_model():
    os.makedirs(BUILD, exist_ok=True)
    library = os.path.join(BUILD, "emp_model.so")
    command = ["gcc", "-O1", "-ffp-contract=off", "-shared", "-fPIC", "-Wall", "-o", library, MODEL_SRC]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail("model build failed")
    return library


class Model:
    def __init__(self, path):
        lib = ctypes.CDLL(path)
        u64 = ctypes.c_ulonglong
        u32 = ctypes.c_uint
        lib.emp_model_reset.restype = None
        lib.emp_model_reset.argtypes = []
        lib.emp_model_mem_write.restype = None
        lib.emp_model_mem_write.argtypes = [u64, u64]
        lib.emp_model_mem_read.restype = u64
        lib.emp_model_mem_read.argtypes = [u64]
        lib.emp_model_set_read_error.restype = None
        lib.emp_model_set_read_error.argtypes = [u64, u64, u32]
        lib.emp_model_set_write_error.restype = None
        lib.emp_model_set_write_error.argtypes = [u64, u64, u32]
        lib.emp_model_apb_write.restype = ctypes.c_int
        lib.emp_model_apb_write.argtypes = [u32, u32, u32, u32]
        lib.emp_model_apb_read.restype = u32
        lib.emp_model_apb_read.argtypes = [u32]
        lib.emp_model_log_count.restype = ctypes.c_int
        lib.emp_model_log_count.argtypes = []
        lib.emp_model_log_get.restype = None
        lib.emp_model_log_get.argtypes = [ctypes.c_int, ctypes.POINTER(u32), ctypes.POINTER(u64), ctypes.POINTER(u64)]
        lib.emp_model_job.restype = ctypes.c_int
        lib.emp_model_job.argtypes = [u32, u32, ctypes.POINTER(u64), ctypes.POINTER(u64), ctypes.POINTER(u32),
                                      ctypes.POINTER(u32), ctypes.POINTER(u32), ctypes.POINTER(u32)]
        self.lib = lib

    def reset(self):
        self.lib.emp_model_reset()

    def write(self, addr, data):
        data = bytes(data)
        start = addr & ~7
        end = (addr + len(data) + 7) & ~7
        buffer = bytearray(end - start)
        if addr != start:
            buffer[0:8] = self.lib.emp_model_mem_read(start).to_bytes(8, "little")
        if addr + len(data) != end:
            buffer[-8:] = self.lib.emp_model_mem_read(end - 8).to_bytes(8, "little")
        buffer[addr - start:addr - start + len(data)] = data
        words = np.frombuffer(bytes(buffer), dtype="<u8")
        write_word = self.lib.emp_model_mem_write
        for i, word in enumerate(words.tolist()):
            write_word(start + 8 * i, word)

    def read(self, addr, length):
        start = addr & ~7
        end = (addr + length + 7) & ~7
        read_word = self.lib.emp_model_mem_read
        words = [read_word(a) for a in range(start, end, 8)]
        data = np.array(words, dtype="<u8").tobytes()
        return data[addr - start:addr - start + length]

    def set_read_error(self, base, size, resp):
        self.lib.emp_model_set_read_error(base, size, resp)

    def set_write_error(self, base, size, resp):
        self.lib.emp_model_set_write_error(base, size, resp)

    def apb_write(self, addr, data, strb=0xF, prot=1):
        return self.lib.emp_model_apb_write(addr, data & 0xFFFFFFFF, strb, prot)

    def apb_read(self, addr):
        return self.lib.emp_model_apb_read(addr)

    def log_count(self):
        return self.lib.emp_model_log_count()

    def log_get(self, idx):
        info = ctypes.c_uint()
        cookie = ctypes.c_ulonglong()
        detail = ctypes.c_ulonglong()
        self.lib.emp_model_log_get(idx, ctypes.byref(info), ctypes.byref(cookie), ctypes.byref(detail))
        return info.value, cookie.value, detail.value

    def job(self, queue, n):
        out64 = [ctypes.c_ulonglong() for _ in range(2)]
        out32 = [ctypes.c_uint() for _ in range(4)]
        found = self.lib.emp_model_job(queue, n, *[ctypes.byref(v) for v in out64 + out32])
        return found, tuple(v.value for v in out64 + out32)


# Register addresses
def dreg(domain, offset):
    return P["DOMAIN_BASE"] + domain * P["DOMAIN_STRIDE"] + offset


def wreg(domain, window, offset):
    return dreg(domain, P["DREG_WIN_BASE"] + window * P["DREG_WIN_STRIDE"] + offset)


def sreg(domain, slot, offset):
    return dreg(domain, P["DREG_SLOT_BASE"] + slot * P["DREG_SLOT_STRIDE"] + offset)


def qreg(queue, offset):
    return P["QUEUE_BASE"] + queue * P["QUEUE_STRIDE"] + offset


def expect_write(model, addr, data, refused, strb=0xF, prot=1):
    got = model.apb_write(addr, data, strb, prot)
    if got != refused:
        fail("APB write 0x%04x <- 0x%08x strb %x prot %d gave PSLVERR %d" % (addr, data, strb, prot, got))


def expect_read(model, addr, value):
    got = model.apb_read(addr)
    if got != value:
        fail("APB read 0x%04x gave 0x%08x, expected 0x%08x" % (addr, got, value))


# ---------------------------------------------------------------------------
# Register rules, directed

def check_registers(model):
    model.reset()
    expect_read(model, P["REG_ID"], P["ID_VALUE"])
    expect_read(model, dreg(3, P["DREG_WEIGHT"]), P["RESET_WEIGHT"])
    expect_read(model, dreg(3, P["DREG_TAG_MAX"]), P["RESET_TAG_MAX"])
    expect_read(model, dreg(3, P["DREG_LINE_MAX"]), P["RESET_LINE_MAX"])
    expect_read(model, dreg(3, P["DREG_WAY_MASK"]), P["RESET_WAY_MASK"])
    expect_write(model, 0x0004, 0, 1)
    expect_write(model, P["REG_ID"] + 1, 0, 1)
    expect_write(model, P["REG_ID"], 0, 1)

    # Privilege and strobes
    expect_write(model, dreg(2, P["DREG_WEIGHT"]), 7, 1, prot=0)
    expect_write(model, dreg(2, P["DREG_WEIGHT"]), 0x1234, 0)
    expect_read(model, dreg(2, P["DREG_WEIGHT"]), 0x34)
    expect_write(model, dreg(2, P["DREG_WEIGHT"]), 0, 1)
    expect_write(model, dreg(2, P["DREG_WEIGHT"]), 0x00, 0, strb=0x2)
    expect_read(model, dreg(2, P["DREG_WEIGHT"]), 0x34)

    # Quotas
    expect_write(model, dreg(1, P["DREG_TAG_MAX"]), 32, 1)
    expect_write(model, dreg(1, P["DREG_TAG_MAX"]), 257, 1)
    expect_write(model, dreg(1, P["DREG_TAG_MAX"]), 100, 0)
    expect_write(model, dreg(1, P["DREG_TAG_RSV"]), 101, 1)
    expect_write(model, dreg(1, P["DREG_TAG_RSV"]), 100, 0)
    expect_write(model, dreg(1, P["DREG_TAG_MAX"]), 99, 1)
    expect_write(model, dreg(2, P["DREG_TAG_RSV"]), 124, 1)
    expect_write(model, dreg(2, P["DREG_TAG_RSV"]), 123, 0)
    expect_write(model, dreg(4, P["DREG_LINE_MAX"]), 513, 1)
    expect_write(model, dreg(4, P["DREG_LINE_RSV"]), 480, 1)
    expect_write(model, dreg(4, P["DREG_LINE_RSV"]), 479, 0)
    expect_write(model, dreg(5, P["DREG_LINE_RSV"]), 1, 1)

    # Windows and slots
    expect_write(model, wreg(0, 1, P["WREG_BASE_LO"]), 0x20, 1)
    expect_write(model, wreg(0, 1, P["WREG_BASE_HI"]), 0xFFFF, 0)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_HI"]), 0x0001, 0)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_LO"]), 0x40, 1)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_HI"]), 0x0002, 1)
    expect_write(model, wreg(0, 1, P["WREG_BASE_LO"]), 0xFFFFFFC0, 1)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_HI"]), 0, 0)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_LO"]), 0x40, 0)
    expect_write(model, wreg(0, 1, P["WREG_BASE_LO"]), 0xFFFFFFC0, 0)
    expect_write(model, wreg(0, 1, P["WREG_SIZE_LO"]), 0x80, 1)
    expect_write(model, sreg(0, 2, P["SREG_STRIDE"]), 6, 1)
    expect_write(model, sreg(0, 2, P["SREG_CFG"]), (1 << P["SLOT_CFG_VALID_BIT"]) | 64, 1)
    expect_write(model, sreg(0, 2, P["SREG_ROWS"]), 10, 0)
    expect_write(model, sreg(0, 2, P["SREG_STRIDE"]), 72, 0)
    for dim, refused in ((0, 1), (4, 1), (12, 1), (8, 0), (520, 1), (512, 0)):
        expect_write(model, sreg(0, 2, P["SREG_CFG"]), (1 << P["SLOT_CFG_VALID_BIT"]) | dim, refused)
    expect_read(model, sreg(0, 2, P["SREG_CFG"]), (1 << P["SLOT_CFG_VALID_BIT"]) | 512)

    # Queue enable rules and freezing
    q = 5
    expect_write(model, wreg(6, 0, P["WREG_BASE_LO"]), 0x10000, 0)
    expect_write(model, wreg(6, 0, P["WREG_SIZE_LO"]), 0x10000, 0)
    expect_write(model, qreg(q, P["QREG_RING_LO"]), 0x10010, 1)
    expect_write(model, qreg(q, P["QREG_RING_LO"]), 0x10000, 0)
    expect_write(model, qreg(q, P["QREG_CPL_LO"]), 0x1FE00, 0)
    expect_write(model, qreg(q, P["QREG_CFG"]), (6 << P["QCFG_DOMAIN_LSB"]) | 0, 0)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1, 1)
    expect_write(model, qreg(q, P["QREG_CFG"]), (6 << P["QCFG_DOMAIN_LSB"]) | 6, 0)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1, 1)
    expect_write(model, qreg(q, P["QREG_CFG"]), (6 << P["QCFG_DOMAIN_LSB"]) | 5, 0)
    expect_write(model, qreg(q, P["QREG_TAIL"]), 31, 0, prot=0)
    expect_write(model, qreg(q, P["QREG_TAIL"]), 32, 1, prot=0)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1, 1, prot=0)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1, 0)
    expect_read(model, qreg(q, P["QREG_TAIL"]), 0)
    expect_write(model, qreg(q, P["QREG_CFG"]), 5, 1)
    expect_write(model, qreg(q, P["QREG_RING_HI"]), 0, 1)
    expect_write(model, dreg(6, P["DREG_WEIGHT"]), 9, 0)
    expect_write(model, dreg(6, P["DREG_WAY_MASK"]), 3, 1)
    expect_write(model, sreg(6, 0, P["SREG_ROWS"]), 3, 1)
    expect_write(model, dreg(5, P["DREG_WAY_MASK"]), 3, 0)
    expect_write(model, qreg(q, P["QREG_HEAD"]), 0, 1)
    expect_write(model, qreg(q, P["QREG_IRQ_ENABLE"]), 0xFF, 0, prot=0)
    expect_read(model, qreg(q, P["QREG_IRQ_ENABLE"]), 7)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1 << P["QCTRL_ABORT_BIT"], 0)
    expect_read(model, qreg(q, P["QREG_CTRL"]), 0)
    expect_read(model, qreg(q, P["QREG_IRQ_STATUS"]), 1 << P["QIRQ_ABORT_BIT"])
    expect_read(model, P["REG_IRQ_PENDING"], 1 << q)
    expect_write(model, qreg(q, P["QREG_IRQ_STATUS"]), 0xFF, 0, strb=0x2, prot=0)
    expect_read(model, qreg(q, P["QREG_IRQ_STATUS"]), 1 << P["QIRQ_ABORT_BIT"])
    expect_write(model, qreg(q, P["QREG_IRQ_STATUS"]), 0xFF, 0, prot=0)
    expect_read(model, P["REG_IRQ_PENDING"], 0)
    expect_write(model, dreg(6, P["DREG_WAY_MASK"]), 3, 0)
    expect_write(model, qreg(q, P["QREG_CPL_LO"]), 0x1FE40, 0)
    expect_write(model, qreg(q, P["QREG_CTRL"]), 1, 1)
    expect_write(model, P["REG_LOG_CTRL"], 3, 0, prot=0)
    expect_read(model, P["REG_LOG_CTRL"], 0)
    return 1


# ---------------------------------------------------------------------------
# Independent NumPy reference

def sign_extend(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & ((1 << 64) - 1)


def canonical(bits):
    bits = bits.copy()
    nan = (bits & 0x7F800000) == 0x7F800000
    nan &= (bits & 0x007FFFFF) != 0
    bits[nan] = P["FP32_QNAN"]
    return bits


def row_bytes_of(fmt, dim):
    return {P["FMT_FP32"]: 4 * dim, P["FMT_FP16"]: 2 * dim, P["FMT_BF16"]: 2 * dim, P["FMT_INT8"]: dim + 8}[fmt]


def widen_row(region, offset, fmt, dim):
    raw = region[offset:offset + row_bytes_of(fmt, dim)]
    if fmt == P["FMT_FP32"]:
        return np.frombuffer(raw, dtype="<f4").astype(np.float32)
    if fmt == P["FMT_FP16"]:
        return np.frombuffer(raw, dtype="<f2").astype(np.float32)
    if fmt == P["FMT_BF16"]:
        return np.frombuffer(raw, dtype="<u2").view(ml_dtypes.bfloat16).astype(np.float32)
    q = np.frombuffer(raw[:dim], dtype=np.int8).astype(np.float32)
    scale = np.frombuffer(raw[dim:dim + 4], dtype="<f4")[0]
    bias = np.frombuffer(raw[dim + 4:dim + 8], dtype="<f4")[0]
    return (q * scale) + bias


def ordered_key(bits):
    bits = bits.astype(np.uint64)
    negative = (bits >> 31) & 1
    return np.where(negative == 1, 0xFFFFFFFF - bits, bits + 0x80000000)


def pool(rows, weights, mode, dim):
    length = len(rows)
    if length == 0:
        return np.zeros(dim, dtype=np.uint32)
    values = [np.asarray(r, dtype=np.float32) for r in rows]
    if mode == P["MODE_MAX"]:
        bits = np.stack([v.view(np.uint32) for v in values])
        any_nan = np.isnan(np.stack(values)).any(axis=0)
        keys = ordered_key(bits)
        keys[np.isnan(np.stack(values))] = 0
        best = bits[np.argmax(keys, axis=0), np.arange(dim)]
        best = np.where(any_nan, P["FP32_QNAN"], best).astype(np.uint32)
        return best
    if mode == P["MODE_WSUM"]:
        values = [np.float32(w) * v for w, v in zip(weights, values)]
    partials = [np.zeros(dim, dtype=np.float32) for _ in range(P["PARTIALS"])]
    for position, value in enumerate(values):
        k = position % P["PARTIALS"]
        partials[k] = partials[k] + value
    result = (partials[0] + partials[1]) + (partials[2] + partials[3])
    if mode == P["MODE_MEAN"]:
        result = result * (np.float32(1.0) / np.float32(length))
    return canonical(result.view(np.uint32))


def output_bytes(result_bits, out_bf16):
    if out_bf16:
        narrow = result_bits.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16).copy()
        narrow[np.isnan(result_bits.view(np.float32))] = P["BF16_QNAN"]
        return narrow.astype("<u2").tobytes()
    return result_bits.astype("<u4").tobytes()


def reference(job, table):
    """Code, bag, detail and the pooled bytes of every written bag."""
    isize = 8 if job["idx64"] else 4
    osize = 8 if job["off64"] else 4
    outputs = []
    for b in range(job["num_bags"]):
        lo = sign_extend(job["offsets"][b], 8 * osize)
        hi = sign_extend(job["offsets"][b + 1], 8 * osize)
        if lo > hi or hi > job["num_indices"]:
            return P["CODE_BAD_OFFSETS"], b, b, outputs
        rows = []
        weights = []
        for j in range(lo, hi):
            index = sign_extend(job["indices"][j], 8 * isize)
            out_of_bounds = index >= table["rows"]
            if out_of_bounds and table["oob_fault"]:
                return P["CODE_INDEX_OOB"], b, index, outputs
            if out_of_bounds:
                rows.append(np.zeros(table["dim"], dtype=np.float32))
            else:
                rows.append(widen_row(table["region"], index * table["stride"], table["format"], table["dim"]))
            weights.append(job["weights"][j] if job["mode"] == P["MODE_WSUM"] else None)
        outputs.append(output_bytes(pool(rows, weights, job["mode"], table["dim"]), job["out_bf16"]))
    return P["CODE_OK"], job["num_bags"], 0, outputs


# ---------------------------------------------------------------------------
# Random stimulus

FP32_SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00123,
                 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00400000]
FP16_SPECIALS = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x0001, 0x83FF, 0x0400, 0x7BFF, 0xFBFF]
BF16_SPECIALS = [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0x0001, 0x807F, 0x0080, 0x7F7F, 0xFF7F]


def random_floats(rng, count, exponent):
    values = rng.standard_normal(count) * np.exp2(rng.integers(-6, 7, size=count) + exponent)
    return values


def sprinkle(rng, bits, specials, rate):
    mask = rng.random(bits.size) < rate
    bits[mask] = rng.choice(np.array(specials, dtype=bits.dtype), size=int(mask.sum()))
    return bits


def make_table(rng, group):
    fmt = [P["FMT_FP32"], P["FMT_FP16"], P["FMT_BF16"], P["FMT_INT8"]][group % 4]
    dim = int(rng.choice([8, 16, 512, int(rng.integers(1, 65)) * 8, int(rng.integers(1, 65)) * 8]))
    row_bytes = row_bytes_of(fmt, dim)
    choice = rng.random()
    if choice < 0.15:
        stride = max(4, (row_bytes // 2) & ~3)
    elif choice < 0.3:
        stride = 72 if row_bytes <= 72 else row_bytes + 8
    else:
        stride = ((row_bytes + 3) & ~3) + 4 * int(rng.integers(0, 20))
    rows = int(rng.integers(8, 97 if row_bytes > 1024 else 161))
    special = rng.random() < 0.25
    exponent = int(rng.choice([0, 0, 0, -20, 20, -130, 110] if fmt == P["FMT_FP32"] else [0, 0, -4, 4]))
    if fmt == P["FMT_BF16"]:
        exponent = int(rng.choice([0, 0, -20, 20, -130, 110]))
    size = (rows - 1) * stride + row_bytes
    size = (size + 7) & ~7

    if fmt == P["FMT_FP32"]:
        bits = random_floats(rng, size // 4, exponent).astype(np.float32).view(np.uint32).copy()
        if special:
            sprinkle(rng, bits, FP32_SPECIALS, 0.01)
        region = bytearray(bits.astype("<u4").tobytes())
    elif fmt == P["FMT_FP16"]:
        bits = random_floats(rng, size // 2, exponent).astype(np.float16).view(np.uint16).copy()
        if special:
            sprinkle(rng, bits, FP16_SPECIALS, 0.01)
        region = bytearray(bits.astype("<u2").tobytes())
    elif fmt == P["FMT_BF16"]:
        values = random_floats(rng, size // 2, exponent).astype(np.float32)
        bits = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
        if special:
            sprinkle(rng, bits, BF16_SPECIALS, 0.01)
        region = bytearray(bits.astype("<u2").tobytes())
    else:
        region = bytearray(rng.integers(0, 256, size=size, dtype=np.uint8).tobytes())
        for r in range(rows):
            scale = np.float32(rng.standard_normal() * 2.0 ** int(rng.integers(-12, 2)))
            bias = np.float32(rng.standard_normal() * 2.0 ** int(rng.integers(-4, 4)))
            scale_bits = int(np.array([scale]).view(np.uint32)[0])
            bias_bits = int(np.array([bias]).view(np.uint32)[0])
            if special and rng.random() < 0.05:
                scale_bits = int(rng.choice(FP32_SPECIALS))
            if special and rng.random() < 0.05:
                bias_bits = int(rng.choice(FP32_SPECIALS))
            at = r * stride + dim
            region[at:at + 4] = scale_bits.to_bytes(4, "little")
            region[at + 4:at + 8] = bias_bits.to_bytes(4, "little")
    return {"format": fmt, "dim": dim, "stride": stride, "rows": rows, "region": bytes(region),
            "special": special, "oob_fault": rng.random() < 0.3}


def make_job(rng, table):
    job = {"mode": int(rng.integers(0, 4)), "idx64": int(rng.integers(0, 2)), "off64": int(rng.integers(0, 2)),
           "out_bf16": int(rng.integers(0, 2)), "cookie": int(rng.integers(0, 1 << 63)) * 2 + 1}
    num_bags = int(rng.integers(1, 9))
    lengths = []
    for _ in range(num_bags):
        pick = rng.random()
        lengths.append(0 if pick < 0.1 else 1 if pick < 0.25 else int(rng.integers(2, 41)))
    start = int(rng.integers(0, 5))
    offsets = [start]
    for length in lengths:
        offsets.append(offsets[-1] + length)
    num_indices = offsets[-1] + int(rng.integers(0, 3))
    rows = table["rows"]
    indices = [int(v) for v in rng.integers(0, rows, size=num_indices)]
    ibits = 64 if job["idx64"] else 32

    # Out-of-bounds indices, read as zero rows or taken as faults
    if (not table["oob_fault"] and rng.random() < 0.5) or (table["oob_fault"] and rng.random() < 0.25):
        bad = [rows, rows + 1, rows + int(rng.integers(0, 1000)), (1 << ibits) - 1, 1 << (ibits - 1),
               (1 << 31) + 5, (1 << 32) + 3 if ibits == 64 else rows]
        for _ in range(int(rng.integers(1, 4 if table["oob_fault"] else 8))):
            if num_indices:
                indices[int(rng.integers(0, num_indices))] = int(rng.choice(bad)) & ((1 << ibits) - 1)

    # Broken offsets now and then
    obits = 64 if job["off64"] else 32
    if rng.random() < 0.05:
        b = int(rng.integers(0, num_bags))
        if rng.random() < 0.5:
            offsets[b + 1] = num_indices + 1
        else:
            offsets[b] = (offsets[b + 1] + 1) if rng.random() < 0.5 else (1 << obits) - 1
    offsets = [o & ((1 << obits) - 1) for o in offsets]

    weights_bits = random_floats(rng, num_indices, 0).astype(np.float32).view(np.uint32).copy()
    if table["special"]:
        sprinkle(rng, weights_bits, FP32_SPECIALS, 0.02)
    job.update({"num_bags": num_bags, "num_indices": num_indices, "offsets": offsets, "indices": indices,
                "weights": weights_bits.view(np.float32)})
    return job


# ---------------------------------------------------------------------------
# Driving the model

class Layout:
    """Bump allocator inside a domain's window."""

    def __init__(self, base, size):
        self.base = base
        self.limit = base + size
        self.next = base

    def take(self, size, align, rng):
        addr = (self.next + 63) & ~63
        addr += align * int(rng.integers(0, 64 // align))
        self.next = addr + size + 64
        if self.next > self.limit:
            fail("test layout ran out of window space")
        return addr


def descriptor(job, slot, addrs):
    ctrl = (slot << P["DESC_CTRL_SLOT_LSB"]) | (job["mode"] << P["DESC_CTRL_MODE_LSB"])
    ctrl |= (job["idx64"] << P["DESC_CTRL_IDX64_BIT"]) | (job["off64"] << P["DESC_CTRL_OFF64_BIT"])
    ctrl |= job["out_bf16"] << P["DESC_CTRL_OUTBF_BIT"]
    data = bytearray(P["DESC_BYTES"])
    data[P["DESC_CTRL_OFS"]:P["DESC_CTRL_OFS"] + 4] = ctrl.to_bytes(4, "little")
    data[P["DESC_NUM_BAGS_OFS"]:P["DESC_NUM_BAGS_OFS"] + 4] = job["num_bags"].to_bytes(4, "little")
    data[P["DESC_NUM_IDX_OFS"]:P["DESC_NUM_IDX_OFS"] + 4] = job["num_indices"].to_bytes(4, "little")
    for name, offset in (("index", "DESC_INDEX_OFS"), ("offset", "DESC_OFFSET_OFS"),
                         ("weight", "DESC_WEIGHT_OFS"), ("out", "DESC_OUT_OFS")):
        data[P[offset]:P[offset] + 8] = addrs[name].to_bytes(8, "little")
    data[P["DESC_COOKIE_OFS"]:P["DESC_COOKIE_OFS"] + 8] = job["cookie"].to_bytes(8, "little")
    return bytes(data)


def configure_group(model, rng, group, table):
    domain = int(rng.integers(0, P["NUM_DOMAINS"]))
    queue = int(rng.integers(0, P["NUM_QUEUES"]))
    slot = int(rng.integers(0, P["SLOTS_PER_DOMAIN"]))
    log2 = int(rng.integers(2, 5))
    window = int(rng.integers(0, 2))
    win_base = ((0x100 + domain) << 32) | (group << 24)
    win_size = 1 << 24
    table_base = ((0x200 + domain) << 32) | (slot << 28) | (group << 20)

    for q in range(P["NUM_QUEUES"]):
        expect_write(model, qreg(q, P["QREG_CTRL"]), 0, 0)
    for w in range(2):
        base = win_base if w == window else 0
        size = win_size if w == window else 0
        expect_write(model, wreg(domain, w, P["WREG_SIZE_LO"]), 0, 0)
        expect_write(model, wreg(domain, w, P["WREG_SIZE_HI"]), 0, 0)
        expect_write(model, wreg(domain, w, P["WREG_BASE_LO"]), base & 0xFFFFFFFF, 0)
        expect_write(model, wreg(domain, w, P["WREG_BASE_HI"]), base >> 32, 0)
        expect_write(model, wreg(domain, w, P["WREG_SIZE_LO"]), size & 0xFFFFFFFF, 0)
        expect_write(model, wreg(domain, w, P["WREG_SIZE_HI"]), size >> 32, 0)
    expect_write(model, sreg(domain, slot, P["SREG_BASE_LO"]), table_base & 0xFFFFFFFF, 0)
    expect_write(model, sreg(domain, slot, P["SREG_BASE_HI"]), table_base >> 32, 0)
    expect_write(model, sreg(domain, slot, P["SREG_ROWS"]), table["rows"], 0)
    expect_write(model, sreg(domain, slot, P["SREG_STRIDE"]), table["stride"], 0)
    slot_cfg = (1 << P["SLOT_CFG_VALID_BIT"]) | (table["format"] << P["SLOT_CFG_FMT_LSB"]) | table["dim"]
    expect_write(model, sreg(domain, slot, P["SREG_CFG"]), slot_cfg, 0)
    model.write(table_base, table["region"])

    ring = win_base
    cpl = win_base + (P["DESC_BYTES"] << log2)
    cfg = log2 | (domain << P["QCFG_DOMAIN_LSB"]) | (int(table["oob_fault"]) << P["QCFG_OOB_FAULT_BIT"])
    expect_write(model, qreg(queue, P["QREG_RING_LO"]), ring & 0xFFFFFFFF, 0)
    expect_write(model, qreg(queue, P["QREG_RING_HI"]), ring >> 32, 0)
    expect_write(model, qreg(queue, P["QREG_CPL_LO"]), cpl & 0xFFFFFFFF, 0)
    expect_write(model, qreg(queue, P["QREG_CPL_HI"]), cpl >> 32, 0)
    expect_write(model, qreg(queue, P["QREG_CFG"]), cfg, 0)
    expect_write(model, qreg(queue, P["QREG_IRQ_ENABLE"]), 0x7, 0, prot=0)
    expect_write(model, qreg(queue, P["QREG_CTRL"]), 1, 0)
    layout = Layout(cpl + (P["CPL_BYTES"] << log2), win_size - (P["CPL_BYTES"] + P["DESC_BYTES"] << log2))
    return {"queue": queue, "slot": slot, "ring": ring, "cpl": cpl, "size": 1 << log2, "layout": layout}


def place_job(model, rng, setup, table, job):
    layout = setup["layout"]
    isize = 8 if job["idx64"] else 4
    osize = 8 if job["off64"] else 4
    out_bytes = 2 if job["out_bf16"] else 4
    bag_bytes = table["dim"] * out_bytes
    addrs = {
        "offset": layout.take(osize * (job["num_bags"] + 1), osize, rng),
        "index": layout.take(isize * job["num_indices"], isize, rng),
        "weight": layout.take(4 * job["num_indices"], 4, rng),
        "out": layout.take(bag_bytes * job["num_bags"] + 64, 16, rng),
    }
    model.write(addrs["offset"], b"".join(o.to_bytes(osize, "little") for o in job["offsets"]))
    if job["num_indices"]:
        model.write(addrs["index"], b"".join(i.to_bytes(isize, "little") for i in job["indices"]))
        model.write(addrs["weight"], job["weights"].astype("<f4").tobytes())
    model.write(addrs["out"], bytes([SENTINEL]) * (bag_bytes * job["num_bags"] + 64))
    job["addrs"] = addrs
    job["bag_bytes"] = bag_bytes


def check_job(model, setup, table, job, number, ring_index):
    queue = setup["queue"]
    code, bag, detail, outputs = reference(job, table)
    what = "queue %d job %d (format %d dim %d mode %d)" % (queue, number, table["format"], table["dim"], job["mode"])

    # Output bytes, including the untouched bags and the guard after them
    out = job["addrs"]["out"]
    total = job["bag_bytes"] * job["num_bags"] + 64
    got = model.read(out, total)
    want = b"".join(outputs)
    want += bytes([SENTINEL]) * (total - len(want))
    if got != want:
        first = next(i for i in range(total) if got[i] != want[i])
        fail("%s: output byte %d (bag %d) is 0x%02x, expected 0x%02x" %
             (what, first, first // job["bag_bytes"], got[first], want[first]))

    # Completion record
    phase = 1 - (number // setup["size"]) % 2
    record = model.read(setup["cpl"] + P["CPL_BYTES"] * ring_index, P["CPL_BYTES"])
    want_record = (job["cookie"].to_bytes(8, "little") + (code | (phase << 31)).to_bytes(4, "little") +
                   bag.to_bytes(4, "little"))
    if record != want_record:
        fail("%s: completion record %s, expected %s" % (what, record.hex(), want_record.hex()))

    found, fields = model.job(queue, number)
    cpl_addr = setup["cpl"] + P["CPL_BYTES"] * ring_index
    if not found or fields != (cpl_addr, out, job["bag_bytes"], job["num_bags"], code, bag):
        fail("%s: job summary %s" % (what, fields))

    entry = (code | (queue << 8), job["cookie"], detail) if code != P["CODE_OK"] else None
    return code, entry


def check_log(model, entries, what):
    if model.log_count() != len(entries):
        fail("%s: log holds %d entries, expected %d" % (what, model.log_count(), len(entries)))
    for i, entry in enumerate(entries):
        if model.log_get(i) != entry:
            fail("%s: log entry %d is %s, expected %s" % (what, i, model.log_get(i), entry))
    if entries:
        info, cookie, detail = entries[0]
        expect_read(model, P["REG_LOG_STATUS"], len(entries))
        expect_read(model, P["REG_LOG_INFO"], info)
        expect_read(model, P["REG_LOG_COOKIE_LO"], cookie & 0xFFFFFFFF)
        expect_read(model, P["REG_LOG_COOKIE_HI"], cookie >> 32)
        expect_read(model, P["REG_LOG_DETAIL_LO"], detail & 0xFFFFFFFF)
        expect_read(model, P["REG_LOG_DETAIL_HI"], detail >> 32)
    for _ in entries:
        expect_write(model, P["REG_LOG_CTRL"], 1 << P["LOG_CTRL_POP_BIT"], 0, prot=0)
    expect_read(model, P["REG_LOG_STATUS"], 0)


def run_groups(model, seed):
    rng = np.random.default_rng(seed)
    checked = 0
    codes = {}
    model.reset()
    for group in range(GROUPS):
        table = make_table(rng, group)
        setup = configure_group(model, rng, group, table)
        queue = setup["queue"]
        number = 0
        cpl_count = model.apb_read(qreg(queue, P["QREG_CPL_COUNT"]))
        while number < JOBS_PER_GROUP:
            batch = min(int(rng.integers(1, 4)), setup["size"] - 1, JOBS_PER_GROUP - number)
            jobs = []
            for k in range(batch):
                job = make_job(rng, table)
                place_job(model, rng, setup, table, job)
                ring_index = (number + k) % setup["size"]
                model.write(setup["ring"] + P["DESC_BYTES"] * ring_index,
                            descriptor(job, setup["slot"], job["addrs"]))
                jobs.append((job, number + k, ring_index))
            tail = (number + batch) % setup["size"]
            expect_write(model, qreg(queue, P["QREG_TAIL"]), tail, 0, prot=0)
            expect_read(model, qreg(queue, P["QREG_HEAD"]), tail)
            cpl_count += batch
            expect_read(model, qreg(queue, P["QREG_CPL_COUNT"]), cpl_count & 0xFFFFFFFF)
            any_error = False
            entries = []
            for job, n, ring_index in jobs:
                code, entry = check_job(model, setup, table, job, n, ring_index)
                any_error |= code != P["CODE_OK"]
                codes[code] = codes.get(code, 0) + 1
                checked += 1
                if entry:
                    entries.append(entry)
            check_log(model, entries, "queue %d jobs %d.." % (queue, number))
            irq = 1 << P["QIRQ_CPL_BIT"]
            if any_error:
                irq |= 1 << P["QIRQ_ERR_BIT"]
            expect_read(model, qreg(queue, P["QREG_IRQ_STATUS"]), irq)
            expect_read(model, P["REG_IRQ_PENDING"], 1 << queue)
            expect_write(model, qreg(queue, P["QREG_IRQ_STATUS"]), irq, 0, prot=0)
            expect_read(model, P["REG_IRQ_PENDING"], 0)
            number += batch
    return checked, codes


# ---------------------------------------------------------------------------
# Faults, descriptor errors and the log, directed

class ErrorBench:
    WIN = 0x100000
    WIN_SIZE = 0x100000
    RING = 0x100000
    CPL = 0x100800
    OFFSETS = 0x110000
    INDICES = 0x110FF8
    WEIGHTS = 0x112000
    OUT = 0x113000
    TABLE = 0x800000
    ROWS = 32
    DIM = 16

    def __init__(self, model):
        self.model = model
        self.number = 0
        self.cpl_count = 0
        model.reset()
        expect_write(model, wreg(0, 0, P["WREG_BASE_LO"]), self.WIN, 0)
        expect_write(model, wreg(0, 0, P["WREG_SIZE_LO"]), self.WIN_SIZE, 0)
        expect_write(model, sreg(0, 0, P["SREG_BASE_LO"]), self.TABLE, 0)
        expect_write(model, sreg(0, 0, P["SREG_ROWS"]), self.ROWS, 0)
        expect_write(model, sreg(0, 0, P["SREG_STRIDE"]), 4 * self.DIM, 0)
        expect_write(model, sreg(0, 0, P["SREG_CFG"]), (1 << P["SLOT_CFG_VALID_BIT"]) | self.DIM, 0)
        self.rows = [np.arange(self.DIM, dtype=np.float32) / np.float32(16) + np.float32(r) for r in range(self.ROWS)]
        model.write(self.TABLE, b"".join(r.astype("<f4").tobytes() for r in self.rows))
        model.write(self.OFFSETS, b"".join(v.to_bytes(4, "little") for v in (0, 2, 4, 6)))
        model.write(self.INDICES, b"".join(v.to_bytes(4, "little") for v in (1, 2, 3, 4, 5, 6)))
        model.write(self.WEIGHTS, np.full(6, 2.0, dtype="<f4").tobytes())
        self.enable(oob_fault=True)

    def enable(self, oob_fault):
        cfg = 5 | (int(oob_fault) << P["QCFG_OOB_FAULT_BIT"])
        expect_write(self.model, qreg(0, P["QREG_CTRL"]), 0, 0)
        expect_write(self.model, qreg(0, P["QREG_RING_LO"]), self.RING, 0)
        expect_write(self.model, qreg(0, P["QREG_CPL_LO"]), self.CPL, 0)
        expect_write(self.model, qreg(0, P["QREG_CFG"]), cfg, 0)
        expect_write(self.model, qreg(0, P["QREG_CTRL"]), 1, 0)
        self.number = 0

    def bag(self, *rows):
        partials = [np.zeros(self.DIM, dtype=np.float32) for _ in range(4)]
        for position, row in enumerate(rows):
            partials[position % 4] = partials[position % 4] + self.rows[row]
        return ((partials[0] + partials[1]) + (partials[2] + partials[3])).astype("<f4").tobytes()

    def post(self, ctrl=0, num_bags=3, num_indices=6, out=OUT, cookie=0x1122334455667788, raw=()):
        desc = bytearray(P["DESC_BYTES"])
        desc[0:4] = ctrl.to_bytes(4, "little")
        desc[4:8] = num_bags.to_bytes(4, "little")
        desc[8:12] = num_indices.to_bytes(4, "little")
        desc[16:24] = self.INDICES.to_bytes(8, "little")
        desc[24:32] = self.OFFSETS.to_bytes(8, "little")
        desc[32:40] = self.WEIGHTS.to_bytes(8, "little")
        desc[40:48] = out.to_bytes(8, "little")
        desc[48:56] = cookie.to_bytes(8, "little")
        for offset, value in raw:
            desc[offset:offset + 8] = value.to_bytes(8, "little")
        index = self.number % 32
        self.desc_addr = self.RING + P["DESC_BYTES"] * index
        self.cpl_addr = self.CPL + P["CPL_BYTES"] * index
        self.model.write(self.desc_addr, desc)
        self.model.write(out & ~15, bytes([SENTINEL]) * 256)
        self.model.write(self.cpl_addr, bytes(P["CPL_BYTES"]))
        self.number += 1
        expect_write(self.model, qreg(0, P["QREG_TAIL"]), self.number % 32, 0, prot=0)
        self.cpl_count += 1
        expect_read(self.model, qreg(0, P["QREG_CPL_COUNT"]), self.cpl_count)

    def expect(self, what, code, bag, detail, cookie=0x1122334455667788, bags=None, record=True, extra_log=()):
        record_bytes = self.model.read(self.cpl_addr, P["CPL_BYTES"])
        want = cookie.to_bytes(8, "little") + (code | (1 << 31)).to_bytes(4, "little") + bag.to_bytes(4, "little")
        if not record:
            want = bytes(P["CPL_BYTES"])
        if record_bytes != want:
            fail("%s: record %s, expected %s" % (what, record_bytes.hex(), want.hex()))
        entries = [(code, cookie, detail)] if code else []
        entries += list(extra_log)
        check_log(self.model, entries, what)
        irq = (1 << P["QIRQ_CPL_BIT"]) | ((1 << P["QIRQ_ERR_BIT"]) if entries else 0)
        expect_read(self.model, qreg(0, P["QREG_IRQ_STATUS"]), irq)
        expect_write(self.model, qreg(0, P["QREG_IRQ_STATUS"]), 0x7, 0, prot=0)
        if bags is not None:
            got = self.model.read(self.OUT, 4 * self.DIM * 3 + 16)
            want_out = b"".join(b if b is not None else bytes([SENTINEL]) * (4 * self.DIM) for b in bags)
            want_out += bytes([SENTINEL]) * 16
            if got != want_out:
                fail("%s: output differs" % what)


def check_errors(model):
    bench = ErrorBench(model)
    ok_bags = [bench.bag(1, 2), bench.bag(3, 4), bench.bag(5, 6)]

    def desc():
        return bench.desc_addr

    def row(r):
        return ErrorBench.TABLE + 4 * ErrorBench.DIM * r

    bench.post()
    bench.expect("plain job", P["CODE_OK"], 3, 0, bags=ok_bags)

    # Descriptor checks and their order
    bench.post(ctrl=1)
    bench.expect("bad slot", P["CODE_BAD_SLOT"], 0, desc())
    bench.post(ctrl=1 | (1 << 2), out=ErrorBench.OUT + 8)
    bench.expect("bad slot before bad field", P["CODE_BAD_SLOT"], 0, desc())
    bench.post(ctrl=1 << 2, num_bags=0, out=ErrorBench.OUT + 8)
    bench.expect("reserved control bit", P["CODE_BAD_FIELD"], 0, desc())
    bench.post(raw=[(56, 1 << 40)])
    bench.expect("reserved descriptor word", P["CODE_BAD_FIELD"], 0, desc())
    bench.post(ctrl=P["MODE_WSUM"] << 4, raw=[(32, ErrorBench.WEIGHTS | (1 << 48))])
    bench.expect("weight address above 48 bits", P["CODE_BAD_FIELD"], 0, desc())
    bench.post(raw=[(32, ErrorBench.WEIGHTS | (1 << 48))])
    bench.expect("weight address unused outside weighted sum", P["CODE_OK"], 3, 0, bags=ok_bags)
    bench.post(num_bags=0, out=ErrorBench.OUT + 8)
    bench.expect("zero bags", P["CODE_BAD_COUNT"], 0, desc())
    bench.post(num_indices=1 << 24)
    bench.expect("too many indices", P["CODE_BAD_COUNT"], 0, desc())
    bench.post(out=ErrorBench.OUT + 8)
    bench.expect("output alignment", P["CODE_BAD_ALIGN"], 0, desc())
    bench.post(out=ErrorBench.WIN + ErrorBench.WIN_SIZE - 4 * ErrorBench.DIM * 3 + 16)
    bench.expect("output past the window", P["CODE_BAD_RANGE"], 0, desc())

    # Descriptor read error
    model.set_read_error(ErrorBench.RING + P["DESC_BYTES"] * (bench.number % 32), 64, 2)
    bench.post()
    bench.expect("descriptor read", P["CODE_DESC_READ"], 0, desc(), cookie=0)
    model.set_read_error(0, 1 << 48, 0)

    # Faults by position
    model.set_read_error(row(4), 64, 2)
    bench.post()
    bench.expect("row read", P["CODE_ROW_READ"], 1, row(4), bags=[ok_bags[0], None, None])
    index_line = 0x111000
    model.set_read_error(index_line, 64, 3)
    bench.post()
    bench.expect("index read on bag 1", P["CODE_ARRAY_READ"], 1, index_line, bags=[ok_bags[0], None, None])
    model.set_read_error(row(1), 4, 2)
    bench.post()
    bench.expect("row read before index read", P["CODE_ROW_READ"], 0, row(1), bags=[None, None, None])
    model.set_read_error(0, 1 << 48, 0)

    model.write(ErrorBench.INDICES + 4 * 3, (40).to_bytes(4, "little"))
    model.set_read_error(row(5), 64, 2)
    bench.post()
    bench.expect("out-of-bounds index first", P["CODE_INDEX_OOB"], 1, 40, bags=[ok_bags[0], None, None])
    model.write(ErrorBench.INDICES + 4 * 3, (0xFFFFFFFF).to_bytes(4, "little"))
    bench.post()
    bench.expect("negative index", P["CODE_INDEX_OOB"], 1, (1 << 64) - 1, bags=[ok_bags[0], None, None])
    model.write(ErrorBench.INDICES + 4 * 3, (4).to_bytes(4, "little"))
    model.write(ErrorBench.OFFSETS + 12, (7).to_bytes(4, "little"))
    bench.post()
    bench.expect("bad offsets before row read", P["CODE_BAD_OFFSETS"], 2, 2, bags=ok_bags[:2] + [None])
    model.set_read_error(row(4), 64, 2)
    bench.post()
    bench.expect("row read before bad offsets", P["CODE_ROW_READ"], 1, row(4), bags=[ok_bags[0], None, None])
    model.set_read_error(0, 1 << 48, 0)
    bench.post()
    bench.expect("offsets past the indices", P["CODE_BAD_OFFSETS"], 2, 2, bags=ok_bags[:2] + [None])
    model.write(ErrorBench.OFFSETS + 12, (6).to_bytes(4, "little"))
    model.write(ErrorBench.OFFSETS + 4, (5).to_bytes(4, "little"))
    bench.post()
    bench.expect("decreasing offsets", P["CODE_BAD_OFFSETS"], 1, 1, bags=[bench.bag(1, 2, 3, 4, 5), None, None])
    model.write(ErrorBench.OFFSETS + 4, (2).to_bytes(4, "little"))
    model.set_read_error(ErrorBench.OFFSETS, 1, 3)
    bench.post()
    bench.expect("offsets read", P["CODE_ARRAY_READ"], 0, ErrorBench.OFFSETS, bags=[None, None, None])
    model.set_read_error(0, 1 << 48, 0)

    # Weights come before the row at one position
    wsum = P["MODE_WSUM"] << 4
    model.set_read_error(row(3), 64, 2)
    model.set_read_error(ErrorBench.WEIGHTS, 64, 2)
    bench.post(ctrl=wsum)
    bench.expect("weight read", P["CODE_ARRAY_READ"], 0, ErrorBench.WEIGHTS, bags=[None, None, None])
    model.set_read_error(ErrorBench.WEIGHTS, 64, 0)
    bench.post(ctrl=wsum)
    bench.expect("weighted row read", P["CODE_ROW_READ"], 1, row(3), bags=[bench.bag(1, 1, 2, 2), None, None])
    model.set_read_error(0, 1 << 48, 0)

    # Output and record write errors
    model.set_write_error(ErrorBench.OUT + 64 + 32, 1, 2)
    bench.post()
    bench.expect("output write", P["CODE_WRITE_ERR"], 3, ErrorBench.OUT + 64, bags=[ok_bags[0], None, ok_bags[2]])
    model.set_write_error(0, 1 << 48, 0)
    model.set_write_error(ErrorBench.CPL + P["CPL_BYTES"] * (bench.number % 32), 16, 2)
    bench.post()
    bench.expect("record write", P["CODE_OK"], 3, 0, bags=ok_bags, record=False,
                 extra_log=[(P["CODE_WRITE_ERR"], 0x1122334455667788, bench.cpl_addr)])
    model.set_write_error(0, 1 << 48, 0)

    # Zero policy reads nothing for an out-of-bounds index
    bench.enable(oob_fault=False)
    model.write(ErrorBench.INDICES + 4 * 3, (ErrorBench.ROWS).to_bytes(4, "little"))
    model.set_read_error(row(0), 64 * ErrorBench.ROWS, 2)
    model.set_read_error(row(1), 64 * 3, 0)
    model.set_read_error(row(5), 64 * 2, 0)
    bench.post()
    zero_bag = (bench.rows[3] + np.float32(0)).astype("<f4").tobytes()
    bench.expect("zero row", P["CODE_OK"], 3, 0, bags=[ok_bags[0], zero_bag, ok_bags[2]])
    model.set_read_error(0, 1 << 48, 0)

    # Log overflow and clear
    for _ in range(LOG_JOBS):
        bench.post(ctrl=2)
    expect_read(model, P["REG_LOG_STATUS"], P["LOG_DEPTH"] | ((LOG_JOBS - P["LOG_DEPTH"]) << 16))
    expect_write(model, P["REG_LOG_CTRL"], 1 << P["LOG_CTRL_CLEAR_BIT"], 0, prot=0)
    expect_read(model, P["REG_LOG_STATUS"], P["LOG_DEPTH"])
    check_log(model, [(P["CODE_BAD_SLOT"], 0x1122334455667788, ErrorBench.RING + P["DESC_BYTES"] * (n % 32))
                      for n in range(bench.number - LOG_JOBS, bench.number - LOG_JOBS + P["LOG_DEPTH"])], "log")

    # Abort of an idle enabled queue
    expect_write(model, qreg(0, P["QREG_IRQ_STATUS"]), 0x7, 0, prot=0)
    expect_write(model, qreg(0, P["QREG_CTRL"]), 3, 0)
    expect_read(model, qreg(0, P["QREG_CTRL"]), 0)
    expect_read(model, qreg(0, P["QREG_IRQ_STATUS"]), 1 << P["QIRQ_ABORT_BIT"])
    found, fields = model.job(0, bench.number - 1)
    if not found or fields[4] != P["CODE_BAD_SLOT"]:
        fail("job summary after abort: %s" % (fields,))
    return bench.cpl_count


LOG_JOBS = 21


def main():
    model = Model(build_model())
    check_registers(model)
    directed = check_errors(model)
    total = 0
    codes = {}
    for seed in (1, 2):
        checked, seed_codes = run_groups(model, seed)
        total += checked
        for code, count in seed_codes.items():
            codes[code] = codes.get(code, 0) + count
    summary = ", ".join("code 0x%02x: %d" % (c, n) for c, n in sorted(codes.items()))
    print("checked %d random jobs against NumPy (%s) and %d directed jobs" % (total, summary, directed))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
