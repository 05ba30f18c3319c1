# Synthesis, layout and equivalence targets, run outside CI

SYN_BUILD := $(BUILD)/syn
SYN_FILES := $(SYN_BUILD)/files.f
SYN_SDC := syn/pnp_top.sdc
SYN_CONFIG := $(abspath syn/config.mk)
SYN_THREADS ?= $(shell nproc)
SYN_MEMORY_MAX_BITS := 4096
SYN_UNITS := pnp_cmd pnp_dma pnp_spad pnp_seq pnp_itx pnp_ktx pnp_mac pnp_acc pnp_vpu
PNR_UNITS ?= $(SYN_UNITS)
EQ_UNITS ?= $(PNR_UNITS)

# Wall-clock budget of each proof in seconds. The input transform and the
# post-processing get more, because a loaded machine ended the input
# transform's proof at 30 minutes without an answer. A proof that runs out of
# its budget fails its unit.
EQ_BUDGET_S ?= 1800
EQ_BUDGET_S_pnp_itx ?= 7200
EQ_BUDGET_S_pnp_vpu ?= 10800
# Units whose proof starts from a cycle of reset (i_rst_n low) instead of any
# power-up state. None by default, because that is the weaker claim.
EQ_FROM_RESET_UNITS ?=
EQ_JOBS = $(foreach unit,$(EQ_UNITS),$(unit):$(or $(EQ_BUDGET_S_$(unit)),$(EQ_BUDGET_S)))

.PHONY: synth synth-units pnr equiv syn-files

# RTL parameters of a unit's layout, the VERILOG_TOP_PARAMS of its settings in
# syn/ (pairs of name and value). Synthesis for layout and the equivalence run
# set them on the unit; make synth and make synth-units build the full size.
UNIT_PARAMS = $(MAKE) -s --no-print-directory -f $(SYN_CONFIG) DESIGN_CONFIG=$(SYN_CONFIG) \
	DESIGN_NAME=$(1) --eval='unit-params: ; @echo "$$(VERILOG_TOP_PARAMS)"' unit-params

# Shared packages first, then every other source
syn-files:
	@mkdir -p $(SYN_BUILD)
	@{ echo rtl/pnp_pkg.sv; ls rtl/pnp_*_pkg.sv; ls rtl/pnp_*.sv | grep -v '_pkg\.sv$$'; } > $(SYN_FILES)

# Full-size design at the slow corner with the macros. Each unit is built apart
# and the whole is timed across the unit borders, because a flat build of the
# full design does not fit the memory of a workstation. Fails on negative slack.
synth: syn-files
	@echo "synth: pnp_top into $(SYN_BUILD)/pnp_top, units built apart"
	$(SYNTH_CMD) pnp_top $(SYN_BUILD)/pnp_top $(SYN_SDC) $(SYN_FILES) $(SYN_THREADS) \
		$(SYN_MEMORY_MAX_BITS) "$(SYN_UNITS)"

# Each unit alone from the same constraints; every unit runs, then any failure fails
synth-units: syn-files
	@failed=""; for unit in $(SYN_UNITS); do \
		echo "synth-units: $$unit"; \
		$(SYNTH_CMD) $$unit $(SYN_BUILD)/$$unit $(SYN_SDC) $(SYN_FILES) $(SYN_THREADS) \
			$(SYN_MEMORY_MAX_BITS) > $(SYN_BUILD)/$$unit.log 2>&1 || failed="$$failed $$unit"; \
		grep '^synthesis:' $(SYN_BUILD)/$$unit.log || echo "synth-units: $$unit stopped, see $(SYN_BUILD)/$$unit.log"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed"; exit 1; fi

# Each unit synthesized, laid out at both corners and checked
pnr: syn-files
	@failed=""; for unit in $(PNR_UNITS); do \
		params=$$($(call UNIT_PARAMS,$$unit)) || { failed="$$failed $$unit"; continue; }; \
		echo "pnr: $$unit$${params:+ with $$params}"; \
		$(SYNTH_CMD) $$unit $(SYN_BUILD)/$$unit $(SYN_SDC) $(SYN_FILES) $(SYN_THREADS) \
			$(SYN_MEMORY_MAX_BITS) "" "$$params" > $(SYN_BUILD)/$$unit.log 2>&1 || \
			{ echo "pnr: $$unit synthesis failed, see $(SYN_BUILD)/$$unit.log"; failed="$$failed $$unit"; continue; }; \
		$(PNR_FLOW) DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$$unit NUM_CORES=$(SYN_THREADS) \
			SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD))/$$unit/$$unit.v \
			WORK_HOME=$(abspath $(SYN_BUILD))/layout > $(SYN_BUILD)/$$unit.layout.log 2>&1 || \
			{ echo "pnr: $$unit layout stopped, see $(SYN_BUILD)/$$unit.layout.log"; failed="$$failed $$unit"; continue; }; \
		$(PNR_CHECK_CMD) $$unit $(abspath $(SYN_BUILD))/layout || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

# Each routed netlist against its RTL
equiv: syn-files
	@failed=""; for job in $(EQ_JOBS); do \
		unit=$${job%:*}; budget=$${job#*:}; \
		params=$$($(call UNIT_PARAMS,$$unit)) || { failed="$$failed $$unit"; continue; }; \
		echo "equiv: $$unit$${params:+ with $$params}, budget $$budget s"; \
		reset=; case " $(EQ_FROM_RESET_UNITS) " in *" $$unit "*) reset=i_rst_n;; esac; \
		EQ_BUDGET_S=$$budget EQ_RESET=$$reset $(EQUIV_CMD) $$unit $(abspath $(SYN_BUILD))/eq/$$unit \
			$(abspath $(SYN_BUILD))/layout/results/asap7/$$unit/base/6_final.v \
			$(abspath $(SYN_BUILD))/$$unit/stages $(abspath $(SYN_FILES)) "$$params" || \
			failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv: failed:$$failed"; exit 1; fi
