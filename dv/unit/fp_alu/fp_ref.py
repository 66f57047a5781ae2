"""Exact-arithmetic reference for the FP atomics FADD, FMIN and FMAX."""

import math
from dataclasses import dataclass
from fractions import Fraction


@dataclass(frozen=True)
class Format:
    name: str
    exp_bits: int
    frac_bits: int

    @property
    def width(self):
        return 1 + self.exp_bits + self.frac_bits

    @property
    def bias(self):
        return (1 << (self.exp_bits - 1)) - 1

    @property
    def exp_all_ones(self):
        return (1 << self.exp_bits) - 1

    @property
    def precision(self):
        return self.frac_bits + 1

    @property
    def quiet_nan(self):
        return (self.exp_all_ones << self.frac_bits) | (1 << (self.frac_bits - 1))

    def fields(self, bits):
        sign = (bits >> (self.width - 1)) & 1
        exponent = (bits >> self.frac_bits) & self.exp_all_ones
        fraction = bits & ((1 << self.frac_bits) - 1)
        return sign, exponent, fraction

    def make(self, sign, exponent, fraction):
        return (sign << (self.width - 1)) | (exponent << self.frac_bits) | fraction

    def is_nan(self, bits):
        _, exponent, fraction = self.fields(bits)
        return exponent == self.exp_all_ones and fraction != 0

    def is_inf(self, bits):
        _, exponent, fraction = self.fields(bits)
        return exponent == self.exp_all_ones and fraction == 0


FORMATS = {
    "fp64": Format("fp64", 11, 52),
    "fp32": Format("fp32", 8, 23),
    "fp16": Format("fp16", 5, 10),
    "bf16": Format("bf16", 8, 7),
}


def decode(fmt, bits):
    """Finite value as (sign, integer significand, power of two)."""
    sign, exponent, fraction = fmt.fields(bits)
    if exponent == 0:
        return sign, fraction, 1 - fmt.bias - fmt.frac_bits
    return sign, fraction | (1 << fmt.frac_bits), exponent - fmt.bias - fmt.frac_bits


def round_to_format(fmt, sign, magnitude, power):
    """Round sign * magnitude * 2**power (magnitude > 0) to nearest, ties to even."""
    top = magnitude.bit_length() - 1 + power  # floor(log2(value))
    emin = 1 - fmt.bias
    scale = max(top, emin) - fmt.frac_bits  # exponent of one unit in the last place
    shift = scale - power
    if shift <= 0:
        significand = magnitude << -shift
    else:
        significand = magnitude >> shift
        remainder = magnitude - (significand << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and significand & 1):
            significand += 1
    if significand >> fmt.precision:
        significand >>= 1
        scale += 1
    if significand >> fmt.frac_bits == 0:
        return fmt.make(sign, 0, significand)
    biased = scale + fmt.frac_bits + fmt.bias
    if biased >= fmt.exp_all_ones:
        return fmt.make(sign, fmt.exp_all_ones, 0)
    return fmt.make(sign, biased, significand - (1 << fmt.frac_bits))


def fadd(fmt, a, b):
    if fmt.is_nan(a) or fmt.is_nan(b):
        return fmt.quiet_nan
    a_sign = a >> (fmt.width - 1)
    b_sign = b >> (fmt.width - 1)
    if fmt.is_inf(a) and fmt.is_inf(b):
        return a if a_sign == b_sign else fmt.quiet_nan
    if fmt.is_inf(a):
        return a
    if fmt.is_inf(b):
        return b
    _, a_mag, a_pow = decode(fmt, a)
    _, b_mag, b_pow = decode(fmt, b)
    power = min(a_pow, b_pow)
    total = (-1) ** a_sign * (a_mag << (a_pow - power)) + (-1) ** b_sign * (b_mag << (b_pow - power))
    if total == 0:
        return fmt.make(a_sign & b_sign, 0, 0)
    return round_to_format(fmt, int(total < 0), abs(total), power)


def value(fmt, bits):
    """Exact value of a non-NaN encoding."""
    sign = bits >> (fmt.width - 1)
    if fmt.is_inf(bits):
        return -math.inf if sign else math.inf
    _, magnitude, power = decode(fmt, bits)
    exact = Fraction(magnitude) * Fraction(2) ** power
    return -exact if sign else exact


def less(fmt, a, b):
    """Order of two non-NaN values, with -0 below +0."""
    a_value = value(fmt, a)
    b_value = value(fmt, b)
    if a_value == b_value:
        return (a >> (fmt.width - 1)) > (b >> (fmt.width - 1))
    return a_value < b_value


def fmin(fmt, a, b):
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.quiet_nan
    if fmt.is_nan(a):
        return b
    if fmt.is_nan(b):
        return a
    return a if less(fmt, a, b) or a == b else b


def fmax(fmt, a, b):
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.quiet_nan
    if fmt.is_nan(a):
        return b
    if fmt.is_nan(b):
        return a
    return b if less(fmt, a, b) else a


OPS = {"fadd": fadd, "fmin": fmin, "fmax": fmax}
