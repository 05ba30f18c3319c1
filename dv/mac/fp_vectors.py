#!/usr/bin/env python3
"""Write MAC array steps and their expected sums for the unit testbench.

Records, one a line, numbers in hex:
  W g b w*64    shadow write of group g: b the 64 select bits (bit 8*o + i),
                weights in (o, i) order
  A b w*64      shadow write of every group
  S f s i d v*128 q*128 e*128
                step: f FP16, s swap, i idle, d depthwise, v the inputs, q the
                12-bit inputs of the pair's second block and e the expected
                sums, all group by group, lane by lane
  C             clear the array once it is empty
  R             reset with steps in flight
"""
import argparse
import os
import random
import struct
import sys

# Keep NumPy's BLAS on one thread. By default it starts a thread for every
# processor in each run, beside the slots that the calling testbench holds.
os.environ["OPENBLAS_NUM_THREADS"] = "1"

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fp_ref  # noqa: E402

GROUPS = 16
LANES = 8


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def fp16_to_fp32(half):
    sign = half >> 15
    exponent = (half >> 10) & 0x1F
    fraction = half & 0x3FF
    if exponent == 0x1F:
        return (sign << 31) | 0x7F800000 | (fraction << 13)
    if exponent == 0:
        if fraction == 0:
            return sign << 31
        return fp_ref.rne32(sign, fraction, -24)
    return (sign << 31) | ((exponent - 15 + 127) << 23) | (fraction << 13)


class Values:
    """FP32 operand classes."""

    def __init__(self, rng):
        self.rng = rng

    def normal(self, low, high):
        rng = self.rng
        return (rng.randrange(2) << 31) | (rng.randrange(low, high + 1) << 23) | rng.getrandbits(23)

    def special(self):
        rng = self.rng
        pick = rng.randrange(8)
        sign = rng.randrange(2) << 31
        if pick == 0:
            return sign | 0x7F800000
        if pick == 1:
            return sign | 0x7F800000 | rng.randrange(1, 1 << 23)
        if pick in (2, 3):
            return sign
        if pick == 4:
            return sign | rng.randrange(1, 1 << 23)
        if pick == 5:
            return sign | rng.randrange(1, 16)
        if pick == 6:
            return sign | 0x7F7FFFFF
        return sign | 0x00800000

    def draw(self, profile):
        rng = self.rng
        if profile == "fp16":
            half = rng.getrandbits(16)
            if (half >> 10) & 0x1F == 0x1F and rng.randrange(8):
                half &= ~(0x1F << 10)
            return fp16_to_fp32(half)
        if profile == "narrow":
            return self.normal(120, 132)
        if profile == "spread":
            return self.normal(70, 180)
        if profile == "tiny":
            if rng.randrange(3) == 0:
                return (rng.randrange(2) << 31) | rng.randrange(1, 1 << 23)
            return self.normal(1, 40)
        if profile == "huge":
            return self.normal(190, 254)
        if profile == "zero":
            return rng.randrange(2) << 31
        if profile == "mixed":
            if rng.randrange(12) == 0:
                return self.special()
            return self.normal(100, 150)
        raise ValueError(profile)


