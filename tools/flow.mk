# Tool commands of the flow. Everything that names a vendor tool lives here.

# Commands that the CI steps call through the variables below
FLOW_CI_TOOLS = poppy gatesyn

# Simulator: compile and run one testbench. Fields: file list, top, seed,
# module started from a random two-state value, plusargs. By default poppy
# starts eight threads. With --threads 1 --build-threads 1 it still keeps a
# second thread busy beside the simulation (1.4 to 2 processors a run, unit
# testbenches as well), so a run holds SIM_THREADS slots of the processor budget.
SIM_CMD = poppy sim --threads 1 --build-threads 1 -f {filelist} --top {top} --seed {seed} \
	--two-state=random:{seed} --two-state-module {dut} {args}
SIM_THREADS = 2

# The same run on one thread, for a budget too small to hold two runs of SIM_CMD.
# With --build-threads 0, random_stream_1 took 31 to 36 s instead of 21 to 22 s
# and strip_wide_f4_960 125 s instead of 90 s, and the processor time of a case
# ranged from 45% less to 25% more than with one build thread.
SIM_CMD_ONE = poppy sim --threads 1 --build-threads 0 -f {filelist} --top {top} --seed {seed} \
	--two-state=random:{seed} --two-state-module {dut} {args}

# Compiled form of the simulator: one build of a testbench, then each case runs
# the build on one thread, from a random two-state value of every variable.
# It compiles nothing while it runs, so it keeps one steady rate. SIM_CMD
# compiles hot code on its second thread as it runs, which costs several
# seconds of processor time a case and then runs faster. Top-level cases, each
# form run one after the other on two processors while other work loaded the
# rest of the machine, in processor seconds (compiled form against SIM_CMD):
#   fp16_matmul (cycle budget 58,120)               0.9 against 6.5
#   pool_direct_w560_max (58,681)                   3.8 against 16.2
#   stride2_err_output_slverr_f2 (110,826)          2.6 against 15.7
#   stream_keep_balanced_f2 (106,200)              10.9 against 22.7
#   deep_3x3_8192_f2 (189,429)                     57.5 against 55.8
#   measure_1x1_c16 (235,653)                      86.3 against 50.4
#   random_stream_1 (403,529)                     105.2 against 58.3
# Unit bench cases, one after the other on the same loaded machine but not
# pinned to two processors: spad_random 11.3 against 22.2, ktx_random 2.1
# against 9.7, acc_fp_f4_stale 18.5 against 20.7, vpu_fp16_random 25.1
# against 27.0 and fp_random 15.9 against 12.9.
# Unit bench cases and top-level cases whose cycle budget is under
# SIM_COMPILED_BUDGET therefore run the compiled form in one slot, and the
# longer top-level cases run SIM_CMD. The build holds SIM_THREADS slots.
SIM_BUILD_CMD = poppy verilate --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module {top} -f {filelist} -Mdir {dir} -j 1
SIM_RUN_CMD = {dir}/V{top} +verilator+rand+reset+2 +verilator+seed+{seed} {args}
SIM_COMPILED_BUDGET = 150000

# Synthesis lint of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --top pnp_top --rules chip --no-latches -f

# Synthesis of one block at the slow corner. Words: top, output folder, SDC,
# file list, threads, largest memory built from registers, and the modules
# built apart, as one word (none for a flat build).
SYNTH_CMD = tools/synth.sh

# Layout: the stock OpenROAD-flow-scripts, steps run by laypnr. The hook in
# pnr_load.tcl, which every step sources after its constraints, has the virtual
# clock of the port delays follow the clock tree.
PNR_EXE = $(shell command -v laypnr)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE) \
	LAYER_PARASITICS_FILE=$(abspath tools/pnr_load.tcl)
PNR_CHECK_CMD = tools/pnr_check.sh

# Equivalence of a netlist with its RTL: tools/eqcheck.sh TOP WORK_DIR NETLIST STAGES FILE_LIST
EQUIV_CMD = tools/eqcheck.sh

# Netlist simulation: four states from X, cell timing off. Same words as SIM_CMD,
# without the random start.
GLS_SIM_CMD = poppy sim -nospecify -f {filelist} --top {top} --seed {seed} {args}
