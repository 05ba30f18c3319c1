"""Plain-loop SPARSE layer for cross-checks"""
import struct

from scalar_ref import finish, pool, rshift_round, s8, sat

BT = ((1, 0, -1, 0), (0, 1, 1, 0), (0, -1, 1, 0), (0, 1, 0, -1))
AT = ((1, 1, 1, 0), (0, 1, -1, -1))
SET_BYTES = 1664
ACC_LOW, ACC_HIGH = -(1 << 35), (1 << 35) - 1


def fit_36(value, name, channel, tile, place):
    """The value itself, or OverflowError naming the channel, tile and place where it left the signed 36-bit range."""
    if not ACC_LOW <= value <= ACC_HIGH:
        where = f"output channel {channel}, tile {tile}, {place[0]} {place[1]}"
        raise OverflowError(f"{where}: {name} = {value} leaves the signed 36-bit range")
    return value


def entry(set_bytes, p, o, k):
    """(u, s) of entry (p, o, k), read bit by bit from the set's two fields."""
    bit = p * 64 + o * 8 + k
    s = (set_bytes[bit // 8] >> (bit % 8)) & 1
    field = int.from_bytes(set_bytes[128 + 96 * p : 224 + 96 * p], "little")
    u = (field >> (12 * (o * 8 + k))) & 0xFFF
    return (u - 4096 if u >= 2048 else u), s


def tile_m(desc, pixel, sets, ob, ty, tx):
    """M[p][o] of one tile: the products of every entry with V of the lane its select names."""
    p_pad = 1 if desc.pad else 0
    pairs = (-(-desc.in_c // 8) + 1) // 2
    v = {}
    for c in range(16 * pairs):
        if c >= desc.in_c:
            continue
        d = [[0] * 4 for _ in range(4)]
        for a in range(4):
            for b in range(4):
                y, x = 2 * ty + a - p_pad, 2 * tx + b - p_pad
                inside = 0 <= y < desc.in_h and 0 <= x < desc.in_w
                d[a][b] = pixel(c, y, x) if inside else desc.zp_in
        for i in range(4):
            for j in range(4):
                v[c, 4 * i + j] = sum(BT[i][a] * d[a][b] * BT[j][b] for a in range(4) for b in range(4))
    m = [[0] * 8 for _ in range(16)]
    for j in range(pairs):
        entries = sets(ob, j)
        for p in range(16):
            for o in range(8):
                for k in range(8):
                    u, s = entries(p, o, k)
                    m[p][o] += u * v.get((8 * (2 * j + s) + k, p), 0)

    # Check the accumulator width
    for p in range(16):
        for o in range(8):
            fit_36(m[p][o], "M", 8 * ob + o, (ty, tx), ("position", p))
    return m


def layer_acc(desc, pixel, sets):
    """acc[o][y][x] = A^T M A for o < OUT_C, without the division by 4, and the output size (OUT_H, OUT_W)."""
    pad = 1 if desc.pad else 0
    out_w, out_h = desc.in_w + 2 * pad - 2, desc.in_h + 2 * pad - 2
    acc = [[[0] * out_w for _ in range(out_h)] for _ in range(desc.out_c)]
    for ob in range(-(-desc.out_c // 8)):
        for ty in range(-(-out_h // 2)):
            for tx in range(-(-out_w // 2)):
                m = tile_m(desc, pixel, sets, ob, ty, tx)
                for o in range(min(8, desc.out_c - 8 * ob)):
                    for a in range(2):
                        for b in range(2):
                            y, x = 2 * ty + a, 2 * tx + b
                            if y < out_h and x < out_w:
                                value = sum(AT[a][i] * m[4 * i + j][o] * AT[b][j] for i in range(4) for j in range(4))
                                tile, place = (ty, tx), ("pixel", (a, b))
                                acc[8 * ob + o][y][x] = fit_36(value, "A^T M A", 8 * ob + o, tile, place)
    return acc, out_h, out_w


def layer(desc, pixel, sets, record, residual=None):
    """Output q[o][y][x] for o < OUT_C of a SPARSE layer.

    pixel(c, y, x) gives an input byte, sets(ob, j) a function (p, o, k) -> (u, s) of set (ob, j),
    record(o) the (bias, mult, shift) tuple and residual(o, y, x) a residual byte.
    """
    pairs = (-(-desc.in_c // 8) + 1) // 2
    acc, out_h, out_w = layer_acc(desc, pixel, sets)

    q = []
    for o in range(desc.out_c):
        bias, mult, shift = record(o)
        wsum = 0
        for j in range(pairs):
            entries = sets(o // 8, j)
            for k in range(8):
                u, s = entries(5, o % 8, k)
                if 8 * (2 * j + s) + k < desc.in_c:
                    wsum += u
        plane = []
        for oy in range(out_h):
            row = []
            for ox in range(out_w):
                t = sat(acc[o][oy][ox] - 4 * desc.zp_in * wsum + 4 * bias, 32)
                v = sat(rshift_round(t * mult, shift + 2), 32)
                row.append(finish(desc, v, residual, o, oy, ox))
            plane.append(row)
        q.append(pool(desc, plane, out_h, out_w))
    return q


def sets_of(data, pairs):
    """Accessor sets(ob, j) over the bytes of a layer's sets, each set read once."""
    cache = {}

    def sets(ob, j):
        if (ob, j) not in cache:
            start = (ob * pairs + j) * SET_BYTES
            block = bytes(data[start : start + SET_BYTES])
            table = {(p, o, k): entry(block, p, o, k) for p in range(16) for o in range(8) for k in range(8)}
            cache[ob, j] = lambda p, o, k: table[p, o, k]
        return cache[ob, j]

    return sets


def from_memory(desc, read):
    """Accessors of a SPARSE layer's operands in a memory image read(addr, count)."""
    ib = -(-desc.in_c // 8)
    pairs = (ib + 1) // 2
    ob = -(-desc.out_c // 8)

    def pixel(c, y, x):
        addr = desc.in_addr + (c // 8) * desc.in_plane_pitch + y * desc.in_row_pitch + x * 8 + c % 8
        return s8(read(addr, 1)[0])

    def record(o):
        data = read(desc.par_addr + 16 * o, 16)
        bias, mult = struct.unpack("<ii", data[:8])
        return bias, mult, data[8] & 0x3F

    def residual(o, y, x):
        addr = desc.res_addr + (o // 8) * desc.res_plane_pitch + y * desc.res_row_pitch + x * 8 + o % 8
        return s8(read(addr, 1)[0])

    sets = sets_of(read(desc.wgt_addr, ob * pairs * SET_BYTES), pairs)
    return pixel, sets, record, residual
