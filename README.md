# Polder-NPU

Polder-NPU is a Winograd convolution accelerator for the vision engine of an
ADAS SoC. It runs one convolution layer per descriptor from a ring in memory,
with 1,024 INT8 multiply-accumulate cells (256 FP16 multipliers with FP32
accumulation), a 1 MiB activation scratchpad, a 256 KiB weight buffer, a
256-bit AXI4 master and an APB4 register slave. Release 1.0 of the block
is commit `a22fbca` (tag `v1.0`), and stride-2 Winograd and pruned
Winograd-domain weights came after it.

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

- Per-layer choice of INT8 direct 3x3 (stride 1 and 2), Winograd F(2x2,3x3)
  (stride 1, and stride 2 by kernel decomposition into four phases),
  depthwise 3x3 (stride 1 and 2), 1x1 (stride 1 and 2) and matrix multiply,
  and of the same modes in FP16 together with Winograd F(4x4,3x3).
- INT8 F(2x2,3x3) with pruned Winograd-domain weights (SPARSE): each cell
  skips the zero of a pair of input blocks, so the layer makes half the
  passes of the dense layer.
- INT8 Winograd output bit-identical to INT8 direct output, with an exact
  kernel transform on chip. FP16 transforms rounded once to FP32, fused dot
  products and FP32 accumulation, with infinities, NaNs and subnormals.
- Asymmetric INT8 activations with padding from the zero point, symmetric
  per-channel INT8 weights, partial right and bottom tiles, channel counts
  that are not multiples of eight, and up to 8,192 input channels.
- Bias, requantization, ReLU, ReLU6, leaky ReLU, residual add, 2x2 max and
  average pooling, INT8 or FP16 output.
- Resident and streaming loop orders, column strips for wide layers, and
  layers chained through the scratchpad.
- Descriptor ring with prefetch, fence and event flags, completion and error
  interrupts, cycle, MAC-busy and stall counters, abort.
- AXI4 DMA with 16 read and 8 write bursts in flight, reads returned out of
  order, unaligned 3-D boxes, and SLVERR and DECERR reported against their
  descriptor.

Every feature of the requirements is built and bit-exact against the
reference model. Open items and measured limits are listed in Known issues.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC array busy from first to last tile, 56x56x64-to-64 INT8 F(2x2), 150-cycle read latency, ready low on 20% of cycles | at least 85% | 99.75% (50,176 of 50,303 cycles) | `make perf` |
| F(2x2) cycles over direct cycles on that layer | at most 0.5 | 0.419 (56,953 against 135,974) | `make perf` |
| DMA read bandwidth, long box, 200-cycle read latency | at least 90% | 99.4% (32,768 beats in 32,968 cycles) | `make dma-bw` |
| RTL line and branch coverage | at least 90% | 99.8% lines (3,303 of 3,309), 99.0% branches (1,689 of 1,706), 137 of 137 cover points | `make coverage` |
| FP16 F(2x2) accuracy, largest error over the sum of absolute products, 1/3/8/64 input channels | under 2^-9 | 2^-11.05 worst (RTL runs), 2^-11.07 worst (model) | `make accuracy` |
| FP16 F(4x4) accuracy, same measure | under 2^-7 | 2^-11.36 worst (RTL runs), 2^-11.05 worst (model) | `make accuracy` |
| Mutants killed | 30, at most two waived | 61 of 65 rows killed, 3 proved equivalent, 1 waived | `make mutants` |
| MAC array busy from first to last tile, 112x112x64-to-64 INT8 stride-2 F(2x2) with PAD (IN row pitch 2 modulo 16), 150-cycle read latency, ready low on 20% of cycles | at least 85% | 98.31% (92,416 of 94,008 cycles) | `make perf` |
| Stride-2 F(2x2) cycles over direct stride-2 cycles on that layer | at most 0.75 | 0.683 (106,951 against 156,610) | `make perf` |
| FP16 stride-2 F(2x2) accuracy, same measure | under 2^-9 | 2^-11.51 worst (RTL runs), 2^-11.10 worst (model) | `make accuracy` |
| Formal proofs of ordering and ownership | all pass | 18 of 18 tasks, the scoreboard unbounded | `make formal` |
| 1x1 INT8 layer with 16 input channels, array busy | none | 41.38% (8,064 of 19,489 cycles) | `measure_1x1_c16` in `make test` |
| 56x56x64-to-64 FP16 cycles, array busy from first to last tile: F(2x2), F(4x4), direct | none | 221,257, 100.0%; 174,127, 98.2%; 536,995, 100.0% | `make perf` |
| FP16 F(4x4) on that layer, longest time from a swap to the next full weight set, against the pass from swap to swap | none | 32 cycles against 57 (14-tile batches) | `make perf` |
| FP16 F(4x4) with late weight requests (64x16x32 to 16, 16-tile passes, 200-cycle reads), array busy and longest swap to full set | none | 42.21% (8,412 idle of 14,556 cycles), 498 cycles | `fp16_f4_late_wset` in `make test` |
| 7x7x2,048-to-512 INT8 F(2x2) in the streaming order with KEEP clear, array busy | none | 29.70% of 892,228 cycles | `make perf` |
| 112x112x64-to-64 FP16 stride-2 F(2x2) with PAD, cycles and array busy | none | 390,186, 100.00% | `make perf` |
| 112x112x64-to-64 INT8 stride-2 F(2x2) at an IN row pitch of 4 modulo 16, cycles and array busy | none | 197,790, 50.00% | `make perf` |
| 14x14x512-to-7x7x512 INT8 stride 2, cycles and array busy: stride-2 F(2x2), direct | none | 420,943, 36.00%; 488,032, 54.43% | `make perf-deep` |
| MAC array busy from first to last tile, 56x56x64-to-64 INT8 F(2x2) with every pair pruned (SPARSE), IN row pitch 4 and plane pitch 2 modulo 4, 150-cycle read latency, ready low on 20% of cycles | at least 90% | 99.50% (25,088 of 25,215 cycles) | `make perf` (`perf-sparse`) |
| SPARSE cycles over dense F(2x2) cycles on that layer | at most 0.62 | 0.571 (32,485 against 56,875) | `make perf` (`perf-sparse`) |
| The same SPARSE layer with BAND_ROWS 1 (28-tile passes), array busy | none | 82.65% (25,088 of 30,355 cycles), 0.603 times the dense cycles | `make perf` (`perf-sparse`) |
| The same SPARSE layer at an IN plane pitch of 0 modulo 4, array busy | none | 50.00% (25,088 of 50,175 cycles), 1.011 times the dense cycles | `make perf` (`perf-sparse`) |

