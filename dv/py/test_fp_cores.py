#!/usr/bin/env python3
"""Checks the FP32 adder, multiplier, INT8 scale multiplier, reciprocal and square root cores against SoftFloat."""

import os
import random
import re
import subprocess
import sys

import softfloatpy as sf

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"), "v1")
CORES = ["emp_fp32_add", "emp_fp32_mul", "emp_i8f32_mul", "emp_fp32_recip", "emp_fp32_sqrt", "emp_fp32_rcp"]
HARNESS = os.path.join(ROOT, "dv", "fpcheck", "tb_fp_cores.sv")
QNAN = 0x7FC00000
MAX_LEN = (1 << 24) - 1
RANDOM_PAIRS = 40000
RANDOM_LENGTHS = 20000
RANDOM_UNARY = 40000
MANTISSAS_PER_EXPONENT = 40

CORNERS = [
    0x00000000, 0x80000000,                          # zeros
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,  # subnormals
    0x00400000, 0x00000002, 0x00000003,
    0x00800000, 0x80800000, 0x00800001,              # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE,              # largest normals
    0x7F800000, 0xFF800000,                          # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF,  # NaNs, quiet and signalling
    0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF,
    0x40000000, 0x3F000000, 0x33800000, 0x34000000, 0x4B800000, 0x5F000000, 0x1F800000,
]


def fail(message):
    print("FAIL: " + message)
    sys.exit(1)


def to_f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    bits = int.from_bytes(value.to_bytes(), "big")
    return QNAN if (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) else bits


def add_ref(a, b):
    return to_bits(sf.f32_add(to_f32(a), to_f32(b)))


def mul_ref(a, b):
    return to_bits(sf.f32_mul(to_f32(a), to_f32(b)))


def i8mul_ref(q, b):
    signed = q - 256 if q >= 128 else q
    return to_bits(sf.f32_mul(sf.i32_to_f32(sf.Int32.from_int(signed)), to_f32(b)))


def recip_ref(length):
    one = to_f32(0x3F800000)
    return to_bits(sf.f32_div(one, sf.ui32_to_f32(sf.UInt32.from_int(length))))


def sqrt_ref(a):
    return to_bits(sf.f32_sqrt(to_f32(a)))


def rcp_ref(a):
    return to_bits(sf.f32_div(to_f32(0x3F800000), to_f32(a)))


