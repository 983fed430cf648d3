#!/usr/bin/env python3
"""Cross-checks the update jobs of the C reference model against NumPy and ml_dtypes."""

import ctypes
import os
import subprocess

import ml_dtypes
import numpy as np

from test_model_numpy import (BF16_SPECIALS, BUILD, FP16_SPECIALS, FP32_SPECIALS, MODEL_SRC, P, Layout, Model,
                              dreg, expect_read, expect_write, fail, qreg, row_bytes_of, sreg, wreg)

F32 = np.float32
ONE = F32(1.0)
STATE_BYTES = 4
LANES = 16
PARTIALS = 4
FP16_QNAN = 0x7E00
SLOT_UPDATE = 1 << P["SLOT_CFG_UPDATE_BIT"]
SLOT_STATE = 1 << P["SLOT_CFG_STATE_BIT"]
SLOT_CACHE = 1 << P["SLOT_CFG_CACHE_BIT"]
SLOT_VALID = 1 << P["SLOT_CFG_VALID_BIT"]
CTRL_UPDATE = 1 << P["DESC_CTRL_UPDATE_BIT"]
CTRL_ADAGRAD = 1 << P["DESC_CTRL_ADAGRAD_BIT"]
STATUS_WERR = 1 << 8
FORMATS = (P["FMT_FP32"], P["FMT_FP16"], P["FMT_BF16"])
UPDATE_MODES = (P["MODE_SUM"], P["MODE_WSUM"], P["MODE_MEAN"])

# Learning rates and epsilons as binary32 bits: -1.0, 0.5, 0.01, -0, +0, 1e30, a subnormal, infinity, NaN
LR_EDGES = [0xBF800000, 0x3F000000, 0x3C23D70A, 0x80000000, 0x00000000, 0x7149F2CA, 0x00000005, 0x7F800000,
            0x7FC00000]
EPS_EDGES = [0x00000000, 0x322BCC77, 0x00000001, 0x3F800000, 0x80000000]

np.seterr(all="ignore")


