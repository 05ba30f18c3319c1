"""Plain-loop INT8 layer written straight from the numerics rules, for cross-checks."""
import struct


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def rshift_round(value, shift):
    return (value + ((1 << (shift - 1)) if shift > 0 else 0)) >> shift


def s8(byte):
    return byte - 256 if byte > 127 else byte


def layer(desc, pixel, weight, record, residual=None):
    """Output q[o][y][x] for o < OUT_C.

    pixel(c, y, x) gives an input byte, weight(o, i, tap) a weight, record(o) the
    (bias, mult, shift) tuple and residual(o, y, x) a residual byte.
    """
    k = 1 if desc.mode in (4, 5) else 3
    s = 2 if desc.stride2 else 1
    p = 1 if desc.pad else 0
    out_w = (desc.in_w + 2 * p - k) // s + 1
    out_h = (desc.in_h + 2 * p - k) // s + 1
    q = []
    for o in range(desc.out_c):
        bias, mult, shift = record(o)
        channels = [o] if desc.mode == 3 else range(desc.in_c)
        wsum = sum(weight(o, i, tap) for i in channels for tap in range(k * k))
        plane = []
        for oy in range(out_h):
            row = []
            for ox in range(out_w):
                acc = 0
                for i in channels:
                    for ky in range(k):
                        for kx in range(k):
                            y, x = oy * s + ky - p, ox * s + kx - p
                            inside = 0 <= y < desc.in_h and 0 <= x < desc.in_w
                            value = pixel(i, y, x) if inside else desc.zp_in
                            acc += weight(o, i, ky * k + kx) * value
                t = sat(acc - desc.zp_in * wsum + bias, 32)
                v = sat(rshift_round(t * mult, shift), 32)
                row.append(finish(desc, v, residual, o, oy, ox))
            plane.append(row)
        q.append(pool(desc, plane, out_h, out_w))
    return q


def finish(desc, v, residual, o, oy, ox):
    """Residual, activation and output zero point of one requantized value."""
    if desc.res:
        r = (residual(o, oy, ox) - desc.zp_res) * desc.res_mult
        v = sat(v + rshift_round(r, desc.res_shift), 32)
    if desc.act == 1:
        v = max(v, 0)
    elif desc.act == 2:
        v = min(max(v, 0), desc.relu6_max)
    elif desc.act == 3 and v < 0:
        v = sat(rshift_round(v * desc.leaky_mult, desc.leaky_shift), 32)
    return sat(v + desc.zp_out, 8)


def pool(desc, plane, out_h, out_w):
    """The 2x2 pooling of one output plane, or the plane itself without pooling."""
    if not desc.pool:
        return plane
    pooled = []
    for py in range(out_h // 2):
        row = []
        for px in range(out_w // 2):
            window = [plane[2 * py + dy][2 * px + dx] for dy in (0, 1) for dx in (0, 1)]
            row.append(max(window) if desc.pool == 1 else (sum(window) + 2) >> 2)
        pooled.append(row)
    return pooled


def from_memory(desc, read):
    """Accessors of a layer's operands in a memory image read(addr, count)."""

    def pixel(c, y, x):
        addr = desc.in_addr + (c // 8) * desc.in_plane_pitch + y * desc.in_row_pitch + x * 8 + c % 8
        return s8(read(addr, 1)[0])

    ib = -(-desc.in_c // 8)
    pair = {3: 96}.get(desc.mode, 64 if desc.mode in (4, 5) else 576)
    taps = 1 if desc.mode in (4, 5) else 9

    def weight(o, i, tap):
        if desc.mode == 3:
            addr = desc.wgt_addr + (o // 8) * pair + (o % 8) * 9 + tap
        else:
            addr = desc.wgt_addr + ((o // 8) * ib + i // 8) * pair + ((o % 8) * 8 + i % 8) * taps + tap
        return s8(read(addr, 1)[0])

    def record(o):
        data = read(desc.par_addr + 16 * o, 16)
        bias, mult = struct.unpack("<ii", data[:8])
        return bias, mult, data[8] & 0x3F

    def residual(o, y, x):
        addr = desc.res_addr + (o // 8) * desc.res_plane_pitch + y * desc.res_row_pitch + x * 8 + o % 8
        return s8(read(addr, 1)[0])

    return pixel, weight, record, residual