The requirements set no figure for stride-2 F(2x2) or SPARSE. The targets
given for the 112x112x64-to-64 stride-2 layer and the 56x56x64-to-64 SPARSE
layer are the design's own aims, which `make perf` prints beside its figures
without failing on them.

Deep and narrow INT8 layers, all from `make perf-deep`, with 150-cycle reads
and ready low on 20% of cycles. Array busy counts from the first to the last
tile, and the read bytes are compared with the least that the layer needs.

| Layer | Order | Cycles | Array busy | DMA read bytes against the least |
|---|---|---|---|---|
| 28x28x128-to-128 F(2x2) | resident | 58,692 | 98.16% (50,176 of 51,114) | 419,072 against 249,856 (1.68 times) |
| 28x28x128-to-128 direct | resident | 138,015 | 99.98% (129,024 of 129,055) | 399,616 against 249,856 (1.60 times) |
| 14x14x256-to-256 F(2x2) | resident | 59,342 | 99.94% (50,176 of 50,207) | 931,488 against 644,096 (1.45 times) |
| 14x14x256-to-256 direct | resident | 138,045 | 99.98% (129,024 of 129,055) | 866,848 against 644,096 (1.35 times) |
| 14x14x256-to-256 F(2x2) SPARSE | resident | 55,213 | 52.73% (25,088 of 47,582) | 1,287,040 against 906,240 (1.42 times) |
| 7x7x512-to-512 F(2x2) | resident | 141,693 | 48.72% (65,536 of 134,510) | 3,167,360 against 2,392,576 (1.32 times) |
| 7x7x512-to-512 F(2x2) | streaming with KEEP | 118,827 | 58.26% (65,536 of 112,494) | 2,400,384 against 2,392,576 (1.00 times) |
| 7x7x512-to-512 direct | resident | 413,723 | 63.64% (258,048 of 405,500) | 3,164,544 against 2,392,576 (1.32 times) |
| 7x7x512-to-512 F(2x2) SPARSE | resident | 202,813 | 16.75% (32,768 of 195,580) | 4,814,976 against 3,441,152 (1.40 times) |
| 7x7x2,048-to-512 F(2x2) | streaming with KEEP | 441,260 | 61.29% (262,144 of 427,696) | 9,552,416 against 9,545,728 (1.00 times) |
| 7x7x2,048-to-512 direct | streaming with KEEP | 1,639,334 | 63.64% (1,032,192 of 1,622,012) | 9,557,408 against 9,545,728 (1.00 times) |
| Two chained 14x14x256-to-256 F(2x2), the second reading the first's output from the scratchpad with FENCE | resident | 117,124 | 92.43% (100,352 of 108,576), each layer 99.94% (50,176 of 50,207), 8,162 idle cycles at the boundary | 1,455,616 against 1,238,016 (1.18 times) |

