# Polder-NPU

Polder-NPU is a Winograd convolution accelerator for an ADAS vision SoC. It
runs one convolution layer per descriptor from a ring in memory, with 1,024
INT8 multiply-accumulate cells (256 FP16 multipliers with FP32 accumulation),
a 1 MiB activation scratchpad, a 256 KiB weight buffer, a 256-bit AXI4 master
and an APB4 register slave.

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

## Features

Working today, each exercised by the tests of `make test`:

- APB4 registers, descriptor ring with prefetch, fence and event flags,
  completion and error interrupts, cycle, MAC-busy and stall counters.
- INT8 layers in direct 3x3 (stride 1 and 2), Winograd F(2x2,3x3),
  depthwise 3x3 (stride 1 and 2), 1x1 (stride 1 and 2) and matrix multiply,
  bit-exact against the reference model; INT8 Winograd output equals direct
  output.
- Padding from the zero point, partial right and bottom tiles, channel counts
  that are not multiples of eight, up to 8,192 input channels.
- Requantization, ReLU, ReLU6, leaky ReLU, residual add, 2x2 max and average
  pooling.
- Resident and streaming loop orders, several bands and weight groups, layers
  chained through the scratchpad.
- SLVERR and DECERR reported against their descriptor, invalid-descriptor
  checks, abort, reset in mid-traffic.
- FP16 layers in every mode: direct 3x3 (stride 1 and 2), F(2x2,3x3),
  F(4x4,3x3), depthwise, 1x1 and matrix multiply, with exact transforms
  rounded once to FP32, fused dot products, FP32 accumulation and output
  transforms, FP16 post-processing and pooling; bit-exact against the model,
  with infinities, NaNs and subnormals.
- Column strips for layers too wide for the scratchpad regions.

