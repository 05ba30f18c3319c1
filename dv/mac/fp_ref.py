"""Exact FP16-mode dot products of the MAC array, in Python integers."""

FP32_QNAN = 0x7FC00000
P_BITS = 48
G_BITS = 3


def decode(bits):
    """Split FP32 bits into ('nan'|'inf'|'fin', sign, m, q) with value (-1)^s * m * 2^q."""
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return ("nan" if fraction else "inf", sign, 0, 0)
    m = ((1 << 23) if exponent else 0) | fraction
    return ("fin", sign, m, max(exponent, 1) - 150)


def product(v_bits, u_bits):
    """Exact product term of two FP32 operands."""
    kv, sv, mv, qv = decode(v_bits)
    ku, su, mu, qu = decode(u_bits)
    sign = sv ^ su
    if kv == "nan" or ku == "nan":
        return ("nan", 0, 0, 0)
    if kv == "inf" or ku == "inf":
        other_zero = (ku == "fin" and mu == 0) or (kv == "fin" and mv == 0)
        return ("nan", 0, 0, 0) if other_zero else ("inf", sign, 0, 0)
    return ("fin", sign, mv * mu, qv + qu)


def rne32(sign, magnitude, exponent):
    """Round (-1)^sign * magnitude * 2^exponent to FP32 bits, to nearest even,
    with gradual underflow and overflow to infinity."""
    if magnitude == 0:
        return sign << 31
    top = exponent + magnitude.bit_length() - 1
    lsb = max(top - 23, -149)
    if lsb <= exponent:
        kept = magnitude << (exponent - lsb)
    else:
        drop = lsb - exponent
        kept = magnitude >> drop
        rest = magnitude - (kept << drop)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
    if kept >> 24:
        kept >>= 1
        lsb += 1
    if kept >> 23:
        field = lsb + 23 + 127
        if field >= 255:
            return (sign << 31) | 0x7F800000
        return (sign << 31) | (field << 23) | (kept & 0x7FFFFF)
    return (sign << 31) | kept


def fsum(terms, p_bits=P_BITS, g_bits=G_BITS):
    """FSUM of product terms: one anchored window, sticky bits jammed, one rounding."""
    if any(t[0] == "nan" for t in terms):
        return FP32_QNAN
    infinite_signs = {t[1] for t in terms if t[0] == "inf"}
    if len(infinite_signs) == 2:
        return FP32_QNAN
    if infinite_signs:
        return (infinite_signs.pop() << 31) | 0x7F800000
    live = [t for t in terms if t[2] != 0]
    if not live:
        return (1 << 31) if all(t[1] for t in terms) else 0
    anchor = max(q + p_bits for _, _, _, q in live)
    low = anchor - p_bits - g_bits
    total = 0
    for _, sign, m, q in live:
        scaled_shift = q - low
        if scaled_shift >= 0:
            whole = m << scaled_shift
            inexact = 0
        else:
            whole = m >> -scaled_shift
            inexact = 1 if (whole << -scaled_shift) != m else 0
        jammed = 2 * whole + inexact
        total += -jammed if sign else jammed
    if total == 0:
        return 0
    return rne32(1 if total < 0 else 0, abs(total), low - 1)


def dot(v_lanes, u_lanes, diagonal_lane=None):
    """Fused dot product of one output channel. With diagonal_lane set (depthwise)
    every product of another lane is +0."""
    terms = []
    for lane, (v_bits, u_bits) in enumerate(zip(v_lanes, u_lanes)):
        if diagonal_lane is not None and lane != diagonal_lane:
            terms.append(("fin", 0, 0, 0))
        else:
            terms.append(product(v_bits, u_bits))
    return fsum(terms)


def int8_dot(v_lanes, w_lanes):
    """INT8 partial sum of 12-bit signed operands, as 32-bit two's complement."""
    def signed12(bits):
        value = bits & 0xFFF
        return value - 0x1000 if value & 0x800 else value
    total = sum(signed12(v) * signed12(w) for v, w in zip(v_lanes, w_lanes))
    return total & 0xFFFFFFFF


def self_check(rng, count=2000):
    """Compare rne32 with NumPy's float64-to-float32 rounding on values that
    float64 holds exactly."""
    import numpy as np
    for _ in range(count):
        sign = rng.randrange(2)
        magnitude = rng.getrandbits(rng.randrange(1, 53))
        exponent = rng.randrange(-220, 120)
        if magnitude == 0:
            continue
        exact = float(magnitude) * 2.0 ** exponent
        if exact == 0.0 or exact == float("inf"):
            continue
        if sign:
            exact = -exact
        with np.errstate(over="ignore"):
            expected = int(np.array(exact, dtype=np.float64).astype(np.float32).view(np.uint32))
        got = rne32(sign, magnitude, exponent)
        if got != expected:
            raise AssertionError(f"rne32({sign}, {magnitude}, {exponent}) = {got:08x}, NumPy {expected:08x}")