A SPARSE layer's least bytes count its sets, so they exceed the dense
layer's. On 14x14x256-to-256 SPARSE takes 0.93 times the cycles of dense
F(2x2), and on 7x7x512-to-512, whose 16-tile passes are shorter than a set's
fill and whose weight groups reload the input, 1.43 times, as the
specification's rule for when SPARSE pays expects.
The requirements set no figure for these layers. For the 7x7x2,048-to-512
F(2x2) layer the project aims at coming within 10% of the 71.1% that its
weight reads allow, at least 64.0%, and that aim is not met.

## Synthesis and layout

The full-size design is synthesized unit by unit and timed whole by
`make synth`. It meets 400 MHz at the slow corner with 28 ps to spare in the
timing of the whole design, with 2,789,344 cells and 868,429 um2. Its worst
path lies in the post-processing's leaky-slope product (Known issues,
Synthesis and layout). `make gls` passes on the netlist. It leaves reset
from X with every control output known and runs one top-level case.

`make pnr` lays out each unit and `make equiv` proves each routed netlist
equal to its RTL. Every unit routes with no router DRC violation and no
negative setup or hold slack at the WC and BC corners at 400 MHz, with
separate minimum and maximum delays on every port, and every routed netlist
is proved equal to its RTL. The minimum delays take a register's shortest
clock-to-output and the library's largest hold time (a macro's) at the fast
corner, and the layout check confirms on each routed unit that its port
clock stands where those delays assume.

The MAC array is laid out with 2 of its 16 position groups
(`POSITION_GROUPS` in `syn/pnp_mac.mk`), because the whole array is
estimated at an hour and 16 GB of layout. Its control still drives groups
placed apart, so the nets from the control to every group are timed. The
scratchpad is laid out at a quarter of its size (`LINES` 1024 and
`WBUF_WORDS` 1024 in `syn/pnp_spad.mk`), because the full size did not
route. Both use the same RTL, constraints and layout settings as the full
size. Every other unit is laid out whole, the post-processing included,
because it has no parameter for a smaller size. Known issues gives every
figure under Synthesis and layout.

## Running

```
make lint       # Verilator -Wall and slang on the shipped file list
make elab       # synthesis lint: no latch, loop, undriven or multiply driven net
make test       # the model's cases, the model checks and every testbench
make formal     # proofs of descriptor ordering and scoreboard ownership
make coverage   # line, branch and cover-point coverage under Verilator
make mutants    # the mutant table against each unit's tests
make perf       # the throughput targets, the FP16 and stride-2 figures, then make perf-deep
make perf-deep  # the deep and narrow layers above (hours)
make dma-bw     # the DMA read bandwidth
make accuracy   # the FP16 accuracy targets, on RTL runs and through the model
make synth      # full-size synthesis at the slow corner (outside CI)
make pnr        # layout of each unit (outside CI)
make equiv      # equivalence of each routed netlist with its RTL (outside CI)
make gls        # netlist simulation after make synth (outside CI)
```

To run only some cases, give `make test FILTER=name`, which leaves out the
model's self-checks (`make model-check` runs them). Every simulation, proof
and model check holds slots of a shared budget of processor slots while it
runs, as many as the processors it keeps busy (see CI). The budget is a folder of lock files named by the environment
variable `PNP_SLOTS`. Without it a target makes a private budget of every
processor (or of `--jobs`). You can share one budget among targets that you
start by hand:

```
python3 dv/slots.py --create build/slots --count 8
export PNP_SLOTS=$PWD/build/slots
```

A top-level case fails on the testbench's cycle watchdog, and each wait of
its script at its own cycle limit. The wall-clock limit only stops a stalled
simulator. It is 600 s plus the script's wait limits at 250 cycles a second
for a top-level case, 1,800 s for a unit testbench, and four times the
longest measured run time for a proof (`dv/formal/limits.list`), at least
1,200 s. A case that hits its limit fails, and its line says so. `make test`
ends with its ten slowest cases, each with its run time, processor time and
limit. `dv/tests/tests.list` lists the cases and says which are long and why.
Tool flow, in `tools/`, says which tool runs each step and gives their
versions.

## CI

`.ci/run` installs what is missing (make, the C++ compiler, Perl, awk, sed
and the Python packages of `dv/model/requirements.txt`), checks that every
command of the steps is installed (`make tools-check`), generates the cases,
and runs `make lint`, `make elab`, `make test`, `make formal`,
`make coverage` and `make mutants`, all of them beside `make test` and in
one slot budget (`build/slots`, as many slots as `nproc` reports). It closes
with the processor time of each step, then its run time, the load average at
the end and the highest that it recorded (every 15 s), and the processor
time of all its steps.
To try a clean clone as CI sees it, run `env -i PATH="$PATH" TERM=dumb
.ci/run`. Without `HOME` it uses `build/home`.

