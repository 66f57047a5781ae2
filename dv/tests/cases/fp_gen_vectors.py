#!/usr/bin/env python3
"""Generate the FP atomics vector files fp_vectors_<fmt>.txt.

Every expected value is computed twice, by softfloatpy (Berkeley SoftFloat)
and by the exact-arithmetic reference in dv/unit/fp_alu/fp_ref.py, and the
run stops on the first disagreement. SoftFloat has no BF16 add, so the BF16
softfloatpy value is an FP32 add of the widened operands followed by one
rounding to BF16. The FP32 sum is exact or carries at least 2p+2 bits for
BF16's p = 8, so the second rounding cannot differ from a direct one.

With --check the files are regenerated in memory and compared with the
files on disk instead of being written.
"""

import argparse
import os
import random
import sys

import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(HERE, "..", "..", "unit", "fp_alu"))

import fp_ref  # noqa: E402

FADD_COUNT = 4000
MINMAX_COUNT = 2000
FORMAT_ORDER = ["fp64", "fp32", "fp16", "bf16"]


# SOFTFLOAT SIDE

def _sf_value(fmt, bits):
    raw = bits.to_bytes(fmt.width // 8, "big")
    if fmt.name == "fp64":
        return sf.Float64.from_bytes(raw)
    if fmt.name == "fp32":
        return sf.Float32.from_bytes(raw)
    if fmt.name == "fp16":
        return sf.Float16.from_bytes(raw)
    return sf.bf16_to_f32(sf.BFloat16.from_bytes(raw))


def _sf_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def softfloat_fadd(fmt, a, b):
    x = _sf_value(fmt, a)
    y = _sf_value(fmt, b)
    if fmt.name == "fp64":
        result = _sf_bits(sf.f64_add(x, y))
    elif fmt.name == "fp32":
        result = _sf_bits(sf.f32_add(x, y))
    elif fmt.name == "fp16":
        result = _sf_bits(sf.f16_add(x, y))
    else:
        result = _sf_bits(sf.f32_to_bf16(sf.f32_add(x, y)))
    # Payloads are never propagated
    return fmt.quiet_nan if fmt.is_nan(result) else result


def _sf_less(fmt, a, b):
    x = _sf_value(fmt, a)
    y = _sf_value(fmt, b)
    prefix = {"fp64": "f64", "fp16": "f16"}.get(fmt.name, "f32")
    if getattr(sf, prefix + "_eq")(x, y):
        return (a >> (fmt.width - 1)) > (b >> (fmt.width - 1))
    return getattr(sf, prefix + "_lt_quiet")(x, y)


def softfloat_minmax(fmt, a, b, want_min):
    prefix = {"fp64": "f64", "fp16": "f16"}.get(fmt.name, "f32")
    a_nan = getattr(sf, prefix + "_is_nan")(_sf_value(fmt, a))
    b_nan = getattr(sf, prefix + "_is_nan")(_sf_value(fmt, b))
    if a_nan and b_nan:
        return fmt.quiet_nan
    if a_nan:
        return b
    if b_nan:
        return a
    a_less = _sf_less(fmt, a, b)
    if want_min:
        return a if a_less or a == b else b
    return b if a_less else a


SOFTFLOAT = {
    "fadd": softfloat_fadd,
    "fmin": lambda fmt, a, b: softfloat_minmax(fmt, a, b, True),
    "fmax": lambda fmt, a, b: softfloat_minmax(fmt, a, b, False),
}


# OPERAND SOURCES

class Source:
    def __init__(self, fmt, rng):
        self.fmt = fmt
        self.rng = rng
        self.frac_mask = (1 << fmt.frac_bits) - 1
        self.emax = fmt.exp_all_ones - 1  # largest finite exponent field

    def sign(self):
        return self.rng.getrandbits(1)

    def fraction(self):
        pick = self.rng.random()
        f = self.fmt.frac_bits
        if pick < 0.55:
            return self.rng.getrandbits(f)
        if pick < 0.65:
            return self.frac_mask
        if pick < 0.72:
            return 0
        if pick < 0.80:
            return 1 << self.rng.randrange(f)
        if pick < 0.88:
            return self.frac_mask ^ self.rng.getrandbits(self.rng.randrange(1, f + 1))
        return self.rng.getrandbits(f) & self.rng.getrandbits(f) & self.rng.getrandbits(f)

    def normal(self, low=1, high=None, sign=None):
        high = self.emax if high is None else high
        sign = self.sign() if sign is None else sign
        return self.fmt.make(sign, self.rng.randint(low, high), self.fraction())

    def subnormal(self, sign=None):
        sign = self.sign() if sign is None else sign
        fraction = self.fraction() or 1
        return self.fmt.make(sign, 0, fraction)

    def zero(self, sign=None):
        return self.fmt.make(self.sign() if sign is None else sign, 0, 0)

    def inf(self, sign=None):
        return self.fmt.make(self.sign() if sign is None else sign, self.fmt.exp_all_ones, 0)

    def qnan(self):
        payload = self.rng.getrandbits(self.fmt.frac_bits - 1) if self.rng.random() < 0.7 else 0
        fraction = (1 << (self.fmt.frac_bits - 1)) | payload
        return self.fmt.make(self.sign(), self.fmt.exp_all_ones, fraction)

    def snan(self):
        payload = self.rng.getrandbits(self.fmt.frac_bits - 1) or 1
        return self.fmt.make(self.sign(), self.fmt.exp_all_ones, payload)

    def nan(self):
        return self.qnan() if self.rng.random() < 0.5 else self.snan()

    def corner(self):
        fmt = self.fmt
        s = self.sign()
        return self.rng.choice([
            fmt.make(s, 0, 0),
            fmt.make(s, 0, 1),
            fmt.make(s, 0, self.frac_mask),
            fmt.make(s, 1, 0),
            fmt.make(s, 1, 1),
            fmt.make(s, self.emax, self.frac_mask),
            fmt.make(s, self.emax, 0),
            fmt.make(s, fmt.bias, 0),
            fmt.make(s, fmt.bias, self.frac_mask),
            self.inf(s),
            self.qnan(),
            self.snan(),
            self.subnormal(s),
            self.normal(1, 3),
            self.normal(self.emax - 2, self.emax),
            self.normal(),
        ])

    def random_bits(self):
        return self.rng.getrandbits(self.fmt.width)

    def near(self, value, distance):
        """A value whose exponent field is within distance of the one given."""
        _, exponent, _ = self.fmt.fields(value)
        low = max(1, exponent - distance)
        high = min(self.emax, exponent + distance)
        return self.normal(low, high)


# FADD PAIRS

def fadd_directed(fmt):
    emax = fmt.exp_all_ones - 1
    frac_mask = (1 << fmt.frac_bits) - 1
    m = fmt.make
    one = m(0, fmt.bias, 0)
    return [
        (m(0, fmt.exp_all_ones, 0), m(1, fmt.exp_all_ones, 0)),  # inf - inf
        (m(1, fmt.exp_all_ones, 0), m(0, fmt.exp_all_ones, 0)),
        (m(0, fmt.exp_all_ones, 1), one),  # signaling NaN
        (one, m(1, fmt.exp_all_ones, 1 << (fmt.frac_bits - 1))),  # negative quiet NaN
        (m(0, fmt.exp_all_ones, 0), m(0, fmt.exp_all_ones, 0)),
        (m(0, 1, 1), m(1, 1, 0)),  # normal difference gives the smallest subnormal
        (m(1, 2, 0), m(0, 1, frac_mask)),  # difference of normals gives a subnormal
        (m(0, 0, frac_mask), m(0, 0, 1)),  # subnormal sum carries into the smallest normal
        (m(0, 0, frac_mask), m(0, 0, frac_mask)),
        (m(1, 0, 3), m(0, 0, 1)),
        (one, m(1, fmt.bias, 0)),  # x + (-x)
        (m(0, 0, 0), m(1, 0, 0)),
        (m(1, 0, 0), m(0, 0, 0)),
        (m(1, 0, 0), m(1, 0, 0)),
        (m(0, 0, 0), m(0, 0, 0)),
        (m(0, emax, frac_mask), m(0, emax, frac_mask)),  # overflow
        (m(0, emax, frac_mask), m(0, emax - fmt.precision, 0)),  # tie at the top rounds to infinity
        (m(1, emax, frac_mask), m(1, emax - fmt.precision, frac_mask)),
        (m(0, emax, frac_mask), m(0, emax - fmt.precision - 1, frac_mask)),
        (one, m(0, fmt.bias - fmt.precision, 0)),  # tie to even, stays
        (m(0, fmt.bias, 1), m(0, fmt.bias - fmt.precision, 0)),  # tie to even, rounds up
        (m(0, fmt.bias, frac_mask), m(0, fmt.bias - fmt.precision, 0)),  # rounds to the next binade
        (one, m(1, fmt.bias - fmt.precision - 1, 0)),  # subtraction with borrow into the guard
    ]


def fadd_tie(src):
    fmt, rng = src.fmt, src.rng
    p = fmt.precision
    distance = rng.randint(1, p)
    high_exp = rng.randint(distance + 1, src.emax - 1)
    big = src.normal(high_exp, high_exp)
    significand = (1 << fmt.frac_bits) | src.fraction()
    significand = ((significand >> distance) << distance) | (1 << (distance - 1))
    significand |= 1 << fmt.frac_bits
    nudge = rng.choice([0, 0, 0, 1, -1])
    significand = min(max(significand + nudge, 1 << fmt.frac_bits), (1 << p) - 1)
    small = fmt.make(src.sign(), high_exp - distance, significand & src.frac_mask)
    return (big, small) if rng.random() < 0.5 else (small, big)


def fadd_pair(src):
    fmt, rng = src.fmt, src.rng
    p = fmt.precision
    pick = rng.random()
    if pick < 0.14:
        return src.corner(), src.corner()
    if pick < 0.22:
        return src.random_bits(), src.random_bits()
    if pick < 0.40:
        a = src.normal()
        return a, src.near(a, rng.choice([0, 0, 1, 1, 2, 3, p - 1, p, p + 1, p + 2]))
    if pick < 0.44:
        a = src.normal() if rng.random() < 0.8 else src.subnormal()
        return a, a ^ (1 << (fmt.width - 1))
    if pick < 0.56:
        return fadd_tie(src)
    if pick < 0.62:
        return src.subnormal(), src.subnormal()
    if pick < 0.67:
        a = src.subnormal()
        return a, src.normal(1, min(p + 2, src.emax))
    if pick < 0.75:
        a = src.normal(1, 3)
        return a, src.normal(1, 3, sign=1 - (a >> (fmt.width - 1)))
    if pick < 0.81:
        s = src.sign()
        return src.normal(src.emax - 1, src.emax, s), src.normal(src.emax - p - 1, src.emax, s)
    if pick < 0.87:
        operand = src.inf() if rng.random() < 0.4 else src.nan()
        other = rng.choice([src.normal(), src.inf(), src.nan(), src.zero(), src.subnormal()])
        return (operand, other) if rng.random() < 0.5 else (other, operand)
    if pick < 0.92:
        other = rng.choice([src.normal(), src.subnormal(), src.zero(), src.corner()])
        return (src.zero(), other) if rng.random() < 0.5 else (other, src.zero())
    a = src.normal(p + 70 if p + 70 < src.emax else src.emax // 2)
    _, exponent, _ = fmt.fields(a)
    distance = rng.choice([p + 1, p + 2, p + 3, rng.randint(p + 4, 70)])
    b_exp = max(exponent - distance, 0)
    b = fmt.make(src.sign(), b_exp, src.fraction() or (1 if b_exp == 0 else 0))
    return (a, b) if rng.random() < 0.5 else (b, a)


# FMIN AND FMAX PAIRS

def minmax_directed(fmt):
    m = fmt.make
    one = m(0, fmt.bias, 0)
    qnan = fmt.quiet_nan
    snan = m(0, fmt.exp_all_ones, 1)
    return [
        (m(0, 0, 0), m(1, 0, 0)),
        (m(1, 0, 0), m(0, 0, 0)),
        (qnan, one),
        (one, qnan),
        (snan, m(1, fmt.bias, 0)),
        (m(1, 0, 1), snan | (1 << (fmt.width - 1))),
        (qnan, snan),
        (snan, snan),
        (m(0, 0, 1), m(1, 0, 1)),
        (m(1, fmt.exp_all_ones, 0), m(0, fmt.exp_all_ones, 0)),
    ]


def minmax_pair(src):
    fmt, rng = src.fmt, src.rng
    pick = rng.random()
    if pick < 0.25:
        return src.corner(), src.corner()
    if pick < 0.40:
        return src.random_bits(), src.random_bits()
    if pick < 0.60:
        a = src.normal()
        _, exponent, _ = fmt.fields(a)
        return a, src.normal(exponent, exponent) if rng.random() < 0.7 else src.near(a, 1)
    if pick < 0.75:
        nan = src.nan()
        other = rng.choice([src.normal(), src.subnormal(), src.zero(), src.inf(), src.nan()])
        return (nan, other) if rng.random() < 0.5 else (other, nan)
    if pick < 0.82:
        other = rng.choice([src.zero(), src.subnormal(), src.normal()])
        return (src.zero(), other) if rng.random() < 0.5 else (other, src.zero())
    if pick < 0.87:
        a = src.corner()
        return a, a
    if pick < 0.92:
        a = rng.choice([src.normal(), src.subnormal(), src.inf()])
        return a, a ^ (1 << (fmt.width - 1))
    return src.subnormal(), rng.choice([src.subnormal(), src.normal(1, 2)])


# FILES

def vectors_for(name, seed):
    fmt = fp_ref.FORMATS[name]
    rng = random.Random(seed)
    src = Source(fmt, rng)
    plan = [
        ("fadd", fadd_directed(fmt), fadd_pair, FADD_COUNT),
        ("fmin", minmax_directed(fmt), minmax_pair, MINMAX_COUNT),
        ("fmax", minmax_directed(fmt), minmax_pair, MINMAX_COUNT),
    ]
    lines = []
    for op, directed, draw, count in plan:
        pairs = list(directed)
        while len(pairs) < count:
            pairs.append(draw(src))
        for a, b in pairs:
            expected = fp_ref.OPS[op](fmt, a, b)
            reference = SOFTFLOAT[op](fmt, a, b)
            if expected != reference:
                raise SystemExit(f"{name} {op} {a:x} {b:x}: reference {expected:x}, softfloat {reference:x}")
            digits = fmt.width // 4
            lines.append(f"{op} {a:0{digits}x} {b:0{digits}x} {expected:0{digits}x}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1, help="seed of the first format, the others follow")
    parser.add_argument("--out", default=HERE, help="output folder")
    parser.add_argument("--check", action="store_true", help="compare with the files on disk")
    args = parser.parse_args()

    command = "python3 dv/tests/cases/fp_gen_vectors.py" + (f" --seed {args.seed}" if args.seed != 1 else "")
    stale = 0
    for index, name in enumerate(FORMAT_ORDER):
        text = "\n".join(
            [f"# generated by: {command}", "# op old operand expected"] + vectors_for(name, args.seed + index)
        ) + "\n"
        path = os.path.join(args.out, f"fp_vectors_{name}.txt")
        if args.check:
            with open(path) as handle:
                same = handle.read() == text
            print(f"{path}: {'matches' if same else 'differs'}")
            stale += not same
        else:
            with open(path, "w") as handle:
                handle.write(text)
            print(f"{path}: {text.count(chr(10)) - 2} vectors")
    if args.check:
        print(f"{len(FORMAT_ORDER) - stale} passed, {stale} failed")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