class Array:
    """Shadow and active weight sets, and the records written so far."""

    def __init__(self, out):
        self.out = out
        self.shadow = [[0] * (LANES * LANES) for _ in range(GROUPS)]
        self.active = [[0] * (LANES * LANES) for _ in range(GROUPS)]
        self.shadow_selects = [0] * GROUPS
        self.active_selects = [0] * GROUPS
        self.steps = 0

    def write(self, group, weights, selects=0):
        self.shadow[group] = list(weights)
        self.shadow_selects[group] = selects
        self.out.write("W %x %016x %s\n" % (group, selects, " ".join("%08x" % w for w in weights)))

    def write_all(self, weights, selects=0):
        for group in range(GROUPS):
            self.shadow[group] = list(weights)
            self.shadow_selects[group] = selects
        self.out.write("A %016x %s\n" % (selects, " ".join("%08x" % w for w in weights)))

    def step(self, fp16, swap, idle, depthwise, inputs, pairs=None):
        """A set cell (o, i) with its select bit set multiplies lane i of the
        pair's second block, which FP16 steps never take."""
        if pairs is None:
            pairs = [[0] * LANES for _ in range(GROUPS)]
        if swap:
            self.active = [list(w) for w in self.shadow]
            self.active_selects = list(self.shadow_selects)
        expected = []
        for group in range(GROUPS):
            v = inputs[group]
            u = self.active[group]
            for o in range(LANES):
                w = u[o * LANES:(o + 1) * LANES]
                if idle:
                    expected.append(0)
                elif fp16:
                    expected.append(fp_ref.dot(v, w, o if depthwise else None))
                else:
                    picked = [pairs[group][i] if (self.active_selects[group] >> (o * LANES + i)) & 1
                              else v[i] for i in range(LANES)]
                    expected.append(fp_ref.int8_dot(picked, w))
        flat = [x for group in inputs for x in group]
        flat_pairs = [x & 0xFFF for group in pairs for x in group]
        self.out.write("S %d %d %d %d %s %s %s\n" % (
            fp16, swap, idle, depthwise, " ".join("%08x" % x for x in flat),
            " ".join("%03x" % x for x in flat_pairs), " ".join("%08x" % e for e in expected)))
        self.steps += 1

    def mark(self, tag):
        self.out.write(tag + "\n")


WEIGHT_PROFILES = ["fp16", "narrow", "spread", "tiny", "huge", "zero", "mixed", "mirror"]
INPUT_PROFILES = ["fp16", "narrow", "spread", "tiny", "huge", "mixed", "cancel", "near"]


def random_weights(values, profile):
    rng = values.rng
    if profile == "mirror":
        weights = [values.draw("narrow") for _ in range(LANES * LANES)]
        for o in range(LANES):
            for pair in range(0, LANES, 2):
                weights[o * LANES + pair + 1] = weights[o * LANES + pair]
        return weights
    weights = [values.draw(profile) for _ in range(LANES * LANES)]
    if profile != "zero" and rng.randrange(4) == 0:
        weights[rng.randrange(LANES * LANES)] = values.special()
    return weights


