# Line, branch and cover-point coverage under Verilator

COV_DIR := $(BUILD)/cov
COV_ALL_DIR := $(BUILD)/cov_all

.PHONY: coverage coverage-select

coverage: cases
	@echo "coverage: the cases of dv/cov/cases.list on their first seed, into $(COV_DIR)"
	$(PYTHON) dv/cov/cov_run.py --out $(COV_DIR) $(if $(COV_JOBS),--jobs $(COV_JOBS))

# Run every case once, then choose again the cases that coverage runs. With
# COV_RESUME=1 a stopped run goes on, keeping its current builds and data.
coverage-select: cases
	@echo "coverage: every registered case once, on its first seed, into $(COV_ALL_DIR)"
	$(PYTHON) dv/cov/cov_run.py --all --out $(COV_ALL_DIR) $(if $(COV_JOBS),--jobs $(COV_JOBS)) \
		$(if $(COV_RESUME),--reuse --resume)
	$(PYTHON) dv/cov/cov_select.py --run $(COV_ALL_DIR)