Open items are in `doc/known_issues.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC array busy from first to last tile, 56x56x64-to-64 INT8 F(2x2), 150-cycle read latency, ready low on 20% of cycles | at least 85% | 99.75% (50,176 of 50,303 cycles) | `make perf` |
| F(2x2) cycles over direct cycles on that layer | at most 0.5 | 0.419 (56,953 against 135,974) | `make perf` |
| DMA read bandwidth, long box, 200-cycle read latency | at least 90% | 99.4% (32,768 beats in 32,968 cycles) | `make dma-bw` |
| RTL line and branch coverage | at least 90% | 99.9% lines, 99.2% branches, 93 of 93 cover points | `make coverage` |
| FP16 F(2x2) accuracy, largest error over the sum of absolute products, 1/3/8/64 input channels | under 2^-9 | 2^-11.05 worst (RTL runs), 2^-11.07 worst (model) | `make accuracy` |
| FP16 F(4x4) accuracy, same measure | under 2^-7 | 2^-11.36 worst (RTL runs), 2^-11.05 worst (model) | `make accuracy` |
| Mutants killed | 30, at most two waived | 39 of 41 rows killed, 2 waived as equivalent | `make mutants` |
| Formal proofs of ordering and ownership | all pass | 15 of 15 tasks, the scoreboard unbounded | `make formal` |
| 1x1 INT8 layer with 16 input channels, array busy | none | 41.2% | `measure_1x1_c16` in `make test` |
| 56x56x64-to-64 FP16 cycles, array busy from first to last tile: F(2x2), F(4x4), direct | none | 221,257, 100.0%; 174,127, 98.2%; 536,995, 100.0% | `make perf` |
| FP16 F(4x4) on that layer, longest time from a swap to the next full weight set, against the pass from swap to swap | none | 32 cycles against 57 (14-tile batches) | `make perf` |
| FP16 F(4x4) with late weight requests (64x16x32 to 16, 16-tile passes, 200-cycle reads), array busy and longest swap to full set | none | 42.3% (8,399 idle of 14,543 cycles), 501 cycles | `fp16_f4_late_wset` in `make test` |
| 7x7x2,048-to-512 INT8 F(2x2) in the streaming order with KEEP clear, array busy | none | 29.70% of 892,228 cycles | `make perf` |
| 28x28x128-to-128 INT8 F(2x2), resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 58,692; 98.16% (50,176 of 51,114); 419,072 against 249,856 bytes (1.68 times) | `make perf-deep` |
| 28x28x128-to-128 INT8 direct, resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 138,015; 99.98% (129,024 of 129,055); 399,616 against 249,856 bytes (1.60 times) | `make perf-deep` |
| 14x14x256-to-256 INT8 F(2x2), resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 59,342; 99.94% (50,176 of 50,207); 931,488 against 644,096 bytes (1.45 times) | `make perf-deep` |
| 14x14x256-to-256 INT8 direct, resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 138,045; 99.98% (129,024 of 129,055); 866,848 against 644,096 bytes (1.35 times) | `make perf-deep` |
| 7x7x512-to-512 INT8 F(2x2), resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 141,693; 48.72% (65,536 of 134,510); 3,167,360 against 2,392,576 bytes (1.32 times) | `make perf-deep` |
| 7x7x512-to-512 INT8 F(2x2), streaming order with KEEP, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 118,827; 58.26% (65,536 of 112,494); 2,400,384 against 2,392,576 bytes (1.00 times) | `make perf-deep` |
| 7x7x512-to-512 INT8 direct, resident order, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 413,723; 63.64% (258,048 of 405,500); 3,164,544 against 2,392,576 bytes (1.32 times) | `make perf-deep` |
| 7x7x2,048-to-512 INT8 F(2x2), streaming order with KEEP, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none in the requirements; project aim within 10% of the 71.1% weight-read bound, at least 64.0% | 441,260; 61.29% (262,144 of 427,696); 9,552,416 against 9,545,728 bytes (1.00 times); aim not met | `make perf-deep` |
| 7x7x2,048-to-512 INT8 direct, streaming order with KEEP, 150-cycle reads, ready low on 20% of cycles: cycles, array busy from first to last tile, DMA read bytes against the layer's least | none | 1,639,334; 63.64% (1,032,192 of 1,622,012); 9,557,408 against 9,545,728 bytes (1.00 times) | `make perf-deep` |
| Two chained 14x14x256-to-256 INT8 F(2x2) layers, the second reading the first's output from the scratchpad with FENCE, 150-cycle reads, ready low on 20% of cycles: cycles, array busy, idle array cycles at the boundary, DMA read bytes | none | 117,124; 92.43% (100,352 of 108,576), first layer 99.94% (50,176 of 50,207); second layer 99.94% (50,176 of 50,207); 8,162 idle cycles at the boundary; 1,455,616 against 1,238,016 bytes (1.18 times) | `make perf-deep` |

Synthesis and layout results are in `doc/known_issues.rst`. The full-size
design synthesizes unit by unit and is timed whole by `make synth`: every
path of the layout estimate meets 400 MHz at the slow corner, but the timing
of the whole design misses it by 121 ps, in the FP16 post-processing's leaky
slope multiplier. On the release RTL, `make pnr` and `make equiv` pass for
cmd, the DMA, the scratchpad, seq, ktx, the MAC array and the accumulator,
and `make pnr` for itx, whose proof ran out of its time budget without an
answer. The MAC array is laid out with 2 of its 16 position groups
(`POSITION_GROUPS` in `syn/pnp_mac.mk`), because the whole array is estimated
at an hour and 16 GB of layout. Its control still drives groups placed apart,
so the nets from the control to every group are timed. Every other unit but
the scratchpad (below) is laid out whole. The post-processing passed `make
pnr` only on the RTL before its last change. `make gls` runs the synthesized
netlist from X through reset and one top-level case.

The scratchpad is laid out at a quarter of its size, with `LINES` 1024 and
`WBUF_WORDS` 1024 set in `syn/pnp_spad.mk` (88 macros in place of 328), from
the same RTL, constraints and layout settings as the full size. At full size
the global route ended with about a tenth of the die over capacity, in the
channels where the read-data pins of two banks of 16 macros meet, so the full
size was not laid out to the end. `doc/known_issues.rst` gives the figures.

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
make formal   # SymbiYosys proofs of descriptor ordering and scoreboard ownership
make coverage # line, branch and cover-point coverage under Verilator
make mutants  # the mutant table against each unit's tests
make perf     # the throughput targets on the 56x56x64-to-64 layer, and the FP16 figures
make accuracy # the FP16 accuracy targets, on RTL runs and through the model
make synth    # full-size synthesis at the slow corner (outside CI)
make pnr      # layout of each unit, with `make equiv` for netlist equivalence (outside CI)
make gls      # netlist simulation after make synth: reset from X and one top-level case (outside CI)
```

