#!/usr/bin/env python3

import os
import random
import sys

import softfloatpy as sf

FORMATS = {
    "fp64": (11, 52),
    "fp32": (8, 23),
    "fp16": (5, 10),
    "bf16": (8, 7),
}

CANONICAL_NAN = {"fp64": 0x7FF8000000000000, "fp32": 0x7FC00000, "fp16": 0x7E00, "bf16": 0x7FC0}

SOFT_TYPES = {"fp64": (sf.Float64, 8), "fp32": (sf.Float32, 4), "fp16": (sf.Float16, 2)}


def to_soft(fmt, bits):
    cls, size = SOFT_TYPES[fmt]
    return cls.from_bytes(bits.to_bytes(size, "big"))


def from_soft(value):
    return int.from_bytes(value.to_bytes(), "big")


def bf16_to_f32(bits):
    widened = bits << 16
    check = from_soft(sf.bf16_to_f32(sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))))
    if not is_nan("bf16", bits):
        assert check == widened, (hex(bits), hex(check))
    return sf.Float32.from_bytes(widened.to_bytes(4, "big"))


def f32_to_bf16(bits):
    """Round to nearest even from FP32 bits; NaN becomes canonical."""
    if is_nan("fp32", bits):
        return CANONICAL_NAN["bf16"]
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) >> 16
    soft = from_soft(sf.f32_to_bf16(sf.Float32.from_bytes(bits.to_bytes(4, "big"))))
    assert soft == rounded, (hex(bits), hex(soft), hex(rounded))
    return rounded


def fields(fmt):
    e, m = FORMATS[fmt]
    return e, m, (1 << (e - 1)) - 1, (1 << e) - 1


def make(fmt, sign, exp, frac):
    e, m, _, _ = fields(fmt)
    return (sign << (e + m)) | (exp << m) | frac


def is_nan(fmt, x):
    e, m, _, emax = fields(fmt)
    return ((x >> m) & emax) == emax and (x & ((1 << m) - 1)) != 0


def is_zero(fmt, x):
    e, m, _, _ = fields(fmt)
    return x & ((1 << (e + m)) - 1) == 0


def sign_of(fmt, x):
    e, m, _, _ = fields(fmt)
    return x >> (e + m)


def soft_add(fmt, a, b):
    # softfloatpy converts BF16 but has no BF16 arithmetic. The BF16 sum is
    # the FP32 sum of the exactly widened operands, narrowed by f32_to_bf16
    # above. FP32 keeps 24 bits against 8 over the same exponent range, so the
    # double rounding is innocuous (24 >= 2 * 8 + 2).
    if fmt == "bf16":
        result = f32_to_bf16(from_soft(sf.f32_add(bf16_to_f32(a), bf16_to_f32(b))))
    else:
        result = from_soft({"fp64": sf.f64_add, "fp32": sf.f32_add, "fp16": sf.f16_add}[fmt](
            to_soft(fmt, a), to_soft(fmt, b)))
    return CANONICAL_NAN[fmt] if is_nan(fmt, result) else result


def soft_less(fmt, a, b):
    if fmt == "bf16":
        return sf.f32_lt_quiet(bf16_to_f32(a), bf16_to_f32(b))
    return {"fp64": sf.f64_lt_quiet, "fp32": sf.f32_lt_quiet, "fp16": sf.f16_lt_quiet}[fmt](
        to_soft(fmt, a), to_soft(fmt, b))


def soft_minmax(fmt, a, b, want_max):
    if is_nan(fmt, a) and is_nan(fmt, b):
        return CANONICAL_NAN[fmt]
    if is_nan(fmt, a):
        return b
    if is_nan(fmt, b):
        return a
    if is_zero(fmt, a) and is_zero(fmt, b):
        negative = a if sign_of(fmt, a) else b
        positive = b if sign_of(fmt, a) else a
        return positive if want_max else negative
    if soft_less(fmt, a, b):
        return b if want_max else a
    if soft_less(fmt, b, a):
        return a if want_max else b
    return a


def specials(fmt):
    e, m, bias, emax = fields(fmt)
    fmask = (1 << m) - 1
    values = [
        0,
        1,
        2,
        fmask,
        fmask - 1,
        make(fmt, 0, 1, 0),
        make(fmt, 0, 1, 1),
        make(fmt, 0, 1, fmask),
        make(fmt, 0, 2, 0),
        make(fmt, 0, bias, 0),
        make(fmt, 0, bias, 1),
        make(fmt, 0, bias, fmask),
        make(fmt, 0, bias - 1, fmask),
        make(fmt, 0, bias + 1, 0),
        make(fmt, 0, emax - 1, fmask),
        make(fmt, 0, emax - 1, fmask - 1),
        make(fmt, 0, emax - 1, 0),
        make(fmt, 0, emax, 0),
        make(fmt, 0, emax, 1 << (m - 1)),
        make(fmt, 0, emax, 1),
        make(fmt, 0, emax, (1 << (m - 1)) | 5),
    ]
    return values + [v | (1 << (e + m)) for v in values]


