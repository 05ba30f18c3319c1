# Top-level testbench under Verilator

TB_VERILATOR_DIR := $(BUILD)/tb/verilator
TB_CASE ?= dv/tests/cases/reg_reset
TB_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique

# Run a built simulation and pass only on TEST PASSED with no failure line
define tb_verilator_run
	@echo "tb: running $(1) $(2)"
	@$(1) +verilator+rand+reset+2 +verilator+seed+1 $(2) > $(3) 2>&1; status=$$?; cat $(3); \
	test $$status -eq 0 && grep -q '^TEST PASSED' $(3) && \
	! grep -q 'TEST FAILED\|%Error\|Assertion failed' $(3)
endef

.PHONY: tb-verilator tb-verilator-selftest

tb-verilator:
	@mkdir -p $(TB_VERILATOR_DIR)
	@echo "tb: building tb_top under Verilator in $(TB_VERILATOR_DIR)/top"
	verilator $(TB_VERILATOR_FLAGS) --top-module tb_top -f dv/tb/tb_top.f -Mdir $(TB_VERILATOR_DIR)/top
	$(call tb_verilator_run,$(TB_VERILATOR_DIR)/top/Vtb_top,+case=$(TB_CASE),$(TB_VERILATOR_DIR)/top.log)

tb-verilator-selftest:
	@mkdir -p $(TB_VERILATOR_DIR)
	@echo "tb: building the AXI memory self-test under Verilator in $(TB_VERILATOR_DIR)/selftest"
	verilator $(TB_VERILATOR_FLAGS) --top-module pnp_axi_mem_tb -f dv/bfm/pnp_axi_mem_tb.f \
		-Mdir $(TB_VERILATOR_DIR)/selftest
	$(call tb_verilator_run,$(TB_VERILATOR_DIR)/selftest/Vpnp_axi_mem_tb,,$(TB_VERILATOR_DIR)/selftest.log)