def build_model():
    # A library of its own, so this check can run beside the gather check
    os.makedirs(BUILD, exist_ok=True)
    library = os.path.join(BUILD, "emp_model_update.so")
    command = ["gcc", "-O1", "-ffp-contract=off", "-shared", "-fPIC", "-Wall", "-o", library, MODEL_SRC, "-lm"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail("model build failed")
    return library


def f32(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def bits_of(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


# ---------------------------------------------------------------------------
# Reference numerics, one rounding per operation in the stated order

def widen(raw, fmt, dim):
    if fmt == P["FMT_FP32"]:
        return np.frombuffer(raw, dtype="<f4", count=dim).astype(np.float32)
    if fmt == P["FMT_FP16"]:
        return np.frombuffer(raw, dtype="<f2", count=dim).astype(np.float32)
    return np.frombuffer(raw, dtype="<u2", count=dim).view(ml_dtypes.bfloat16).astype(np.float32)


def narrow(values, fmt):
    nan = np.isnan(values)
    if fmt == P["FMT_FP32"]:
        bits = values.view(np.uint32).copy()
        bits[nan] = P["FP32_QNAN"]
        return bits.astype("<u4").tobytes()
    if fmt == P["FMT_FP16"]:
        bits = values.astype(np.float16).view(np.uint16).copy()
        bits[nan] = FP16_QNAN
        return bits.astype("<u2").tobytes()
    bits = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    bits[nan] = P["BF16_QNAN"]
    return bits.astype("<u2").tobytes()


def square_sum(grad):
    squares = grad * grad
    partial = np.zeros((LANES, PARTIALS), dtype=np.float32)
    for d, q in enumerate(squares):
        lane, group = d % LANES, d // LANES
        partial[lane, group % PARTIALS] = partial[lane, group % PARTIALS] + q
    level = (partial[:, 0] + partial[:, 1]) + (partial[:, 2] + partial[:, 3])
    while level.size > 1:
        level = level[0::2] + level[1::2]
    return level[0]


def step_of(lr, eps, scale, grad_scale, state, adagrad):
    if not adagrad:
        return lr * scale, None
    new_state = state + (scale * scale) * grad_scale
    ratio = ONE / (np.sqrt(new_state) + eps)
    return (lr * scale) * ratio, new_state


# ---------------------------------------------------------------------------
# Reference job: positions in order against a copy of the table

class Image:
    """Table bytes plus the lines that fail reads and writes."""

    def __init__(self, base, data):
        self.base = base
        self.data = bytearray(data)
        self.read_fail = set()
        self.write_fail = set()

    def read(self, addr, length):
        return bytes(self.data[addr - self.base:addr - self.base + length])

    def fails(self, lines, addr, length):
        return any(line in lines for line in range(addr & ~63, addr + length, 64))

    def write(self, addr, raw):
        for i, byte in enumerate(raw):
            if ((addr + i) & ~63) not in self.write_fail:
                self.data[addr - self.base + i] = byte


def update_reference(job, table, image, arrays_fail):
    """Code, ENTRY, detail and WERR of an update job, applied to image."""
    fmt, dim = table["format"], table["dim"]
    row_bytes = row_bytes_of(fmt, dim)
    read_bytes = row_bytes + (STATE_BYTES if job["adagrad"] else 0)
    lr, eps = f32(job["lr"]), f32(job["eps"])
    inverse_dim = ONE / F32(dim)
    offsets, indices, weights, grads = job["offsets"], job["indices"], job["weights"], job["grads"]
    first_werr = None
    for b in range(job["num_bags"]):
        if ("offsets", b) in arrays_fail or ("offsets", b + 1) in arrays_fail:
            return P["CODE_ARRAY_READ"], 0 if b == 0 else offsets[b], None, first_werr is not None
        lo, hi = offsets[b], offsets[b + 1]
        if lo > hi or hi > job["num_indices"]:
            return P["CODE_BAD_OFFSETS"], 0 if b == 0 else lo, b, first_werr is not None
        length = hi - lo
        if length == 0:
            continue
        if job.get("stop") is not None and lo >= job["stop"]:
            return P["CODE_ABORTED"], 0 if job["stop"] == 0 else lo, 0, first_werr is not None
        grad_addr = job["grad_addr"] + 4 * b * dim
        if image.fails(image.read_fail, grad_addr, 4 * dim):
            return P["CODE_ARRAY_READ"], lo, grad_addr, first_werr is not None
        grad = grads[b]
        grad_scale = square_sum(grad) * inverse_dim if job["adagrad"] else None
        scale = ONE / F32(length) if job["mode"] == P["MODE_MEAN"] else ONE
        for j in range(lo, hi):
            if job.get("stop") is not None and j >= job["stop"]:
                return P["CODE_ABORTED"], 0 if job["stop"] == 0 else j, 0, first_werr is not None
            index = indices[j]
            if index >= table["rows"] and table["oob_fault"]:
                return P["CODE_INDEX_OOB"], j, index, first_werr is not None
            if job["mode"] == P["MODE_WSUM"]:
                scale = weights[j]
            if index >= table["rows"]:
                continue
            addr = image.base + index * table["stride"]
            if image.fails(image.read_fail, addr, read_bytes):
                return P["CODE_ROW_READ"], j, addr, first_werr is not None
            x = widen(image.read(addr, row_bytes), fmt, dim)
            state = f32(int.from_bytes(image.read(addr + row_bytes, 4), "little")) if job["adagrad"] else None
            step, new_state = step_of(lr, eps, scale, grad_scale, state, job["adagrad"])
            image.write(addr, narrow(x - step * grad, fmt))
            if job["adagrad"]:
                image.write(addr + row_bytes, narrow(np.array([new_state], dtype=np.float32), P["FMT_FP32"]))
            if first_werr is None and image.fails(image.write_fail, addr, read_bytes):
                split = (addr & ~4095) + 4096
                tail_only = addr + read_bytes > split and not image.fails(image.write_fail, addr, split - addr)
                first_werr = split if tail_only else addr & ~63
    end = offsets[job["num_bags"]]
    if first_werr is not None:
        return P["CODE_WRITE_ERR"], end, first_werr, True
    return P["CODE_OK"], end, None, False


# ---------------------------------------------------------------------------
# Tables and jobs

def edge_bits(fmt):
    return {P["FMT_FP32"]: FP32_SPECIALS, P["FMT_FP16"]: FP16_SPECIALS, P["FMT_BF16"]: BF16_SPECIALS}[fmt]


def random_elements(rng, count, fmt, special_rate):
    values = (rng.standard_normal(count) * np.exp2(rng.integers(-8, 8, size=count))).astype(np.float32)
    if fmt == P["FMT_FP32"]:
        bits = values.view(np.uint32).copy()
        dtype = "<u4"
    elif fmt == P["FMT_FP16"]:
        bits = values.astype(np.float16).view(np.uint16).copy()
        dtype = "<u2"
    else:
        bits = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
        dtype = "<u2"
    mask = rng.random(count) < special_rate
    bits[mask] = rng.choice(np.array(edge_bits(fmt), dtype=bits.dtype), size=int(mask.sum()))
    return bits.astype(dtype).tobytes()


def make_table(rng, fmt, dim, state, special_rate, rows=None):
    row_bytes = row_bytes_of(fmt, dim)
    need = row_bytes + (STATE_BYTES if state else 0)
    stride = ((need + 3) & ~3) + 4 * int(rng.integers(0, 4))
    if rng.random() < 0.3:
        stride = max(stride, 72)
    rows = rows or int(rng.integers(6, 40))
    data = bytearray(rows * stride + 64)
    for r in range(rows):
        at = r * stride
        data[at:at + row_bytes] = random_elements(rng, dim, fmt, special_rate)
        if state:
            pick = rng.random()
            value = 0 if pick < 0.3 else bits_of(abs(rng.standard_normal()) * 2.0 ** int(rng.integers(-10, 6)))
            if pick > 0.95:
                value = int(rng.choice([0x80000000, 0x00000001, 0x7F800000, 0x7FC00000, 0xBF800000]))
            data[at + row_bytes:at + need] = value.to_bytes(4, "little")
    return {"format": fmt, "dim": dim, "stride": stride, "rows": rows, "state": state, "data": bytes(data),
            "oob_fault": False}


def make_job(rng, table, adagrad, special_rate, repeat_rate=0.3):
    mode = int(rng.choice(UPDATE_MODES))
    num_bags = int(rng.integers(1, 7))
    lengths = [0 if rng.random() < 0.1 else 1 if rng.random() < 0.2 else int(rng.integers(2, 10))
               for _ in range(num_bags)]
    offsets = [int(rng.integers(0, 4))]
    for length in lengths:
        offsets.append(offsets[-1] + length)
    num_indices = offsets[-1] + int(rng.integers(0, 3))
    rows = table["rows"]

    # Repeats inside and across bags, and out-of-bounds indices that the zero policy skips
    indices = []
    for _ in range(num_indices):
        if indices and rng.random() < repeat_rate:
            indices.append(indices[int(rng.integers(0, len(indices)))])
        elif rng.random() < 0.08:
            indices.append(rows + int(rng.integers(0, 3)))
        else:
            indices.append(int(rng.integers(0, rows)))
    weights = (rng.standard_normal(num_indices) * np.exp2(rng.integers(-4, 4, size=num_indices))).astype(np.float32)
    wbits = weights.view(np.uint32)
    mask = rng.random(num_indices) < special_rate
    wbits[mask] = rng.choice(np.array(FP32_SPECIALS + [0x80000000, 0], dtype=np.uint32), size=int(mask.sum()))
    grads = []
    for _ in range(num_bags):
        raw = random_elements(rng, table["dim"], P["FMT_FP32"], special_rate)
        grads.append(np.frombuffer(raw, dtype="<f4").astype(np.float32))
    lr = int(rng.choice(LR_EDGES)) if rng.random() < 0.3 else bits_of(rng.standard_normal() * 0.1)
    eps = int(rng.choice(EPS_EDGES)) if rng.random() < 0.5 else bits_of(2.0 ** -int(rng.integers(5, 30)))
    return {"mode": mode, "adagrad": adagrad, "idx64": int(rng.integers(0, 2)), "off64": int(rng.integers(0, 2)),
            "num_bags": num_bags, "num_indices": num_indices, "offsets": offsets, "indices": indices,
            "weights": weights, "grads": grads, "lr": lr, "eps": eps,
            "cookie": int(rng.integers(0, 1 << 62)) * 2 + 1}


# ---------------------------------------------------------------------------
# Driving the model

class Bench:
    """One domain, queue and UPDATE slot, set up afresh for every table."""

    def __init__(self, model):
        self.model = model
        self.group = 0

    def configure(self, table, domain=2, queue=5, slot=1, log2=4):
        model = self.model
        self.group += 1
        self.domain, self.queue, self.slot = domain, queue, slot
        self.table = table
        self.win_base = ((0x100 + domain) << 32) | ((self.group & 0xFF) << 24)
        self.table_base = ((0x200 + domain) << 32) | (slot << 28) | ((self.group & 0xFF) << 20)
        for q in range(P["NUM_QUEUES"]):
            expect_write(model, qreg(q, P["QREG_CTRL"]), 0, 0)
        expect_write(model, wreg(domain, 0, P["WREG_SIZE_LO"]), 0, 0)
        expect_write(model, wreg(domain, 0, P["WREG_BASE_LO"]), self.win_base & 0xFFFFFFFF, 0)
        expect_write(model, wreg(domain, 0, P["WREG_BASE_HI"]), self.win_base >> 32, 0)
        expect_write(model, wreg(domain, 0, P["WREG_SIZE_LO"]), 1 << 24, 0)
        # The slot may still be valid from an earlier group, so VALID is cleared before it is rewritten
        expect_write(model, sreg(domain, slot, P["SREG_CFG"]), 0, 0)
        expect_write(model, sreg(domain, slot, P["SREG_BASE_LO"]), self.table_base & 0xFFFFFFFF, 0)
        expect_write(model, sreg(domain, slot, P["SREG_BASE_HI"]), self.table_base >> 32, 0)
        expect_write(model, sreg(domain, slot, P["SREG_ROWS"]), table["rows"], 0)
        expect_write(model, sreg(domain, slot, P["SREG_STRIDE"]), table["stride"], 0)
        cfg = SLOT_VALID | SLOT_UPDATE | (table["format"] << P["SLOT_CFG_FMT_LSB"]) | table["dim"]
        if table["state"]:
            cfg |= SLOT_STATE
        expect_write(model, sreg(domain, slot, P["SREG_CFG"]), cfg, 0)
        model.write(self.table_base, table["data"])
        self.ring = self.win_base
        self.cpl = self.win_base + (P["DESC_BYTES"] << log2)
        self.size = 1 << log2
        qcfg = log2 | (domain << P["QCFG_DOMAIN_LSB"]) | (int(table["oob_fault"]) << P["QCFG_OOB_FAULT_BIT"])
        expect_write(model, qreg(queue, P["QREG_RING_LO"]), self.ring & 0xFFFFFFFF, 0)
        expect_write(model, qreg(queue, P["QREG_RING_HI"]), self.ring >> 32, 0)
        expect_write(model, qreg(queue, P["QREG_CPL_LO"]), self.cpl & 0xFFFFFFFF, 0)
        expect_write(model, qreg(queue, P["QREG_CPL_HI"]), self.cpl >> 32, 0)
        expect_write(model, qreg(queue, P["QREG_CFG"]), qcfg, 0)
        expect_write(model, qreg(queue, P["QREG_CTRL"]), 1, 0)
        self.layout = Layout(self.cpl + (P["CPL_BYTES"] << log2), (1 << 24) - (80 << log2))
        self.image = Image(self.table_base, table["data"])
        self.number = 0
        self.cpl_count = model.apb_read(qreg(queue, P["QREG_CPL_COUNT"]))

    def place(self, job, rng):
        dim = self.table["dim"]
        isize = 8 if job["idx64"] else 4
        osize = 8 if job["off64"] else 4
        job["offset_addr"] = self.layout.take(osize * (job["num_bags"] + 1), osize, rng)
        job["index_addr"] = self.layout.take(isize * max(job["num_indices"], 1), isize, rng)
        job["weight_addr"] = self.layout.take(4 * max(job["num_indices"], 1), 4, rng)
        job["grad_addr"] = self.layout.take(4 * dim * job["num_bags"], 16, rng)
        model = self.model
        model.write(job["offset_addr"], b"".join(o.to_bytes(osize, "little") for o in job["offsets"]))
        if job["num_indices"]:
            model.write(job["index_addr"], b"".join(i.to_bytes(isize, "little") for i in job["indices"]))
            model.write(job["weight_addr"], job["weights"].astype("<f4").tobytes())
        model.write(job["grad_addr"], b"".join(g.astype("<f4").tobytes() for g in job["grads"]))

    def descriptor(self, job, ctrl_extra=0):
        ctrl = (self.slot << P["DESC_CTRL_SLOT_LSB"]) | (job["mode"] << P["DESC_CTRL_MODE_LSB"]) | CTRL_UPDATE
        ctrl |= (job["idx64"] << P["DESC_CTRL_IDX64_BIT"]) | (job["off64"] << P["DESC_CTRL_OFF64_BIT"])
        if job["adagrad"]:
            ctrl |= CTRL_ADAGRAD
        ctrl ^= ctrl_extra
        data = bytearray(P["DESC_BYTES"])
        data[P["DESC_CTRL_OFS"]:P["DESC_CTRL_OFS"] + 4] = ctrl.to_bytes(4, "little")
        data[P["DESC_NUM_BAGS_OFS"]:P["DESC_NUM_BAGS_OFS"] + 4] = job["num_bags"].to_bytes(4, "little")
        data[P["DESC_NUM_IDX_OFS"]:P["DESC_NUM_IDX_OFS"] + 4] = job["num_indices"].to_bytes(4, "little")
        data[P["DESC_RSVD0_OFS"]:P["DESC_RSVD0_OFS"] + 4] = job["lr"].to_bytes(4, "little")
        for name, offset in (("index_addr", "DESC_INDEX_OFS"), ("offset_addr", "DESC_OFFSET_OFS"),
                             ("weight_addr", "DESC_WEIGHT_OFS"), ("grad_addr", "DESC_OUT_OFS")):
            data[P[offset]:P[offset] + 8] = job[name].to_bytes(8, "little")
        data[P["DESC_COOKIE_OFS"]:P["DESC_COOKIE_OFS"] + 8] = job["cookie"].to_bytes(8, "little")
        data[P["DESC_RSVD1_OFS"]:P["DESC_RSVD1_OFS"] + 4] = job["eps"].to_bytes(4, "little")
        data[P["DESC_RSVD2_OFS"]:P["DESC_RSVD2_OFS"] + 4] = job.get("rsvd2", 0).to_bytes(4, "little")
        return bytes(data)

    def run(self, job, what, ctrl_extra=0, expect=None, arrays_fail=()):
        """Runs one job in the model and checks table, record and log against the reference."""
        model = self.model
        ring_index = self.number % self.size
        model.write(self.ring + P["DESC_BYTES"] * ring_index, self.descriptor(job, ctrl_extra))
        if job.get("stop") is not None:
            model.lib.emp_model_set_abort_entry(self.queue, job["stop"])
        if expect is None:
            code, entry, detail, werr = update_reference(job, self.table, self.image, set(arrays_fail))
        else:
            code, entry, detail, werr = expect
        self.number += 1
        expect_write(model, qreg(self.queue, P["QREG_TAIL"]), self.number % self.size, 0, prot=0)
        self.cpl_count += 1
        expect_read(model, qreg(self.queue, P["QREG_CPL_COUNT"]), self.cpl_count & 0xFFFFFFFF)

        got = model.read(self.table_base, len(self.image.data))
        if got != bytes(self.image.data):
            first = next(i for i in range(len(got)) if got[i] != self.image.data[i])
            row, offset = divmod(first, self.table["stride"])
            fail("%s: table byte %d (row %d, byte %d) is 0x%02x, expected 0x%02x" %
                 (what, first, row, offset, got[first], self.image.data[first]))

        phase = 1 - ((self.number - 1) // self.size) % 2
        status = code | (STATUS_WERR if werr else 0) | (phase << 31)
        record = model.read(self.cpl + P["CPL_BYTES"] * ring_index, P["CPL_BYTES"])
        want = job["cookie"].to_bytes(8, "little") + status.to_bytes(4, "little") + entry.to_bytes(4, "little")
        if record != want:
            fail("%s: completion record %s, expected %s" % (what, record.hex(), want.hex()))

        if code != P["CODE_OK"]:
            if detail is None:
                detail = model.log_get(model.log_count() - 1)[2]
            entry_log = (code | (self.queue << 8), job["cookie"], detail)
            if model.log_count() != 1 or model.log_get(0) != entry_log:
                fail("%s: log %s, expected %s" % (what, [model.log_get(i) for i in range(model.log_count())],
                                                  entry_log))
            expect_write(model, P["REG_LOG_CTRL"], 1 << P["LOG_CTRL_POP_BIT"], 0, prot=0)
        elif model.log_count() != 0:
            fail("%s: log entry %s for an OK job" % (what, model.log_get(0)))
        return code


# ---------------------------------------------------------------------------
# Checks

def check_registers(model):
    model.reset()
    for d in range(P["NUM_DOMAINS"]):
        expect_read(model, dreg(d, P["DREG_ENT_RSV"]), 0)
        expect_read(model, dreg(d, P["DREG_ENT_MAX"]), P["RESET_ENT_MAX"])

    # Entry quotas
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 0, 1)
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 129, 1)
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 1, 0)
    expect_write(model, dreg(0, P["DREG_ENT_RSV"]), 2, 1)
    expect_write(model, dreg(0, P["DREG_ENT_RSV"]), 1, 0)
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 0, 1)
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 128, 0)
    expect_write(model, dreg(0, P["DREG_ENT_RSV"]), 100, 0)
    expect_write(model, dreg(1, P["DREG_ENT_RSV"]), 28, 1)
    expect_write(model, dreg(1, P["DREG_ENT_RSV"]), 27, 0)
    expect_write(model, dreg(2, P["DREG_ENT_RSV"]), 1, 1)
    expect_write(model, dreg(0, P["DREG_ENT_MAX"]), 99, 1)
    expect_read(model, dreg(0, P["DREG_ENT_MAX"]), 128)
    expect_write(model, dreg(0, P["DREG_ENT_RSV"]), 0, 0)
    expect_write(model, dreg(1, P["DREG_ENT_RSV"]), 0, 0)

    # UPDATE slots: never cacheable or INT8, stride covers the row and its state word
    base = 0x300 << 32
    expect_write(model, sreg(3, 0, P["SREG_BASE_LO"]), 0, 0)
    expect_write(model, sreg(3, 0, P["SREG_BASE_HI"]), base >> 32, 0)
    expect_write(model, sreg(3, 0, P["SREG_ROWS"]), 100, 0)
    expect_write(model, sreg(3, 0, P["SREG_STRIDE"]), 64, 0)
    fp32_16 = SLOT_VALID | 16
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE, 0)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE | SLOT_STATE, 1)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE | SLOT_CACHE, 1)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_STATE | SLOT_CACHE, 0)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), SLOT_VALID | SLOT_UPDATE | (P["FMT_INT8"] << 16) | 16, 1)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), SLOT_UPDATE | (P["FMT_INT8"] << 16) | 16, 0)
    expect_write(model, sreg(3, 0, P["SREG_STRIDE"]), 68, 0)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE | SLOT_STATE, 0)
    expect_read(model, sreg(3, 0, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE | SLOT_STATE)
    # A stride write to the valid slot is checked against its rows and state word too
    expect_write(model, sreg(3, 0, P["SREG_STRIDE"]), 32, 1)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), SLOT_VALID | SLOT_UPDATE | (P["FMT_BF16"] << 16) | 16, 0)
    expect_write(model, sreg(3, 0, P["SREG_STRIDE"]), 32, 0)
    expect_write(model, sreg(3, 0, P["SREG_STRIDE"]), 28, 1)
    expect_write(model, sreg(3, 0, P["SREG_CFG"]), SLOT_VALID | SLOT_UPDATE | SLOT_STATE | (P["FMT_BF16"] << 16) | 16, 1)

    # The state word counts in the extent's end: 100 rows of 64 bytes end exactly at 2^48
    expect_write(model, sreg(3, 1, P["SREG_BASE_LO"]), 0xFFFFE700, 0)
    expect_write(model, sreg(3, 1, P["SREG_BASE_HI"]), 0xFFFF, 0)
    expect_write(model, sreg(3, 1, P["SREG_ROWS"]), 100, 0)
    expect_write(model, sreg(3, 1, P["SREG_STRIDE"]), 64, 0)
    expect_write(model, sreg(3, 1, P["SREG_CFG"]), fp32_16, 0)
    expect_write(model, sreg(3, 1, P["SREG_CFG"]), fp32_16 | SLOT_STATE, 1)
    expect_write(model, sreg(3, 1, P["SREG_CFG"]), SLOT_VALID | SLOT_STATE | 8, 0)
    expect_write(model, sreg(3, 1, P["SREG_CFG"]), SLOT_VALID | SLOT_UPDATE | SLOT_STATE | 8, 0)
    expect_write(model, sreg(3, 1, P["SREG_STRIDE"]), 40, 0)
    expect_write(model, sreg(3, 1, P["SREG_CFG"]), fp32_16 | SLOT_UPDATE | SLOT_STATE, 1)
    return 1


