# Polder-NPU build and test entry points

include tools/flow.mk

SHIP_F := rtl/pnp_ship.f
BUILD := build
PYTHON ?= python3

# Extra targets of the testbenches (measurements, unit runs)
-include $(wildcard dv/*/*.mk)

.PHONY: lint test elab cases model-check mutants clean tools-check

# Commands that the CI steps call, the flow's own among them
CI_TOOLS := $(PYTHON) make c++ perl verilator verilator_coverage slang sby yosys yosys-smtbmc bitwuzla \
	$(FLOW_CI_TOOLS)

tools-check:
	@missing=; for tool in $(CI_TOOLS); do command -v $$tool > /dev/null || missing="$$missing $$tool"; done; \
	if [ -n "$$missing" ]; then echo "tools: not installed:$$missing"; exit 1; fi; \
	echo "tools: every command found: $(CI_TOOLS)"

lint:
	@echo "lint: verilator -Wall on $(SHIP_F)"
	verilator --lint-only -Wall --top-module pnp_top rtl/lint_waivers.vlt -f $(SHIP_F)
	@echo "lint: slang on $(SHIP_F)"
	slang --threads 1 --top pnp_top -f $(SHIP_F)

# The model's self-checks run beside the cases, in a slot of the same budget.
# A run of some cases (FILTER) leaves them out; make model-check runs them alone.
MODEL_CHECK := $(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# Simulator commands and the slots that one run holds
SIM_ENV_PLAIN = SIM_CMD='$(SIM_CMD)' SIM_CMD_ONE='$(SIM_CMD_ONE)' SIM_THREADS='$(SIM_THREADS)'
SIM_ENV = $(SIM_ENV_PLAIN) \
	SIM_BUILD_CMD='$(SIM_BUILD_CMD)' SIM_RUN_CMD='$(SIM_RUN_CMD)' SIM_COMPILED_BUDGET='$(SIM_COMPILED_BUDGET)'

test: cases
	$(SIM_ENV) $(PYTHON) dv/run_tests.py --out $(BUILD)/test \
		$(if $(FILTER),--filter $(FILTER),--beside '$(MODEL_CHECK)')

# Generate the cases only when the model, a generator or a case file has changed,
# so that test and coverage can run side by side on the same cases
CASE_STAMP := $(BUILD)/cases/.generated

cases: $(CASE_STAMP)

# The stamp takes the time the generation started, so an input edited while it
# runs is newer than the stamp and the next make generates again.
$(CASE_STAMP): $(wildcard dv/model/*.py dv/tests/cases/*.json dv/itx/gen_cases.py)
	@mkdir -p $(BUILD)/cases
	@touch $@.start
	@echo "test: generating the model's cases into $(BUILD)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(BUILD)/cases dv/tests/cases/*.json
	@echo "test: generating the input transform's FP16 cases into $(BUILD)/itx_cases"
	$(PYTHON) dv/itx/gen_cases.py --out $(BUILD)/itx_cases
	mv $@.start $@

model-check:
	@echo "test: reference model self-checks"
	$(PYTHON) dv/slots.py --run -- $(MODEL_CHECK)

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) $(SHIP_F) > $(BUILD)/elab/elab.log 2>&1; status=$$?; cat $(BUILD)/elab/elab.log; exit $$status

# Units whose own tests pass; their rows of the mutant table run in CI
MUTANT_UNITS := pnp_cmd,pnp_dma,pnp_spad,pnp_seq,pnp_itx,pnp_ktx,pnp_mac,pnp_acc,pnp_vpu,pnp_fp

# Each mutant runs its cases one at a time, because the first failure ends its
# run and a case started beside it would be wasted. Mutants run the simulator's
# own command, not the compiled form: M11 selects bits past the end of a
# vector, and under the compiled form no test fails on it, while an assertion
# fails under the simulator's own command.
mutants: cases
	$(SIM_ENV_PLAIN) $(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --out $(BUILD)/mutants \
		--cases-from $(BUILD)/cases --cases-from $(BUILD)/itx_cases --jobs 6 --test-jobs 1 \
		$(foreach row,$(MUTANT_WAIVED_CASES),--waived-case $(row)) \
		$(foreach row,$(MUTANT_FIRST_CASES),--first-case $(row))

# Waived rows and rows proved equivalent run against one case each, which reaches
# the mutated line, because their outcome is known (dv/mutants/waived.tsv and
# equivalent.tsv). Under coverage, vpu_reset runs M21's reset line 9 times.
# acc_fp_directed calls coef_side 2,080 times, and M35 changes its first
# statement, which every call runs (the coverage build counts no line inside a
# package function, so the call sites show it). seq_shapes runs the reset and
# the store rows lines of M60 and M58.
MUTANT_WAIVED_CASES := M21=vpu_reset.s9 M35=acc_fp_directed.s19 M58=seq_shapes.s1 M60=seq_shapes.s1

# Rows that only a case late in their list kills start with that case, and run
# the whole list only if it kills nothing. In a CI run M49 and M50 each took
# 481 s of processor time through the post-processing list to vpu_s2_random.s37.
MUTANT_FIRST_CASES := M49=vpu_s2_random.s37 M50=vpu_s2_random.s37

clean:
	rm -rf $(BUILD)