def random_inputs(values, profile):
    """One group's eight lanes. Cancel and near pair lanes 2p and 2p+1 with
    opposite signs, exactly or off by a few units in the last place."""
    rng = values.rng
    if profile in ("cancel", "near"):
        lanes = []
        for _ in range(LANES // 2):
            x = values.draw("narrow")
            y = x ^ 0x80000000
            if profile == "near":
                y = (y & 0xFF800000) | ((y + rng.randrange(-3, 4)) & 0x7FFFFF)
            lanes += [x, y]
        return lanes
    lanes = [values.draw(profile) for _ in range(LANES)]
    if profile != "mixed" and rng.randrange(10) == 0:
        lanes[rng.randrange(LANES)] = values.special()
    return lanes


def int8_operand(rng):
    pick = rng.randrange(10)
    if pick == 0:
        value = -2048
    elif pick == 1:
        value = 2047
    else:
        value = rng.randrange(-2048, 2048)
    return value & 0xFFFFFFFF


def fill_weights(array, values, fp16):
    """Write a new shadow set in every group, by group or by broadcast."""
    rng = values.rng
    if rng.randrange(5) == 0:
        if fp16:
            array.write_all(random_weights(values, rng.choice(WEIGHT_PROFILES)))
        else:
            array.write_all([int8_operand(rng) for _ in range(LANES * LANES)])
        return
    for group in range(GROUPS):
        if fp16:
            array.write(group, random_weights(values, rng.choice(WEIGHT_PROFILES)))
        else:
            array.write(group, [int8_operand(rng) for _ in range(LANES * LANES)])


def random_step(array, values, fp16, swap):
    rng = values.rng
    idle = (not swap) and rng.randrange(10) == 0
    depthwise = fp16 and rng.randrange(6) == 0
    if fp16:
        inputs = [random_inputs(values, rng.choice(INPUT_PROFILES)) for _ in range(GROUPS)]
    else:
        inputs = [[int8_operand(rng) for _ in range(LANES)] for _ in range(GROUPS)]
    array.step(int(fp16), int(swap), int(idle), int(depthwise), inputs)


def run_random(array, values, steps, mixed):
    """Passes of random length; in the mixed test the format changes between
    runs of passes."""
    rng = values.rng
    fp16 = True
    sent = 0
    cleared = reset = False
    fill_weights(array, values, fp16)
    while sent < steps:
        if mixed and rng.randrange(3) == 0:
            fp16 = not fp16
        fill_weights(array, values, fp16)
        for index in range(rng.randrange(1, 12)):
            random_step(array, values, fp16, index == 0)
            sent += 1
        if not cleared and sent >= steps // 3:
            array.mark("C")
            cleared = True
        if not reset and sent >= 2 * steps // 3:
            random_step(array, values, fp16, False)
            array.mark("R")
            reset = True


def sparse_weight(rng):
    """A 12-bit Winograd-domain value, often at either end."""
    pick = rng.randrange(8)
    if pick == 0:
        value = -2048
    elif pick == 1:
        value = 2047
    elif pick == 2:
        value = 0
    else:
        value = rng.randrange(-2048, 2048)
    return value & 0xFFFFFFFF


def transformed_input(rng):
    """A 10-bit transformed input, from -512 to 510, often at either end."""
    pick = rng.randrange(8)
    if pick == 0:
        value = -512
    elif pick == 1:
        value = 510
    else:
        value = rng.randrange(-512, 511)
    return value & 0xFFFFFFFF


def random_selects(rng):
    pick = rng.randrange(8)
    if pick == 0:
        return (1 << (LANES * LANES)) - 1
    if pick == 1:
        return 0
    return rng.getrandbits(LANES * LANES)


def run_sparse(array, values, steps):
    """Passes of sparse, dense INT8 and FP16 sets in random order. A sparse
    pass fills all or some of the groups with new selects, so the selects
    change at its swap, and every step drives random second-block inputs
    that only a set select may pick."""
    rng = values.rng
    sent = 0
    cleared = reset = False

    # Extreme weights against extreme inputs of both blocks, so that every lane tree
    # reaches its largest sums of either sign
    for weight in (-2048, 2047):
        array.write_all([weight & 0xFFFFFFFF] * (LANES * LANES), random_selects(rng))
        for index, v in enumerate((-512, 510, -512)):
            lanes = [[v & 0xFFFFFFFF] * LANES for _ in range(GROUPS)]
            array.step(0, int(index == 0), 0, 0, lanes, lanes)
            sent += 1

    while sent < steps:
        kind = rng.choice(["sparse", "sparse", "sparse", "dense", "fp16"])
        if kind == "sparse":
            if rng.randrange(6) == 0:
                array.write_all([sparse_weight(rng) for _ in range(LANES * LANES)],
                                random_selects(rng))
            else:
                groups = list(range(GROUPS))
                # Groups left out keep their shadow sets, known only after a first fill
                if sent > 0 and rng.randrange(3) == 0:
                    groups = rng.sample(groups, rng.randrange(1, GROUPS + 1))
                for group in groups:
                    array.write(group, [sparse_weight(rng) for _ in range(LANES * LANES)],
                                random_selects(rng))
        else:
            fill_weights(array, values, kind == "fp16")
        for index in range(rng.randrange(1, 12)):
            fp16 = kind == "fp16"
            swap = index == 0
            idle = (not swap) and rng.randrange(10) == 0
            depthwise = fp16 and rng.randrange(6) == 0
            pairs = [[transformed_input(rng) for _ in range(LANES)] for _ in range(GROUPS)]
            if fp16:
                inputs = [random_inputs(values, rng.choice(INPUT_PROFILES)) for _ in range(GROUPS)]
            elif kind == "sparse":
                inputs = [[transformed_input(rng) for _ in range(LANES)] for _ in range(GROUPS)]
            else:
                inputs = [[int8_operand(rng) for _ in range(LANES)] for _ in range(GROUPS)]
                pairs = [[int8_operand(rng) for _ in range(LANES)] for _ in range(GROUPS)]
            array.step(int(fp16), int(swap), int(idle), int(depthwise), inputs, pairs)
            sent += 1
        if not cleared and sent >= steps // 3:
            array.mark("C")
            cleared = True
        if not reset and sent >= 2 * steps // 3:
            array.mark("R")
            reset = True


def run_directed(array, values):
    """Hand-made cases, each a channel of its own."""
    one = f32(1.0)
    cases = []

    # Fused sum keeps the low products that pairwise rounding would lose
    x = [one, f32(2.0**-11), f32(2.0**-12), 0, f32(2.0**-12), 0, f32(2.0**-12), 0]
    w = [one, one, f32(2.0**-12), 0, f32(2.0**-12), 0, f32(2.0**-12), 0]
    cases.append((x, w))
    cases.append((x, [0] * LANES))

    # Rounding ties and sticky bits from small addends of either sign
    cases.append(([one, f32(2.0**-24), 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([one, f32(2.0**-24), f32(2.0**-80), 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([one, f32(2.0**-24), f32(-2.0**-80), 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([one, f32(3 * 2.0**-24), f32(-2.0**-90), 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([f32(-1.0), f32(-2.0**-24), f32(-2.0**-100), 0, 0, 0, 0, 0], [one] * LANES))

    # Cancellation, exact and to a few units in the last place
    cases.append(([f32(1.5), f32(-1.5), f32(3.0), f32(-3.0), 0, 0, 0, 0], [f32(7.0)] * LANES))
    cases.append(([f32(1.0 + 2.0**-23), f32(-1.0), 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([0x3F800001, 0xBF800000, 0x3F800003, 0xBF800002, 0, 0, 0, 0],
                  [0x3F800001, 0x3F800003, 0x3F7FFFFF, 0x3F800005, 0, 0, 0, 0]))

    # Signed zeros
    cases.append(([0x80000000] * LANES, [one] * LANES))
    cases.append(([0x80000000] * 7 + [0], [one] * LANES))
    cases.append(([0] * LANES, [f32(-2.0)] * LANES))
    cases.append(([0x80000000, 0, 0, 0, 0, 0, 0, 0], [one, f32(-1.0)] + [one] * 6))

    # Overflow, the largest finite value and the tie just above it
    cases.append(([0x7F000000, 0x7F000000, 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([0xFF000000, 0x7E800000, 0, 0, 0, 0, 0, 0], [f32(-2.0)] * LANES))
    cases.append(([0x7F7FFFFF, 0, 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([0x7F7FFFFF, 0x73000000, 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([0x7F7FFFFF, 0x72FFFFFF, 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([0x7F7FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0, 0, 0, 0, 0], [one] * LANES))

    # Subnormal operands and results, and underflow to signed zero
    cases.append(([0x00000001, 0x00000003, 0, 0, 0, 0, 0, 0], [f32(2.0**100)] * LANES))
    cases.append(([f32(2.0**-70), 0, 0, 0, 0, 0, 0, 0], [f32(2.0**-70)] * LANES))
    cases.append(([f32(-2.0**-75), f32(2.0**-76), 0, 0, 0, 0, 0, 0], [f32(2.0**-75)] * LANES))
    cases.append(([f32(-2.0**-75), 0, 0, 0, 0, 0, 0, 0], [f32(2.0**-75)] * LANES))
    cases.append(([f32(-2.0**-75), f32(-2.0**-100), 0, 0, 0, 0, 0, 0], [f32(2.0**-75)] * LANES))
    cases.append(([0x00000001] * LANES, [0x00000001] * LANES))
    cases.append(([0x807FFFFF] * LANES, [0x3F800000, 0x00000001] + [0] * 6))
    cases.append(([f32(2.0**-63)] * LANES, [0x007FFFFF] * LANES))
    cases.append(([f32(2.0**-126), f32(-2.0**-149)], [one, one]))

    # Special values
    nan = 0x7FC00000
    inf = 0x7F800000
    cases.append(([nan] + [one] * 7, [one] * LANES))
    cases.append(([one] * LANES, [one] * 7 + [0xFF812345]))
    cases.append(([inf, 0, 0, 0, 0, 0, 0, 0], [0] * LANES))
    cases.append(([inf, f32(2.0), 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([inf, inf | 0x80000000, 0, 0, 0, 0, 0, 0], [one] * LANES))
    cases.append(([inf, inf, 0, 0, 0, 0, 0, 0], [one, f32(-1.0)] + [one] * 6))
    cases.append(([inf, 0x7F7FFFFF, 0x7F7FFFFF, 0, 0, 0, 0, 0], [f32(-1.0)] + [one] * 7))
    cases.append(([0x80000000, one, 0, 0, 0, 0, 0, 0], [inf | 0x80000000, one] + [one] * 6))
    cases.append(([0x7F7FFFFF] * LANES, [0x7F7FFFFF] * LANES))

    # One case a group: even channels take its weights, odd channels the negated weights
    lanes_of = [(list(x) + [0] * LANES)[:LANES] for x, _ in cases]
    weights_of = [(list(w) + [0] * LANES)[:LANES] for _, w in cases]
    for first in range(0, len(cases), GROUPS):
        batch = list(range(first, min(first + GROUPS, len(cases))))
        for group in range(GROUPS):
            case = batch[group % len(batch)]
            weights = []
            for o in range(LANES):
                if o % 2 == 0:
                    weights += weights_of[case]
                else:
                    weights += [w ^ 0x80000000 for w in weights_of[case]]
            array.write(group, weights)
        inputs = [lanes_of[batch[group % len(batch)]] for group in range(GROUPS)]
        array.step(1, 1, 0, 0, inputs)

    # Depthwise: a NaN or infinity stays in its own lane
    weights = [values.draw("narrow") for _ in range(LANES * LANES)]
    weights[3 * LANES + 5] = inf
    array.write_all(weights)
    for inputs_case in range(3):
        inputs = []
        for group in range(GROUPS):
            lanes = [values.draw("narrow") for _ in range(LANES)]
            lanes[group % LANES] = [nan, inf, 0][inputs_case]
            inputs.append(lanes)
        array.step(1, inputs_case == 0, 0, 1, inputs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True,
                        choices=["fp_random", "fp_directed", "mixed", "sparse"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--steps", type=int, default=300)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    rng = random.Random(opts.seed)
    fp_ref.self_check(random.Random(opts.seed + 1))
    os.makedirs(os.path.dirname(os.path.abspath(opts.out)), exist_ok=True)
    with open(opts.out + ".tmp", "w") as out:
        array = Array(out)
        values = Values(rng)
        if opts.test == "fp_directed":
            run_directed(array, values)
        elif opts.test == "sparse":
            run_sparse(array, values, opts.steps)
        else:
            run_random(array, values, opts.steps, opts.test == "mixed")
        out.write("E\n")
    os.replace(opts.out + ".tmp", opts.out)
    print(f"fp_vectors: {opts.test} seed {opts.seed}: {array.steps} steps written to {opts.out}")


if __name__ == "__main__":
    main()