def check_random(model, rng):
    bench = Bench(model)
    checked = 0
    codes = {}
    for group in range(48):
        fmt = FORMATS[group % 3]
        dim = int(rng.choice([8, 16, 24, 40, 128, 512] if group % 4 else [8, 8 * int(rng.integers(1, 65))]))
        adagrad = group % 2 == 1
        special = 0.0 if group % 5 == 0 else 0.02 if group % 5 < 3 else 0.15
        table = make_table(rng, fmt, dim, adagrad or rng.random() < 0.3, special)
        table["oob_fault"] = group % 7 == 3
        bench.configure(table, domain=group % 8, queue=(group * 5) % 16, slot=group % 4)
        for n in range(5):
            job = make_job(rng, table, adagrad, special)
            bench.place(job, rng)
            code = bench.run(job, "group %d job %d (format %d dim %d mode %d %s)" %
                             (group, n, fmt, dim, job["mode"], "Adagrad" if adagrad else "SGD"))
            codes[code] = codes.get(code, 0) + 1
            checked += 1
    return checked, codes


def element_bits(fmt, raw):
    return raw if fmt == P["FMT_FP32"] else raw & 0xFFFF


def put_row(table, row, elements, state=None):
    fmt, dim = table["format"], table["dim"]
    size = 4 if fmt == P["FMT_FP32"] else 2
    data = bytearray(table["data"])
    at = row * table["stride"]
    for e in range(dim):
        data[at + size * e:at + size * (e + 1)] = elements[e % len(elements)].to_bytes(size, "little")
    if state is not None:
        data[at + row_bytes_of(fmt, dim):at + row_bytes_of(fmt, dim) + 4] = state.to_bytes(4, "little")
    table["data"] = bytes(data)


