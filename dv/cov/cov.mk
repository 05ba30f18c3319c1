# Line, branch and cover-point coverage under Verilator

COV_DIR := $(BUILD)/cov

.PHONY: coverage

# Allow a case an hour, because the wide strip cases take several minutes even
# in the optimized build and far longer on a loaded machine
coverage: cases
	@echo "coverage: every registered case once, on its first seed, into $(COV_DIR)"
	$(PYTHON) dv/cov/cov_run.py --out $(COV_DIR) --timeout 3600 $(if $(COV_JOBS),--jobs $(COV_JOBS))
