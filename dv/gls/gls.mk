# Netlist simulation of pnp_top after make synth, run outside CI

GLS_NETLIST ?= $(BUILD)/syn/pnp_top/pnp_top.v
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(addprefix $(GLS_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GLS_CASE ?= direct3x3_s1_pad1
GLS_TB ?= dv/tb/tb_top.sv
GLS_BUILD := $(BUILD)/gls
GLS_TIMEOUT ?= 7200
GLS_RESET_ARGS ?=

.PHONY: gls gls-inputs

# Check the inputs and write the file lists and the run list
gls-inputs:
	@mkdir -p $(GLS_BUILD)
	@if [ ! -s "$(GLS_NETLIST)" ]; then \
		echo "gls: no netlist at $(GLS_NETLIST); run make synth or set GLS_NETLIST"; exit 1; fi
	@for cells in $(GLS_CELLS); do \
		if [ ! -s "$$cells" ]; then echo "gls: cell models missing: $$cells"; exit 1; fi; \
	done
	@echo "gls: netlist $(GLS_NETLIST)"
	@echo "gls: generating case $(GLS_CASE) into $(GLS_BUILD)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(GLS_BUILD)/cases dv/tests/cases/$(GLS_CASE).json
	@printf '%s\n' $(GLS_CELLS) $(GLS_NETLIST) "-f dv/gls/gls_reset.f" > $(GLS_BUILD)/reset.f
	@printf '%s\n' $(GLS_CELLS) $(GLS_NETLIST) "-f dv/gls/gls_top.f" $(GLS_TB) > $(GLS_BUILD)/top.f
	@{ echo "gls_reset | $(GLS_BUILD)/reset.f | tb_gls_reset | pnp_top | 1 | $(GLS_RESET_ARGS)"; \
	   echo "gls_top_$(GLS_CASE) | $(GLS_BUILD)/top.f | tb_top | pnp_top | 1 | +case=$(GLS_BUILD)/cases/$(GLS_CASE)"; \
	 } > $(GLS_BUILD)/gls.list

# Reset from X, then one top-level case, each judged as the RTL runs are
gls: gls-inputs
	@echo "gls: reset from X and top-level case $(GLS_CASE) on the netlist, one at a time"
	SIM_CMD='$(GLS_SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(GLS_BUILD)/gls.list \
		--known /dev/null --out $(GLS_BUILD)/test --jobs 1 --timeout $(GLS_TIMEOUT) \
		$(if $(GLS_FILTER),--filter $(GLS_FILTER))