def check_edges(model, rng):
    """Signed zeros, subnormals, infinities, NaN, FP16 overflow, zero state, EPS 0 and mean scales."""
    bench = Bench(model)
    checked = 0
    for fmt in FORMATS:
        for adagrad in (False, True):
            for dim in (8, 24, 512):
                table = make_table(rng, fmt, dim, True, 0.0, rows=8)
                edges = edge_bits(fmt)
                put_row(table, 0, [0x80000000 if fmt == P["FMT_FP32"] else 0x8000], 0)
                put_row(table, 1, [0], 0x80000000)
                put_row(table, 2, list(edges), 0x00000001)
                put_row(table, 3, [0x7F7FFFFF if fmt == P["FMT_FP32"] else 0x7BFF if fmt == P["FMT_FP16"] else 0x7F7F],
                        0x7F800000)
                put_row(table, 4, [0x00000001 if fmt == P["FMT_FP32"] else 0x0001], 0x7FC00000)
                grad_sets = [
                    [0x80000000, 0x00000000],
                    [0x00000001, 0x80000001, 0x007FFFFF],
                    [0x7F800000, 0xFF800000, 0x3F800000],
                    [0x7FC00000, 0x3F800000],
                    [0x477FF000, 0xC77FF000, 0x47800000],
                    [0x477FE000, 0x33800000, 0x33000001, 0x33000000, 0x33C00000, 0x38801000],
                ]
                for n, values in enumerate(grad_sets):
                    for mode in UPDATE_MODES:
                        bench.configure(table, domain=4, queue=9, slot=2)
                        lengths = [4, 1, 3] if mode != P["MODE_MEAN"] else [3, 7, 1]
                        rows = [0] + [int(v) for v in rng.integers(0, 5, size=sum(lengths) - 1)]
                        job = {"mode": mode, "adagrad": adagrad, "idx64": 0, "off64": 0,
                               "num_bags": len(lengths), "num_indices": sum(lengths),
                               "offsets": [int(x) for x in np.cumsum([0] + lengths)], "indices": rows,
                               "weights": np.array([f32(v) for v in rng.choice(
                                   [0x80000000, 0x3F800000, 0xBF800000, 0x00000001, 0x7F7FFFFF, 0x40000000],
                                   size=sum(lengths))], dtype=np.float32),
                               "grads": [np.array([f32(values[(e + b) % len(values)]) for e in range(dim)],
                                                  dtype=np.float32) for b in range(len(lengths))],
                               "lr": [0xBF800000, 0x3F800000, 0x3DCCCCCD, 0x80000000][(n + mode) % 4],
                               "eps": int(rng.choice([0, 0, 0x00000001, 0x3F800000])),
                               "cookie": int(rng.integers(1, 1 << 62))}
                        bench.place(job, rng)
                        bench.run(job, "edges format %d dim %d %s set %d mode %d" %
                                  (fmt, dim, "Adagrad" if adagrad else "SGD", n, mode))
                        checked += 1
    return checked