def random_finite(fmt, rng, exp_lo=0, exp_hi=None):
    e, m, _, emax = fields(fmt)
    exp_hi = emax - 1 if exp_hi is None else exp_hi
    exp = rng.randint(max(0, exp_lo), min(emax - 1, exp_hi))
    return make(fmt, rng.randint(0, 1), exp, rng.getrandbits(m))


def power_of_two(fmt, sign, unbiased):
    """sign * 2**unbiased if representable, else None."""
    e, m, bias, emax = fields(fmt)
    biased = unbiased + bias
    if 1 <= biased < emax:
        return make(fmt, sign, biased, 0)
    step = unbiased - (1 - bias - m)
    if 0 <= step < m:
        return make(fmt, sign, 0, 1 << step)
    return None


def add_pairs(fmt, rng, count):
    e, m, bias, emax = fields(fmt)
    fmask = (1 << m) - 1
    pairs = []

    # ties: b is half an ulp of a, or one and a half
    while len(pairs) < count // 6:
        a = random_finite(fmt, rng, 1)
        ea = (a >> m) & emax
        b = power_of_two(fmt, rng.randint(0, 1), ea - bias - m - 1)
        if b is None:
            continue
        if rng.random() < 0.3:
            b = soft_add(fmt, b, soft_add(fmt, b, b))
        pairs.append((a, b))

    # cancellation: nearly equal magnitudes of opposite sign
    for _ in range(count // 6):
        a = random_finite(fmt, rng, 1)
        ea = (a >> m) & emax
        eb = max(1, min(emax - 1, ea + rng.choice([-1, 0, 0, 0, 1])))
        frac = (a & fmask) ^ rng.getrandbits(rng.randint(1, m))
        b = make(fmt, 1 - sign_of(fmt, a), eb, frac & fmask)
        pairs.append((a, b))

    # overflow and the largest finite values
    for _ in range(count // 12):
        s = rng.randint(0, 1)
        a = make(fmt, s, emax - 1 - rng.randint(0, 1), rng.getrandbits(m))
        b = make(fmt, s, emax - 1 - rng.randint(0, 2), rng.getrandbits(m))
        pairs.append((a, b))

    # subnormal operands and results
    for _ in range(count // 6):
        a = random_finite(fmt, rng, 0, 2)
        b = random_finite(fmt, rng, 0, 2)
        pairs.append((a, b))

    # every exponent distance up to the guard bits and past them
    for _ in range(count // 4):
        a = random_finite(fmt, rng)
        ea = (a >> m) & emax
        eb = ea - rng.randint(0, m + 4)
        if eb < 0:
            eb = 0
        b = make(fmt, rng.randint(0, 1), eb, rng.getrandbits(m))
        pairs.append((a, b) if rng.random() < 0.5 else (b, a))

    # any encoding
    while len(pairs) < count:
        pairs.append((rng.getrandbits(1 + e + m), rng.getrandbits(1 + e + m)))
    return pairs


def write_format(fmt, directory, count):
    rng = random.Random(0x5A4D + len(fmt) * 31 + sum(map(ord, fmt)))
    width = (1 + sum(FORMATS[fmt]) + 3) // 4
    lines = []

    def emit(op, a, b):
        if op == "add":
            r = soft_add(fmt, a, b)
        else:
            r = soft_minmax(fmt, a, b, op == "max")
        lines.append(f"{op} {a:0{width}x} {b:0{width}x} {r:0{width}x}")

    corners = specials(fmt)
    for a in corners:
        for b in corners:
            for op in ("add", "min", "max"):
                emit(op, a, b)
    for a, b in add_pairs(fmt, rng, count):
        emit("add", a, b)
    for _ in range(count // 4):
        a = random_finite(fmt, rng) if rng.random() < 0.8 else rng.choice(corners)
        b = random_finite(fmt, rng) if rng.random() < 0.8 else rng.choice(corners)
        emit("min", a, b)
        emit("max", a, b)
    if fmt == "bf16":
        emit("add", 0x7F80, 0xFF80)  # NaN sum
        emit("add", 0x0080, 0x8081)  # subnormal sum, -2**-133
        emit("add", 0x0001, 0x0001)
        emit("add", 0x7F7F, 0x7B00)  # overflow by rounding
        emit("add", 0x3F80, 0x3B80)  # tie to even, stays 1.0
        emit("add", 0x3F81, 0x3B80)  # tie to even, rounds up
        assert lines[-6].endswith("7fc0") and lines[-5].endswith("8001")

    path = os.path.join(directory, f"ref_fp_{fmt}.txt")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    return len(lines)


def main():
    # Writes ref_fp_<format>.txt, one "<op> <a> <b> <result>" line per vector.
    directory = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    for fmt in FORMATS:
        n = write_format(fmt, directory, 4000)
        print(f"ref_fp_{fmt}.txt: {n} vectors")


if __name__ == "__main__":
    main()
