# FP16 accuracy against a float64 direct convolution

ACCURACY_DIR := $(BUILD)/accuracy

.PHONY: accuracy

accuracy:
	@mkdir -p $(ACCURACY_DIR)
	@echo "accuracy: generating the top-level cases into $(ACCURACY_DIR)/cases"
	$(PYTHON) dv/model/accuracy.py cases --dir $(ACCURACY_DIR)
	@echo "accuracy: running the top-level cases with seed 1"
	@status=0; SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(ACCURACY_DIR)/accuracy.list \
		--known /dev/null --out $(ACCURACY_DIR)/test || status=$$?; \
	echo "accuracy: measuring the model's layers and the passing runs"; \
	$(PYTHON) dv/model/accuracy.py report --dir $(ACCURACY_DIR) || exit 1; exit $$status
