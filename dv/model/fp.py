"""Binary32 and binary16 arithmetic of the FP16 layers."""
import math
from fractions import Fraction

import numpy as np

FP16_QNAN = 0x7E00
FP32_MIN_LSB = -149
NO_ANCHOR = -(1 << 40)


def as_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bits_of_f32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def f16_to_f32(bits):
    """FP16 bit patterns to FP32 values, exactly."""
    return np.asarray(bits, dtype=np.uint16).view(np.float16).astype(np.float32)


def f32_to_f16(values):
    """RNE16 of FP32 values as bit patterns, every NaN as 0x7E00."""
    values = np.asarray(values, dtype=np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        bits = values.astype(np.float16).view(np.uint16)
    return np.where(np.isnan(values), np.uint16(FP16_QNAN), bits).astype(np.uint16)


# Terms of a fused sum: sign, significand m, exponent q, NaN and infinity flags
class Terms:
    def __init__(self, sign, m, q, nan, inf):
        self.sign = np.asarray(sign, dtype=np.int64)
        self.m = np.asarray(m, dtype=np.int64)
        self.q = np.asarray(q, dtype=np.int64)
        self.nan = np.asarray(nan, dtype=bool)
        self.inf = np.asarray(inf, dtype=bool)

    @property
    def zero(self):
        return (self.m == 0) & ~self.nan & ~self.inf


def split_f32(values):
    """FP32 values as Terms with value (-1)^s * m * 2^q; specials carry m = 0."""
    bits = bits_of_f32(values).astype(np.int64)
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    special = exponent == 0xFF
    m = np.where(exponent != 0, fraction | (1 << 23), fraction)
    m = np.where(special, 0, m)
    q = np.maximum(exponent, 1) - 150
    return Terms(sign, m, q, special & (fraction != 0), special & (fraction == 0))


def split_f16(bits):
    """FP16 bit patterns as Terms with value (-1)^s * m * 2^q."""
    bits = np.asarray(bits, dtype=np.int64)
    sign = (bits >> 15) & 1
    exponent = (bits >> 10) & 0x1F
    fraction = bits & 0x3FF
    special = exponent == 0x1F
    m = np.where(exponent != 0, fraction | (1 << 10), fraction)
    m = np.where(special, 0, m)
    q = np.maximum(exponent, 1) - 25
    return Terms(sign, m, q, special & (fraction != 0), special & (fraction == 0))


def products(v, u):
    """Exact products of FP32 operands as Terms (NaN for NaN or inf * 0)."""
    a = split_f32(v)
    b = split_f32(u)
    nan = a.nan | b.nan | (a.inf & b.zero) | (b.inf & a.zero)
    inf = (a.inf | b.inf) & ~nan
    m = np.where(nan | inf, 0, a.m * b.m)
    return Terms(a.sign ^ b.sign, m, a.q + b.q, nan, inf)


def bit_length(values):
    """Bit length of non-negative int64 values below 2^62."""
    values = np.asarray(values, dtype=np.int64)
    length = np.frexp(values.astype(np.float64))[1].astype(np.int64)

    # Rounding to float64 can carry into the next power of two
    low = np.maximum(length - 1, 0)
    return np.where((length > 0) & ((values >> low) == 0), length - 1, length)


def round_right(values, shift):
    """values / 2^shift rounded to nearest even, values below 2^62, shift at least 1."""
    values = np.asarray(values, dtype=np.int64)
    clipped = np.clip(shift, 1, 62)
    quotient = values >> clipped
    remainder = values - (quotient << clipped)
    half = np.left_shift(np.int64(1), clipped - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return np.where(shift > 62, 0, quotient + up)


def rne32(negative, magnitude, exponent):
    """RNE32 of (-1)^negative * magnitude * 2^exponent; magnitude below 2^62 (a zero keeps its sign)."""
    magnitude = np.asarray(magnitude, dtype=np.int64)
    exponent = np.asarray(exponent, dtype=np.int64)
    length = bit_length(magnitude)
    lsb = np.maximum(length - 1 + exponent - 23, FP32_MIN_LSB)
    shift = lsb - exponent
    rounded = round_right(magnitude, shift)
    exact = magnitude << np.clip(-shift, 0, 62)
    significand = np.where(shift > 0, rounded, exact)
    with np.errstate(over="ignore"):
        value = np.ldexp(significand.astype(np.float64), lsb).astype(np.float32)
    return np.where(np.asarray(negative, dtype=bool), -value, value).astype(np.float32)


def fsum(terms, width, guard, axis=-1):
    """Fused sum over one axis: anchor, truncation with a jammed sticky bit, one rounding."""
    nan = terms.nan.any(axis=axis)
    positive_inf = (terms.inf & (terms.sign == 0)).any(axis=axis)
    negative_inf = (terms.inf & (terms.sign == 1)).any(axis=axis)
    nan = nan | (positive_inf & negative_inf)
    nonzero = terms.m != 0

    # Window of the largest term
    anchor = np.max(np.where(nonzero, terms.q + width, NO_ANCHOR), axis=axis, keepdims=True)
    low = anchor - width - guard
    shift = terms.q - low
    left = np.clip(shift, 0, guard)
    right = np.clip(-shift, 0, 63)
    truncated = (terms.m << left) >> right
    lost = terms.m & ((np.int64(1) << np.minimum(right, 62)) - 1)
    sticky = (right > 0) & (lost != 0)
    addend = np.where(nonzero, 2 * truncated + sticky, 0)
    total = np.sum(np.where(terms.sign == 1, -addend, addend), axis=axis)
    low = np.squeeze(low, axis=axis)

    # Rounding, then zeros and specials
    result = rne32(total < 0, np.abs(total), np.where(total != 0, low - 1, 0))
    all_zero = ~nonzero.any(axis=axis)
    every_negative = (terms.sign == 1).all(axis=axis)
    zero = np.where(all_zero & every_negative, np.float32(-0.0), np.float32(0.0))
    result = np.where(all_zero | (total == 0), zero, result)
    infinity = np.where(negative_inf, np.float32(-np.inf), np.float32(np.inf))
    result = np.where(positive_inf | negative_inf, infinity, result)
    return np.where(nan, np.float32(np.nan), result).astype(np.float32)


# Python-integer rounding for sums wider than 62 bits
def rne32_int(total, exponent):
    """RNE32 of the Python integer total times 2^exponent (zero gives +0)."""
    total = int(total)
    if total == 0:
        return np.float32(0.0)
    magnitude = abs(total)
    lsb = max(magnitude.bit_length() - 1 + exponent - 23, FP32_MIN_LSB)
    shift = lsb - exponent
    if shift > 0:
        quotient, remainder = divmod(magnitude, 1 << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and quotient & 1):
            quotient += 1
    else:
        quotient = magnitude << -shift
    if lsb + quotient.bit_length() > 128:
        value = np.float32(np.inf)
    else:
        value = np.float32(math.ldexp(quotient, lsb))
    return -value if total < 0 else value


def rne32_fraction(value):
    """RNE32 of an exact rational."""
    value = Fraction(value)
    scaled = abs(value) * (1 << 152)
    whole = scaled.numerator // scaled.denominator
    sticky = int(whole * scaled.denominator != scaled.numerator)
    result = rne32_int(2 * whole + sticky, -153)
    return -result if value < 0 else result
