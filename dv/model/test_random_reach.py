"""Reach of the random top-level cases"""
import glob
import json
import os

import spec
from gen_case import Generator

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE_DIR = os.path.join(ROOT, "dv", "tests", "cases")

# Every feature that the random cases together must reach
REQUIRED = {
    "int8 direct",
    "int8 f2",
    "int8 depthwise",
    "int8 1x1",
    "int8 matmul",
    "fp16 direct",
    "fp16 f2",
    "fp16 f4",
    "fp16 depthwise",
    "fp16 1x1",
    "fp16 matmul",
    "stride2",
    "pad",
    "channels not a multiple of 8",
    "partial tile",
    "output width 1",
    "output height 1",
    "relu",
    "relu6",
    "leaky",
    "max pool",
    "average pool",
    "residual",
    "stream set",
    "stream clear",
    "column strips",
    "winograd strips",
    "scratchpad chain",
    "fence",
    "row pitch other than 4 modulo 16",
    "addresses above 4 GiB",
    "int8 and fp16 in one ring",
    "error on fetch",
    "error on input",
    "error on weights",
    "error on output",
    "abort",
    "backpressure",
    "reordering",
    "interleaving",
}


def random_cases():
    for path in sorted(glob.glob(os.path.join(CASE_DIR, "*.json"))):
        with open(path) as handle:
            data = json.load(handle)
        if data.get("random_layers"):
            yield os.path.splitext(os.path.basename(path))[0], data


def features(generator):
    names = {value: key for key, value in spec.MODE_NAMES.items()}
    found = set()
    formats = set()
    for _, desc, _ in generator.case.layers:
        fmt = "fp16" if desc.fmt == spec.FMT_FP16 else "int8"
        mode = names[desc.mode]
        formats.add(fmt)
        found.add(f"{fmt} {mode}")
        flags = {
            "stride2": desc.stride2,
            "pad": desc.pad,
            "channels not a multiple of 8": desc.in_c % 8 or desc.out_c % 8,
            "partial tile": desc.out_w % desc.tile[0] or desc.out_h % desc.tile[1],
            "output width 1": desc.out_w == 1,
            "output height 1": desc.out_h == 1,
            "relu": desc.act == spec.ACT_NAMES["relu"],
            "relu6": desc.act == spec.ACT_NAMES["relu6"],
            "leaky": desc.act == spec.ACT_NAMES["leaky"],
            "max pool": desc.pool == spec.POOL_NAMES["max"],
            "average pool": desc.pool == spec.POOL_NAMES["avg"],
            "residual": desc.res,
            "stream set": desc.stream,
            "stream clear": not desc.stream,
            "column strips": desc.strip_tiles,
            "winograd strips": desc.strip_tiles and mode in ("f2", "f4"),
            f"{fmt} stride-2 f2": desc.winograd_s2,
            "scratchpad chain": desc.src_spad,
            "fence": desc.fence,
            "row pitch other than 4 modulo 16": desc.in_rp % 16 != 4,
            "addresses above 4 GiB": (desc.in_addr | desc.out_addr) >> 32,
        }
        found |= {name for name, hit in flags.items() if hit}
    if len(formats) == 2:
        found.add("int8 and fp16 in one ring")
    for injection in generator.drawn_injections:
        found.add(f"error on {injection['target']}")
    _, _, ready, reorder, interleave = generator.case.axi
    if ready:
        found.add("backpressure")
    if reorder:
        found.add("reordering")
    if interleave:
        found.add("interleaving")
    return found


def test_random_cases_reach_every_feature():
    reached = set()
    for name, data in random_cases():
        generator = Generator(name, data)
        generator.build()
        found = features(generator)
        if data.get("flow") == "abort":
            found.add("abort")
        print(f"{name}: {len(found)} features")
        reached |= found
    missing = sorted(REQUIRED - reached)
    assert not missing, f"no random case reaches: {', '.join(missing)}"