### Slots

A job holds one slot for each processor that it keeps busy, so that the load
of a run alone stays near its slot count. Unit bench cases and top-level
cases whose cycle budget is under 150,000 cycles (`SIM_COMPILED_BUDGET`)
run the simulator's compiled form: each testbench is built once in a run
(about 6 s for the top level, holding two slots), and each case runs that
build on one thread in one slot. A longer top-level case runs the
simulator's own command (`SIM_CMD`), which compiles the design for each case
and compiles hot code on a second thread while it runs, so it holds two
slots (`SIM_THREADS`). On short cases the compiled form takes a fraction of
that command's processor time, and on long ones more (`tools/flow.mk` gives
the pairs measured). The 390 top-level cases under the budget used 2,247 s of
processor time in the compiled form (`dv/run_tests.py --only` with those
cases, the runner of `make test`, on two slots of a machine loaded with other
work), against 5,948 s for the same cases under `SIM_CMD` in the CI run
before. A budget of fewer than four slots cannot run two cases of
`SIM_CMD` side by side, so there the long cases use its one-thread form
(`SIM_CMD_ONE`) and hold one slot. A Verilator build holds one slot for each
compiler job and a proof task in prove mode two (base case and induction). A
coverage run, a proof in bmc or cover mode, the model's self-checks and each
lint tool hold one each. slang parses on one thread, and the Python
references that the unit benches start keep NumPy's BLAS on one thread.
`make mutants` runs the simulator's own command on every case, because one
mutant row is killed only there (Known issues, Compiled form of the
simulator).

A waived mutant row runs against one case of its list that reaches its line
(`MUTANT_WAIVED_CASES` in the `Makefile`), not the whole list, because its
outcome is known and `make mutant-proofs` holds its evidence. Its line in
the output names that case and the reason of `dv/mutants/waived.tsv`. A row
that only a case late in its list kills starts with that case
(`MUTANT_FIRST_CASES`), and runs the whole list if it kills nothing.
`make test FILTER=...` leaves out the model's self-checks, which
`make model-check` runs alone.

### Results

The latest runs of `.ci/run` were made on clean clones with an empty
environment: one alone on the 8 processors of the machine, on the final
RTL and tests (later commits changed documents only), and one under `taskset -c 0,1` on the final RTL without the two
`acc_fp_window` cases, while other jobs used the other six processors.

| Run | Result | Run time | Processor time | `make test` | `make coverage` | `make formal` | `make mutants` | `make lint` | `make cases` |
|---|---|---|---|---|---|---|---|---|---|
| 8 processors, alone | 1,078 passed, 0 failed | 1,772 s | 11,726 s | 6,622 s | 2,352 s | 1,522 s | 1,071 s | 81 s | 73 s |
| 2 processors | 1,076 passed, 0 failed | 4,637 s | 8,918 s | 4,698 s | 1,816 s | 1,373 s | 878 s | 75 s | 66 s |

On 8 processors the cases used 6,393 s of processor time in 1,071 cases and
18 builds, and the highest load average sampled was 7.91 (7.54 at the end).
Coverage reached 99.8% of lines (3,303 of 3,309), 99.0% of branches (1,689
of 1,706) and 137 of 137 cover points. Formal passed 18 of 18 tasks. The
mutants gave 61 killed, none survived, 1 waived and 3 proved equivalent.
Every step of these runs used about twice the processor time of an earlier
run on this machine with nearly the same tests, `make formal` (whose proofs
did not change) 2.0 times, so the machine ran slower than then (Known
issues, CI time on two processors).

## Documents

| Document | File | Contents |
|---|---|---|
| Interface specification | `doc/interface.rst` | ports, registers, descriptor, memory formats, tiling, numerics, errors and the outcome where requests meet. Verify against this |
| Microarchitecture | `doc/architecture.rst` | the units and what passes between them |
| Design review findings | `doc/design_review.rst` | findings of the plan reviews and the tests that cover them |
| Known issues | `doc/known_issues.rst` | measured limits, synthesis and layout results, verification limits |
| Register header | `sw/pnp_regs.h` | the register map and descriptor layout for software |
| Tool flow | `tools/README.rst` | which tool runs each step, and their versions |
| Top-level testbench, Reference model and top-level cases, Formal proofs, Coverage, Mutants | `README.rst` in `dv/tb`, `dv/model`, `dv/formal`, `dv/cov` and `dv/mutants` | how each part of the verification runs |

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `pnp_ship.f` (shipped build) |
| `dv/` | testbenches, bus-functional models, the reference model (`dv/model`), cases (`dv/tests/cases`), mutants, proofs |
| `doc/` | specification and design documents |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | tool commands and versions |
