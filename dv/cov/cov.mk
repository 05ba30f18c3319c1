# Line, branch and cover-point coverage under Verilator

COV_DIR := $(BUILD)/cov

.PHONY: coverage

coverage: cases
	@echo "coverage: every registered case once, on its first seed, into $(COV_DIR)"
	$(PYTHON) dv/cov/cov_run.py --out $(COV_DIR) $(if $(COV_JOBS),--jobs $(COV_JOBS))
