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