def fixed_job(rng, table, lengths, rows, adagrad=False, mode=P["MODE_SUM"], lr=0xBF800000):
    return {"mode": mode, "adagrad": adagrad, "idx64": 0, "off64": 0, "num_bags": len(lengths),
            "num_indices": sum(lengths), "offsets": [int(x) for x in np.cumsum([0] + lengths)],
            "indices": list(rows), "weights": np.ones(sum(lengths), dtype=np.float32),
            "grads": [np.full(table["dim"], b + 1, dtype=np.float32) for b in range(len(lengths))],
            "lr": lr, "eps": 0x322BCC77, "cookie": int(rng.integers(1, 1 << 62))}


def check_errors(model, rng):
    """Faults with ENTRY, write errors with WERR, aborts, and the validation codes of update jobs."""
    bench = Bench(model)
    checked = 0
    table = make_table(rng, P["FMT_FP32"], 64, True, 0.0)
    bench.configure(table, domain=6, queue=12, slot=3)
    stride = table["stride"]
    base = bench.table_base

    # Scatter-add of small integers is exact
    job = fixed_job(rng, table, [2, 0, 3], [1, 1, 2, 1, 3])
    bench.place(job, rng)
    bench.run(job, "scatter-add")
    checked += 1

    # UR-4: row 9's write fails, then row 40's read fails at entry 3
    big = make_table(rng, P["FMT_FP32"], 64, True, 0.0)
    big["rows"] = 64
    big["data"] = bytes(64 * big["stride"] + 64)
    bench.configure(big, domain=6, queue=12, slot=3)
    job = fixed_job(rng, big, [2, 2], [5, 9, 3, 40])
    bench.place(job, rng)
    row9 = bench.table_base + 9 * big["stride"]
    row40 = bench.table_base + 40 * big["stride"]
    model.set_write_error(row9, 256, 2)
    bench.image.write_fail.update(range(row9 & ~63, row9 + 256, 64))
    model.set_read_error(row40, 256, 2)
    bench.image.read_fail.update(range(row40 & ~63, row40 + 256, 64))
    code = bench.run(job, "UR-4")
    record = model.read(bench.cpl, 16)
    if code != P["CODE_ROW_READ"] or int.from_bytes(record[8:12], "little") & STATUS_WERR == 0 or \
            int.from_bytes(record[12:16], "little") != 3:
        fail("UR-4 gives record %s" % record.hex())
    model.set_write_error(0, 1 << 48, 0)
    model.set_read_error(0, 1 << 48, 0)
    bench.image.write_fail.clear()
    bench.image.read_fail.clear()
    checked += 1

    # Write error alone, and the gradient of bag 1 failing
    job = fixed_job(rng, big, [3, 2], [7, 8, 9, 10, 11])
    bench.place(job, rng)
    row8 = bench.table_base + 8 * big["stride"]
    model.set_write_error(row8, 64, 2)
    bench.image.write_fail.update(range(row8 & ~63, row8 + 64, 64))
    bench.run(job, "write error")
    model.set_write_error(0, 1 << 48, 0)
    bench.image.write_fail.clear()
    job = fixed_job(rng, big, [3, 2, 1], [7, 8, 9, 10, 11, 12], adagrad=True)
    bench.place(job, rng)
    grad_line = (job["grad_addr"] + 4 * 64 + 64) & ~63
    model.set_read_error(grad_line, 64, 2)
    bench.image.read_fail.add(grad_line)
    bench.run(job, "gradient error")
    model.set_read_error(0, 1 << 48, 0)
    bench.image.read_fail.clear()

    # Offsets that fail at bag 0 and at bag 2 give ENTRY 0 and offsets[2]
    job = fixed_job(rng, big, [2, 2, 2], [1, 2, 3, 4, 5, 6])
    job["offsets"][1] = 7
    bench.place(job, rng)
    bench.run(job, "bad offsets at bag 0")
    job = fixed_job(rng, big, [2, 2, 2], [1, 2, 3, 4, 5, 6])
    job["offsets"][3] = 9
    bench.place(job, rng)
    bench.run(job, "bad offsets at bag 2")

    # Aborts at a position, at a bag boundary and before offsets[0] was read
    for stop in (3, 2, 0, 6):
        job = fixed_job(rng, big, [2, 0, 2, 2], [1, 2, 3, 4, 5, 6])
        job["stop"] = stop
        bench.place(job, rng)
        bench.run(job, "abort at entry %d" % stop)
    job = fixed_job(rng, big, [2, 2], [9, 9, 9, 9])
    job["offsets"] = [2, 4, 6]
    job["indices"] = [0, 0] + job["indices"]
    job["num_indices"] = 6
    job["weights"] = np.ones(6, dtype=np.float32)
    for stop in (0, 2, 3):
        job["stop"] = stop
        job["cookie"] += 2
        bench.place(job, rng)
        bench.run(job, "abort at entry %d with offsets from 2" % stop)

    # A gradient fault ranks before the index fault at the first position of its bag
    big["oob_fault"] = True
    bench.configure(big, domain=6, queue=12, slot=3)
    job = fixed_job(rng, big, [2, 3], [1, 2, 64, 4, 5])
    bench.place(job, rng)
    grad_line = (job["grad_addr"] + 4 * 64 + 64) & ~63
    model.set_read_error(grad_line, 64, 2)
    bench.image.read_fail.add(grad_line)
    bench.run(job, "gradient fault against INDEX_OOB")
    model.set_read_error(0, 1 << 48, 0)
    bench.image.read_fail.clear()
    checked += 11

    # Index out of bounds under the fault policy stops at its entry
    big["oob_fault"] = True
    bench.configure(big, domain=6, queue=12, slot=3)
    job = fixed_job(rng, big, [2, 3], [1, 2, 3, 64, 5])
    bench.place(job, rng)
    bench.run(job, "index at the row count")
    checked += 1

    # Validation of update descriptors
    desc_cases = [
        ("MODE max", {"mode": P["MODE_MAX"]}, 0, P["CODE_BAD_FIELD"]),
        ("OUT_BF16", {}, 1 << P["DESC_CTRL_OUTBF_BIT"], P["CODE_BAD_FIELD"]),
        ("reserved bytes 60-63", {"rsvd2": 1}, 0, P["CODE_BAD_FIELD"]),
        ("CTRL bit 18", {}, 1 << 18, P["CODE_BAD_FIELD"]),
        ("GRAD_ADDR alignment", {"grad_shift": 8}, 0, P["CODE_BAD_ALIGN"]),
        ("gradients past the window", {"grad_at": (1 << 24) - 64}, 0, P["CODE_BAD_RANGE"]),
        ("no bags", {"num_bags": 0}, 0, P["CODE_BAD_COUNT"]),
    ]
    for what, change, ctrl_extra, code in desc_cases:
        job = fixed_job(rng, big, [2, 1], [1, 2, 3])
        bench.place(job, rng)
        job["mode"] = change.get("mode", job["mode"])
        job["rsvd2"] = change.get("rsvd2", 0)
        job["num_bags"] = change.get("num_bags", job["num_bags"])
        job["grad_addr"] += change.get("grad_shift", 0)
        if "grad_at" in change:
            job["grad_addr"] = bench.win_base + change["grad_at"]
        desc_addr = bench.ring + P["DESC_BYTES"] * (bench.number % bench.size)
        bench.run(job, "update %s" % what, ctrl_extra, expect=(code, 0, desc_addr, False))
        checked += 1

    # Slot rules: UPDATE clear, Adagrad without STATE, and a gather with ADAGRAD, LR or EPS set
    model.apb_write(qreg(12, P["QREG_CTRL"]), 0)
    cfg = SLOT_VALID | (P["FMT_FP32"] << 16) | 64
    expect_write(model, sreg(6, 3, P["SREG_CFG"]), cfg, 0)
    expect_write(model, qreg(12, P["QREG_CTRL"]), 1, 0)
    bench.number = 0
    for what, adagrad, ctrl_extra, lr, eps, code in (
            ("slot without UPDATE", False, 0, 0xBF800000, 0, P["CODE_BAD_SLOT"]),
            ("gather with ADAGRAD", False, CTRL_UPDATE | CTRL_ADAGRAD, 0, 0, P["CODE_BAD_FIELD"]),
            ("gather with LR", False, CTRL_UPDATE, 0x3F800000, 0, P["CODE_BAD_FIELD"]),
            ("gather with EPS", False, CTRL_UPDATE, 0, 0x3F800000, P["CODE_BAD_FIELD"])):
        job = fixed_job(rng, big, [2, 1], [1, 2, 3], adagrad=adagrad, lr=lr)
        job["eps"] = eps
        bench.place(job, rng)
        desc_addr = bench.ring + P["DESC_BYTES"] * (bench.number % bench.size)
        bench.run(job, what, ctrl_extra, expect=(code, 0, desc_addr, False))
        checked += 1
    model.apb_write(qreg(12, P["QREG_CTRL"]), 0)
    expect_write(model, sreg(6, 3, P["SREG_CFG"]), cfg | SLOT_UPDATE, 0)
    expect_write(model, qreg(12, P["QREG_CTRL"]), 1, 0)
    bench.number = 0
    job = fixed_job(rng, big, [2, 1], [1, 2, 3], adagrad=True)
    bench.place(job, rng)
    desc_addr = bench.ring
    bench.run(job, "Adagrad without STATE", expect=(P["CODE_BAD_SLOT"], 0, desc_addr, False))
    checked += 1
    return checked


def main():
    model = Model(build_model())
    model.lib.emp_model_set_abort_entry.restype = None
    model.lib.emp_model_set_abort_entry.argtypes = [ctypes.c_int, ctypes.c_longlong]
    rng = np.random.default_rng(7)
    directed = check_registers(model)
    model.reset()
    directed += check_errors(model, rng)
    model.reset()
    edges = check_edges(model, rng)
    model.reset()
    total, codes = check_random(model, rng)
    summary = ", ".join("code 0x%02x: %d" % (c, n) for c, n in sorted(codes.items()))
    print("checked %d random update jobs against NumPy (%s), %d edge-value jobs and %d directed jobs" %
          (total, summary, edges, directed))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