`make test` is the test command. `.ci/run` installs the system packages of
make, the C++ compiler, Perl, awk and sed where one is missing, and the
Python packages of `dv/model/requirements.txt`. It checks that every command
of the steps is installed (`make tools-check`), generates the cases, and runs
`make lint`, `make elab`, `make test`, `make formal`, `make coverage` and
`make mutants`. Which tool runs each step is in `tools/README.rst`. To try a
clean clone as CI sees it, run it with an empty environment, for example
`env -i PATH="$PATH" TERM=dumb .ci/run`. Without `HOME` it uses `build/home`.

After generating the cases, `.ci/run` starts lint, synthesis lint,
coverage, the proofs and the mutants beside `make test`. All of them draw on
one budget of processor slots, as many as
`nproc` reports. Every simulation, proof and model check holds one slot
while it runs, and a Verilator build holds one slot for each compiler job
it starts. The budget is a folder of lock files, `build/slots` in the
clone, named by the environment variable `PNP_SLOTS`, so two runs in two
clones never share it. When you run a target alone without that variable,
its runner makes a private budget of every processor (or of `--jobs`).
You can share one budget among targets that you start by hand:

```
python3 dv/slots.py --create build/slots --count 8
export PNP_SLOTS=$PWD/build/slots
```

The hang check of a top-level case is the testbench's cycle watchdog, and
each wait of a case's script fails at its own cycle limit. The wall-clock
limit only stops a stalled simulator. It is 600 s plus the sum of the
script's wait limits at 250 cycles a second. A unit testbench has a fixed
limit of 1,800 s. A case that hits its limit fails, and its line says so.
A proof's limit is four times the longest run time measured for its task
(`dv/formal/limits.list`), and at least 1,200 s.

`make test` ends with its ten slowest cases, each with its run time, its
processor time and its limit, and with the processor time of all its
cases. `dv/tests/tests.list` says which top-level cases are long and why
they need their size. `.ci/run` closes with its run time, the load
average and the processor time of all its steps. That processor time over
the processor count is the least time that the run can take on an idle
machine.

A run of `.ci/run` on a clean clone with an empty environment, on the
shared 8-processor machine at load average 34 to 64, passed every step in
5,444 s (91 minutes). Its processes used about 15,100 s of processor time,
read from the process tree while it ran, so it needs at least 1,890 s
(32 minutes) on 8 idle processors. Coverage took 7,082 s of that. The ten
top-level cases of over 50,000 cycles ran at 520 to 3,590 cycles a second,
their budgets were 3.4 to 7 times their cycle counts, and every top-level
limit was at least 17 times the case's run time. The longest unit case took
45 s against its 1,800 s limit, and the longest proof 203 s.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `pnp_ship.f` (shipped build) |
| `dv/` | testbenches, bus-functional models, the reference model (`dv/model`), cases (`dv/tests/cases`), mutants |
| `doc/` | specification and design documents |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | tool commands and versions |