def pack(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | (mantissa & 0x7FFFFF)


def add_operands(rng):
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    for _ in range(RANDOM_PAIRS):
        kind = rng.randrange(8)
        a = rng.getrandbits(32)
        if kind == 0:
            b = rng.getrandbits(32)
        elif kind in (1, 2):
            # Close exponents, alignment and sticky bits
            exponent = rng.randrange(1, 254)
            other = min(max(exponent - rng.randrange(0, 30), 0), 254)
            a = pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
            b = pack(rng.getrandbits(1), other, rng.getrandbits(23))
        elif kind == 3:
            # Ties: b is exactly half an ulp of a, or an odd multiple of it
            exponent = rng.randrange(25, 254)
            a = pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
            b = pack(a >> 31 if rng.random() < 0.5 else 1 - (a >> 31), exponent - 24, rng.choice([0, 0, 0x400000]))
        elif kind == 4:
            # Cancellation within a few ulps
            exponent = rng.randrange(0, 255)
            mantissa = rng.getrandbits(23)
            a = pack(rng.getrandbits(1), exponent, mantissa)
            delta = rng.randrange(-8, 9)
            b = ((a ^ 0x80000000) + delta) & 0xFFFFFFFF
            if (b & 0x7F800000) == 0x7F800000:
                b = a ^ 0x80000000
        elif kind == 5:
            # Subnormal operands and results
            a = pack(rng.getrandbits(1), rng.randrange(0, 3), rng.getrandbits(23))
            b = pack(rng.getrandbits(1), rng.randrange(0, 3), rng.getrandbits(23))
        elif kind == 6:
            # Overflow
            a = pack(rng.getrandbits(1), rng.randrange(252, 255), rng.getrandbits(23))
            b = pack(a >> 31, rng.randrange(250, 255), rng.getrandbits(23))
        else:
            b = rng.choice(CORNERS)
            if rng.random() < 0.5:
                a, b = b, a
        pairs.append((a, b))
    return pairs


def mul_operands(rng):
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    for _ in range(RANDOM_PAIRS):
        kind = rng.randrange(7)
        a = rng.getrandbits(32)
        b = rng.getrandbits(32)
        if kind in (1, 2):
            # Exponents near the overflow and underflow edges
            ea = rng.randrange(0, 255)
            target = rng.choice([254, 253, 255, 127, 1, 0, -1, -10, -22, -23, -24, -25, -30])
            eb = min(max(target + 127 - ea, 0), 254)
            a = pack(rng.getrandbits(1), ea, rng.getrandbits(23))
            b = pack(rng.getrandbits(1), eb, rng.getrandbits(23))
        elif kind == 3:
            # Short mantissas give exact ties often
            a = pack(rng.getrandbits(1), rng.randrange(100, 155), rng.getrandbits(12) << 11)
            b = pack(rng.getrandbits(1), rng.randrange(100, 155), rng.getrandbits(13) << 10)
        elif kind == 4:
            # Ties and near-ties in the subnormal range
            a = pack(rng.getrandbits(1), rng.randrange(1, 20), rng.getrandbits(8) << 15)
            b = pack(rng.getrandbits(1), rng.randrange(90, 110), rng.getrandbits(8) << 15)
        elif kind == 5:
            # Subnormal times large
            a = pack(rng.getrandbits(1), 0, rng.getrandbits(23))
            b = pack(rng.getrandbits(1), rng.randrange(127, 254), rng.getrandbits(23))
        elif kind == 6:
            b = rng.choice(CORNERS)
            if rng.random() < 0.5:
                a, b = b, a
        pairs.append((a, b))
    return pairs


def i8mul_scales(rng):
    """Scales that every q is multiplied by."""
    scales = list(CORNERS)
    # Every exponent, so each q meets the overflow edge and the subnormal range
    scales += [pack(rng.getrandbits(1), exponent, rng.getrandbits(23)) for exponent in range(255)]
    scales += [pack(rng.getrandbits(1), exponent, 0x7FFFFF) for exponent in range(244, 255)]
    # Subnormals with the leading one at every position
    scales += [pack(rng.getrandbits(1), 0, (1 << k) | rng.getrandbits(k)) for k in range(23)]
    # Trailing zeros make the dropped bits of q * b a tie for some q
    for zeros in range(8):
        for _ in range(6):
            mantissa = ((rng.getrandbits(23) >> zeros) | 1) << zeros
            scales.append(pack(rng.getrandbits(1), rng.choice([1, 2, 100, 127, 200, 247, 248]), mantissa))
    return scales


def recip_lengths(rng):
    lengths = list(range(1, 4097))
    lengths += [1 << k for k in range(13, 24)]
    lengths += [(1 << k) + d for k in range(13, 24) for d in (-1, 1)]
    lengths += [MAX_LEN, MAX_LEN - 1, 3 << 22, 5 << 20, 0xAAAAAA, 0x555555]
    lengths += [rng.randrange(1, MAX_LEN + 1) for _ in range(RANDOM_LENGTHS)]
    return [n for n in lengths if 1 <= n <= MAX_LEN]


def unary_operands(rng):
    """Operands of the square root and general reciprocal cores."""
    values = list(CORNERS)
    # Every exponent of both signs, with edge and random significands
    for exponent in range(256):
        for sign in (0, 1):
            values += [pack(sign, exponent, m) for m in (0, 1, 0x400000, 0x7FFFFF)]
            values += [pack(sign, exponent, rng.getrandbits(23)) for _ in range(MANTISSAS_PER_EXPONENT)]
    # Subnormals with the leading one at every position
    for k in range(23):
        for sign in (0, 1):
            values += [pack(sign, 0, (1 << k) | rng.getrandbits(k)) for _ in range(4)]
            values.append(pack(sign, 0, 1 << k))
    # Squares and near-squares, and reciprocals near the overflow and underflow edges
    for _ in range(2000):
        square = to_bits(sf.ui32_to_f32(sf.UInt32.from_int(rng.randrange(1, 4096) ** 2)))
        value = square + (rng.randrange(-60, 50) << 24)
        values += [value, value + 1, value - 1]
    values += [pack(rng.getrandbits(1), rng.choice([0, 1, 252, 253, 254]), rng.getrandbits(23)) for _ in range(4000)]
    values += [rng.getrandbits(32) for _ in range(RANDOM_UNARY)]
    return [v & 0xFFFFFFFF for v in values]


def write_vectors():
    rng = random.Random(20240611)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    counts = {}
    with open(os.path.join(BUILD, "fp_add.hex"), "w") as handle:
        pairs = add_operands(rng)
        for a, b in pairs:
            handle.write("%08x %08x %08x\n" % (a, b, add_ref(a, b)))
        counts["add"] = len(pairs)
    with open(os.path.join(BUILD, "fp_mul.hex"), "w") as handle:
        pairs = mul_operands(rng)
        for a, b in pairs:
            handle.write("%08x %08x %08x\n" % (a, b, mul_ref(a, b)))
        counts["mul"] = len(pairs)
    with open(os.path.join(BUILD, "fp_i8mul.hex"), "w") as handle:
        scales = i8mul_scales(rng)
        for b in scales:
            for q in range(256):
                handle.write("%02x %08x %08x\n" % (q, b, i8mul_ref(q, b)))
        counts["i8mul"] = 256 * len(scales)
    with open(os.path.join(BUILD, "fp_recip.hex"), "w") as handle:
        lengths = recip_lengths(rng)
        for n in lengths:
            handle.write("%06x %08x\n" % (n, recip_ref(n)))
        counts["recip"] = len(lengths)
    operands = unary_operands(rng)
    with open(os.path.join(BUILD, "fp_sqrt.hex"), "w") as handle:
        for a in operands:
            handle.write("%08x %08x\n" % (a, sqrt_ref(a)))
        counts["sqrt"] = len(operands)
    with open(os.path.join(BUILD, "fp_rcp.hex"), "w") as handle:
        for a in operands:
            handle.write("%08x %08x\n" % (a, rcp_ref(a)))
        counts["rcp"] = len(operands)
    return counts


def self_check():
    """A few values worked by hand, so a broken SoftFloat binding cannot pass."""
    known = [
        (add_ref(0x3F800000, 0x33800000), 0x3F800000),   # 1 + 2^-24 ties to even
        (add_ref(0x3F800001, 0x33800000), 0x3F800002),   # odd neighbour rounds up
        (add_ref(0x80000000, 0x80000000), 0x80000000),
        (add_ref(0x80000000, 0x00000000), 0x00000000),
        (add_ref(0x3F800000, 0xBF800000), 0x00000000),
        (add_ref(0x7F800000, 0xFF800000), QNAN),
        (add_ref(0x7F7FFFFF, 0x7F7FFFFF), 0x7F800000),
        (add_ref(0x00800000, 0x80000001), 0x007FFFFF),
        (mul_ref(0x00000000, 0x7F800000), QNAN),
        (mul_ref(0x80000000, 0x3F800000), 0x80000000),
        (mul_ref(0x00800000, 0x3F000000), 0x00400000),
        (mul_ref(0x40400000, 0x3EAAAAAB), 0x3F800000),
        (i8mul_ref(0x00, 0xBF800000), 0x80000000),    # 0 times a negative scale is -0
        (i8mul_ref(0xFF, 0x00000000), 0x80000000),
        (i8mul_ref(0x00, 0x7F800000), QNAN),
        (i8mul_ref(0x80, 0x7F000000), 0xFF800000),    # -128 * 2^127 overflows
        (i8mul_ref(0x03, 0x00000001), 0x00000003),
        (i8mul_ref(0x03, 0x3F800001), 0x40400002),    # 3 + 3 * 2^-23 ties to even
        (i8mul_ref(0x05, 0x7FC00001), QNAN),
        (recip_ref(1), 0x3F800000),
        (recip_ref(3), 0x3EAAAAAB),
        (recip_ref(MAX_LEN), 0x33800001),
        (sqrt_ref(0x40800000), 0x40000000),   # sqrt(4) = 2
        (sqrt_ref(0x80000000), 0x80000000),   # sqrt(-0) = -0
        (sqrt_ref(0xBF800000), QNAN),
        (sqrt_ref(0x7F800000), 0x7F800000),
        (sqrt_ref(0x00000001), 0x1A3504F3),   # sqrt(2^-149)
        (rcp_ref(0x40400000), 0x3EAAAAAB),    # 1/3
        (rcp_ref(0x80000000), 0xFF800000),
        (rcp_ref(0xFF800000), 0x80000000),
        (rcp_ref(0x7F000000), 0x00400000),    # 1/2^127 is subnormal
        (rcp_ref(0x00400000), 0x7F000000),
        (rcp_ref(0x00200000), 0x7F800000),    # 1/2^-128 overflows
        (rcp_ref(0x00000001), 0x7F800000),
    ]
    for got, want in known:
        if got != want:
            fail("reference self-check gave %08x, expected %08x" % (got, want))


def recip_latency():
    path = os.path.join(ROOT, "rtl", "common", "emp_fp32_recip.v")
    with open(path) as handle:
        match = re.search(r"parameter\s+(?:integer\s+|int\s+)?LATENCY\s*=\s*(\d+)", handle.read())
    if not match:
        fail("no LATENCY parameter default found in emp_fp32_recip")
    return int(match.group(1))


def main():
    missing = [c for c in CORES if not os.path.exists(os.path.join(ROOT, "rtl", "common", c + ".v"))]
    if missing:
        fail("FP cores not found in rtl/common: " + ", ".join(missing))
    os.makedirs(BUILD, exist_ok=True)
    self_check()
    counts = write_vectors()
    latency = recip_latency()
    print("vectors: %d additions, %d multiplications, %d INT8 scalings, %d reciprocals, %d square roots, "
          "%d general reciprocals; reciprocal latency %d" %
          (counts["add"], counts["mul"], counts["i8mul"], counts["recip"], counts["sqrt"], counts["rcp"], latency))

    mdir = os.path.join(BUILD, "fpcheck")
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-Irtl/include", "-y", "rtl/common", "--x-assign", "unique", "--x-initial", "unique",
             "-j", os.environ.get("JOBS", str(os.cpu_count() or 1)), "-CFLAGS", "-O1", "-GRECIP_LATENCY=%d" % latency,
             "--top-module", "tb_fp_cores", "-Mdir", mdir, "-o", "Vtb", HARNESS] + \
            [os.path.join("rtl", "common", c + ".v") for c in CORES]
    result = subprocess.run(build, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        print("\n".join((result.stdout + result.stderr).splitlines()[-40:]))
        fail("harness build failed")

    run = [os.path.join(mdir, "Vtb"), "+verilator+rand+reset+2", "+verilator+seed+1", "+vectors=" + BUILD]
    result = subprocess.run(run, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    print("\n".join(line for line in output.splitlines() if line.strip() and not line.startswith("- ")))
    if result.returncode != 0 or not re.search(r"^TEST PASSED$", result.stdout, re.M):
        fail("harness reported a mismatch")


if __name__ == "__main__":
    main()
