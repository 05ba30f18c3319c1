# Line, branch and cover-point coverage under Verilator

COV_DIR := $(BUILD)/cov

.PHONY: coverage

# The wide strip cases take about 20 minutes each in the unoptimized coverage build
coverage: cases
	@echo "coverage: every registered case once, on its first seed, into $(COV_DIR)"
	$(PYTHON) dv/cov/cov_run.py --out $(COV_DIR) --timeout 3600
