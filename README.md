# Polder-NPU

Polder-NPU is a Winograd convolution accelerator for an ADAS vision SoC. It
runs one convolution layer per descriptor from a ring in memory, with 1,024
INT8 multiply-accumulate cells, a 1 MiB activation scratchpad, a 256 KiB
weight buffer, a 256-bit AXI4 master and an APB4 register slave.

```
 APB4 --> pnp_cmd --descriptor--> pnp_seq (tiler, sequencer, scoreboard)
            |  ^                     | loads, stores          | steps, weight requests
     ring   v  | data                v                        v
 AXI4 <--> pnp_dma <------------> pnp_spad: 16 activation banks, weight and parameter buffers
                                   | windows        | raw kernels     ^ outputs, residual
                                   v                v                 |
                                 pnp_itx --V--> pnp_mac <--U-- pnp_ktx
                                                   | 128 partial sums a cycle
                                                   v
                                                pnp_acc (accumulators, output transform) --> pnp_vpu
```

## Documents

- `doc/interface.rst`: everything seen at the ports and registers, the
  descriptor, memory formats, tiling and numerics. Verify against this.
- `doc/architecture.rst`: the units and what passes between them.
- `doc/design_review.rst`: findings of the plan reviews and the tests that cover them.
- `doc/known_issues.rst`: every failing test, missed target and missing feature.
- `sw/pnp_regs.h`: the register map and descriptor layout for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Running

```
make lint     # Verilator -Wall and slang on the shipped file list
make elab     # synthesis lint: no latch, loop, undriven or multiply driven net
make test     # generates the model's cases, runs the model checks and every testbench
```

`make test` is the test command; `.ci/run` installs the Python packages and
runs `make lint`, `make elab` and `make test`. The Python packages are listed
in `dv/model/requirements.txt`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `pnp_ship.f` (shipped build) |
| `dv/` | testbenches, bus-functional models, the reference model (`dv/model`), cases (`dv/tests/cases`), mutants |
| `doc/` | specification and design documents |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | tool commands and versions |
