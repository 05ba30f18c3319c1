# Throughput measurement

PERF_DIR := $(BUILD)/perf
PERF_DIRECT := measure_56x56_direct
PERF_F2 := measure_56x56_direct_f2

# Targets of the requirements, never eased from results
PERF_BUSY_MIN := 85
PERF_RATIO_MAX := 0.5

# Figures reported without a target: FP16 in three modes and the narrow deep INT8 layer
PERF_REPORTED := measure_fp16_56x56_f2 measure_fp16_56x56_f4 measure_fp16_56x56_direct measure_int8_7x7_2048_f2

# The FP16 F(4x4) case whose weight-set record is reported. Its 56-pixel rows give batches of
# 14 tiles, so its passes are shorter than the 64 cycles of a 16-tile batch.
PERF_WSET := measure_fp16_56x56_f4

# Awk rules that read each log's name, its CYCLE and MAC_BUSY register reads,
# the testbench's MAC busy line and its pass line, shared by the figure readers
PERF_COUNTERS = \
	FNR == 1 { n++; name[n] = FILENAME; sub(/.*\//, "", name[n]); sub(/\.s1\.log$$/, "", name[n]) } \
	/ register 0x050 reads / { cycle_lo[n] = substr($$NF, 2, length($$NF) - 2) } \
	/ register 0x054 reads / { cycle_hi[n] = substr($$NF, 2, length($$NF) - 2) } \
	/ register 0x058 reads / { count_lo[n] = substr($$NF, 2, length($$NF) - 2) } \
	/ register 0x05c reads / { count_hi[n] = substr($$NF, 2, length($$NF) - 2) } \
	/^MAC busy: / { busy[n] = $$3; span[n] = $$5 } \
	/^TEST PASSED/ { passed[n] = 1 }

.PHONY: perf perf-targets perf-reported perf-stride2 perf-sparse

perf: perf-targets perf-reported perf-stride2 perf-sparse

perf-targets:
	@mkdir -p $(PERF_DIR)
	@echo "perf: generating $(PERF_DIRECT) and $(PERF_F2) into $(PERF_DIR)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(PERF_DIR)/cases dv/tests/cases/$(PERF_DIRECT).json
	@printf '%s | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case=$(PERF_DIR)/cases/%s\n' \
		$(PERF_DIRECT) $(PERF_DIRECT) $(PERF_F2) $(PERF_F2) > $(PERF_DIR)/perf.list
	@echo "perf: running both cases with seed 1"
	SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(PERF_DIR)/perf.list --known /dev/null \
		--out $(PERF_DIR)/test
	@echo "perf: reading the figures from $(PERF_DIR)/test"
	@awk -v busy_min=$(PERF_BUSY_MIN) -v ratio_max=$(PERF_RATIO_MAX) ' \
	  $(PERF_COUNTERS) \
	  END { \
	    bad = 0; \
	    if (n != 2) { print "perf: FAILED: expected two logs, read " n; exit 1 } \
	    for (i = 1; i <= 2; i++) { \
	      if (!(i in passed)) { print "perf: FAILED: " name[i] " did not pass"; bad = 1 } \
	      if (!(i in cycle_lo) || !(i in cycle_hi)) { print "perf: FAILED: " name[i] " has no CYCLE reads"; bad = 1 } \
	      if (!(i in count_lo) || !(i in count_hi)) { print "perf: FAILED: " name[i] " has no MAC_BUSY reads"; bad = 1 } \
	      if (!(i in busy) || span[i] + 0 == 0) { print "perf: FAILED: " name[i] " has no MAC busy line"; bad = 1 } \
	    } \
	    if (bad) exit 1; \
	    printf "%-26s %10s %10s %10s %11s\n", "case", "cycles", "MAC_BUSY", "span", "busy share"; \
	    for (i = 1; i <= 2; i++) { \
	      cycles[i] = cycle_hi[i] * 4294967296 + cycle_lo[i]; \
	      share[i] = 100 * busy[i] / span[i]; \
	      printf "%-26s %10d %10d %10d %10.2f%%\n", name[i], cycles[i], count_hi[i] * 4294967296 + count_lo[i], span[i], share[i]; \
	    } \
	    ratio = cycles[2] / cycles[1]; \
	    printf "F(2x2) busy share %.2f%%, target at least %d%%\n", share[2], busy_min; \
	    printf "F(2x2) to direct cycles %.3f, target at most %.1f\n", ratio, ratio_max; \
	    if (share[2] < busy_min) { print "perf: FAILED: busy share below target"; bad = 1 } \
	    if (ratio > ratio_max) { print "perf: FAILED: cycle ratio above target"; bad = 1 } \
	    if (bad) exit 1; \
	    print "perf: both targets met" \
	  }' $(PERF_DIR)/test/$(PERF_DIRECT).s1.log $(PERF_DIR)/test/$(PERF_F2).s1.log

perf-reported:
	@mkdir -p $(PERF_DIR)/reported
	@echo "perf: generating $(PERF_REPORTED) into $(PERF_DIR)/reported/cases"
	$(PYTHON) dv/model/gen_case.py --out $(PERF_DIR)/reported/cases $(patsubst %,dv/tests/cases/perf/%.json,$(PERF_REPORTED))
	@for name in $(PERF_REPORTED); do \
	  printf '%s | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case=$(PERF_DIR)/reported/cases/%s\n' $$name $$name; \
	done > $(PERF_DIR)/reported/perf.list
	@echo "perf: running the reported cases with seed 1"
	-SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(PERF_DIR)/reported/perf.list --known /dev/null \
		--out $(PERF_DIR)/reported/test --timeout 7200
	@echo "perf: reading the figures from $(PERF_DIR)/reported/test"
	@awk ' \
	  $(PERF_COUNTERS) \
	  /^Weight sets layer 0: / { \
	    text = $$0; sub(/.*swap to full longest /, "", text); split(text, word, " "); wset_long[n] = word[1]; \
	    text = $$0; sub(/.*later of swap and request to full longest /, "", text); split(text, word, " "); wset_start[n] = word[1]; \
	    text = $$0; sub(/.*swap to swap shortest /, "", text); split(text, word, " "); wset_pass[n] = word[1]; \
	  } \
	  END { \
	    bad = 0; \
	    printf "%-28s %10s %10s %10s %11s\n", "case", "cycles", "MAC_BUSY", "span", "busy share"; \
	    for (i = 1; i <= n; i++) { \
	      if (!(i in passed) || !(i in cycle_lo) || !(i in count_lo) || !(i in busy) || span[i] + 0 == 0) { \
	        print "perf: FAILED: " name[i] " did not pass or printed no counters"; bad = 1; continue \
	      } \
	      printf "%-28s %10d %10d %10d %10.2f%%\n", name[i], cycle_hi[i] * 4294967296 + cycle_lo[i], \
	        count_hi[i] * 4294967296 + count_lo[i], span[i], 100 * busy[i] / span[i]; \
	    } \
	    for (i = 1; i <= n; i++) { \
	      if (name[i] != "$(PERF_WSET)") continue; \
	      wset_found = 1; \
	      if (!(i in wset_long) || wset_long[i] !~ /^[0-9]+$$/ || wset_start[i] !~ /^[0-9]+$$/ || wset_pass[i] !~ /^[0-9]+$$/) { \
	        print "perf: FAILED: $(PERF_WSET) printed no weight-set record"; bad = 1; continue \
	      } \
	      printf "FP16 F(4x4) weight sets: swap to full set longest %d cycles, from the later of swap and request %d cycles, against a pass of %d cycles from swap to swap (a 16-tile pass takes 64)\n", \
	        wset_long[i], wset_start[i], wset_pass[i]; \
	    } \
	    if (!wset_found) { print "perf: FAILED: no log of $(PERF_WSET)"; bad = 1 } \
	    if (n != $(words $(PERF_REPORTED))) { print "perf: FAILED: expected $(words $(PERF_REPORTED)) logs, read " n; bad = 1 } \
	    if (bad) exit 1; \
	    print "perf: figures reported, no targets" \
	  }' $(patsubst %,$(PERF_DIR)/reported/test/%.s1.log,$(PERF_REPORTED))

# Stride-2 figures: the 112x112x64-to-64 INT8 layer with padding (56x56 output) in
# stride-2 Winograd and direct stride 2, and the same layer in FP16 stride-2
# Winograd. The INT8 cases share their data, and each mode has the IN row pitch
# that makes its reads conflict-free (4 modulo 16 words in direct, 2 in stride-2
# Winograd). The stride-2 Winograd layer also runs at a pitch of 4, to show what
# bank conflicts cost. The aims are printed beside the figures, and only a run
# that fails or prints no counters fails the target.
PERF_S2_DIRECT := measure_112x112_stride2_direct
PERF_S2_F2 := measure_112x112_stride2_f2
PERF_S2_FP16 := measure_fp16_112x112_stride2_f2
PERF_S2_PITCH4 := measure_112x112_stride2_f2_pitch4
PERF_S2_BUSY_AIM := 85
PERF_S2_RATIO_AIM := 0.75
PERF_S2_DIR := $(PERF_DIR)/stride2

perf-stride2:
	@mkdir -p $(PERF_S2_DIR)
	@echo "perf-stride2: generating $(PERF_S2_DIRECT), $(PERF_S2_F2), $(PERF_S2_FP16) and $(PERF_S2_PITCH4) into $(PERF_S2_DIR)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(PERF_S2_DIR)/cases dv/tests/cases/$(PERF_S2_DIRECT).json dv/tests/cases/$(PERF_S2_F2).json \
		dv/tests/cases/perf/$(PERF_S2_FP16).json dv/tests/cases/perf/$(PERF_S2_PITCH4).json
	@printf '%s | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case=$(PERF_S2_DIR)/cases/%s\n' \
		$(PERF_S2_DIRECT) $(PERF_S2_DIRECT) $(PERF_S2_F2) $(PERF_S2_F2) $(PERF_S2_FP16) $(PERF_S2_FP16) \
		$(PERF_S2_PITCH4) $(PERF_S2_PITCH4) > $(PERF_S2_DIR)/perf.list
	@echo "perf-stride2: running the four cases with seed 1"
	-SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(PERF_S2_DIR)/perf.list --known /dev/null \
		--out $(PERF_S2_DIR)/test --timeout 7200
	@echo "perf-stride2: reading the figures from $(PERF_S2_DIR)/test"
	@awk -v busy_aim=$(PERF_S2_BUSY_AIM) -v ratio_aim=$(PERF_S2_RATIO_AIM) ' \
	  $(PERF_COUNTERS) \
	  END { \
	    bad = 0; \
	    if (n != 4) { print "perf-stride2: FAILED: expected four logs, read " n; exit 1 } \
	    printf "%-36s %10s %10s %10s %11s\n", "case", "cycles", "MAC_BUSY", "span", "busy share"; \
	    for (i = 1; i <= 4; i++) { \
	      if (!(i in passed) || !(i in cycle_lo) || !(i in cycle_hi) || !(i in count_lo) || !(i in count_hi) || \
	          !(i in busy) || span[i] + 0 == 0) { \
	        print "perf-stride2: FAILED: " name[i] " did not pass or printed no counters"; bad = 1; continue \
	      } \
	      cycles[i] = cycle_hi[i] * 4294967296 + cycle_lo[i]; \
	      share[i] = 100 * busy[i] / span[i]; \
	      printf "%-36s %10d %10d %10d %10.2f%%\n", name[i], cycles[i], count_hi[i] * 4294967296 + count_lo[i], span[i], share[i]; \
	    } \
	    if (bad) exit 1; \
	    ratio = cycles[2] / cycles[1]; \
	    printf "stride-2 Winograd busy share %.2f%%, aim at least %d%%: %s\n", share[2], busy_aim, (share[2] >= busy_aim ? "met" : "missed"); \
	    printf "stride-2 Winograd to direct stride 2 cycles %.3f, aim at most %.2f: %s\n", ratio, ratio_aim, (ratio <= ratio_aim ? "met" : "missed"); \
	    printf "FP16 stride-2 Winograd on the same layer: %d cycles\n", cycles[3]; \
	    printf "stride-2 Winograd at an IN row pitch of 4 modulo 16: busy share %.2f%%, %.3f times the direct cycles\n", share[4], cycles[4] / cycles[1]; \
	    print "perf-stride2: figures reported against the aims" \
	  }' $(PERF_S2_DIR)/test/$(PERF_S2_DIRECT).s1.log $(PERF_S2_DIR)/test/$(PERF_S2_F2).s1.log \
	  $(PERF_S2_DIR)/test/$(PERF_S2_FP16).s1.log $(PERF_S2_DIR)/test/$(PERF_S2_PITCH4).s1.log

# SPARSE figures: the 56x56x64-to-64 INT8 F(2x2) layer with every odd input block
# zero, dense and in its twin as SPARSE sets with every pair pruned, on the same
# data and expected bytes, and the same layer size in SPARSE with BAND_ROWS 1,
# whose 28-tile passes are shorter than a set's fill. These take an IN plane
# pitch of 2 modulo 4 words, where the two planes of a step fall in distinct
# banks. A fourth run keeps the generator's plane pitch of 0 modulo 4, to show
# what bank conflicts cost. The aims are printed beside the figures, and only a
# run that fails or prints no counters fails the target.
PERF_SP_DENSE := measure_sparse_56x56_f2
PERF_SP_SPARSE := measure_sparse_56x56_f2_sparse
PERF_SP_BAND1 := sparse_band1_56
PERF_SP_PLANE0 := measure_sparse_56x56_plane0
PERF_SP_BUSY_AIM := 90
PERF_SP_RATIO_AIM := 0.62
PERF_SP_DIR := $(PERF_DIR)/sparse

perf-sparse:
	@mkdir -p $(PERF_SP_DIR)
	@echo "perf-sparse: generating $(PERF_SP_DENSE), $(PERF_SP_SPARSE), $(PERF_SP_BAND1) and $(PERF_SP_PLANE0) into $(PERF_SP_DIR)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(PERF_SP_DIR)/cases dv/tests/cases/perf/$(PERF_SP_DENSE).json \
		dv/tests/cases/$(PERF_SP_BAND1).json dv/tests/cases/perf/$(PERF_SP_PLANE0).json
	@printf '%s | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case=$(PERF_SP_DIR)/cases/%s\n' \
		$(PERF_SP_DENSE) $(PERF_SP_DENSE) $(PERF_SP_SPARSE) $(PERF_SP_SPARSE) $(PERF_SP_BAND1) $(PERF_SP_BAND1) \
		$(PERF_SP_PLANE0) $(PERF_SP_PLANE0) > $(PERF_SP_DIR)/perf.list
	@echo "perf-sparse: running the four cases with seed 1"
	-SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(PERF_SP_DIR)/perf.list --known /dev/null \
		--out $(PERF_SP_DIR)/test --timeout 7200
	@echo "perf-sparse: reading the figures from $(PERF_SP_DIR)/test"
	@awk -v busy_aim=$(PERF_SP_BUSY_AIM) -v ratio_aim=$(PERF_SP_RATIO_AIM) ' \
	  $(PERF_COUNTERS) \
	  END { \
	    bad = 0; \
	    if (n != 4) { print "perf-sparse: FAILED: expected four logs, read " n; exit 1 } \
	    printf "%-34s %10s %10s %10s %11s\n", "case", "cycles", "MAC_BUSY", "span", "busy share"; \
	    for (i = 1; i <= 4; i++) { \
	      if (!(i in passed) || !(i in cycle_lo) || !(i in cycle_hi) || !(i in count_lo) || !(i in count_hi) || \
	          !(i in busy) || span[i] + 0 == 0) { \
	        print "perf-sparse: FAILED: " name[i] " did not pass or printed no counters"; bad = 1; continue \
	      } \
	      cycles[i] = cycle_hi[i] * 4294967296 + cycle_lo[i]; \
	      share[i] = 100 * busy[i] / span[i]; \
	      printf "%-34s %10d %10d %10d %10.2f%%\n", name[i], cycles[i], count_hi[i] * 4294967296 + count_lo[i], span[i], share[i]; \
	    } \
	    if (bad) exit 1; \
	    ratio = cycles[2] / cycles[1]; \
	    printf "SPARSE busy share %.2f%%, aim at least %d%%: %s\n", share[2], busy_aim, (share[2] >= busy_aim ? "met" : "missed"); \
	    printf "SPARSE to dense F(2x2) cycles %.3f, aim at most %.2f: %s\n", ratio, ratio_aim, (ratio <= ratio_aim ? "met" : "missed"); \
	    printf "SPARSE with BAND_ROWS 1: busy share %.2f%%, %.3f times the dense cycles\n", share[3], cycles[3] / cycles[1]; \
	    printf "SPARSE at an IN plane pitch of 0 modulo 4: busy share %.2f%%, %.3f times the dense cycles\n", share[4], cycles[4] / cycles[1]; \
	    print "perf-sparse: figures reported against the aims" \
	  }' $(PERF_SP_DIR)/test/$(PERF_SP_DENSE).s1.log $(PERF_SP_DIR)/test/$(PERF_SP_SPARSE).s1.log \
	  $(PERF_SP_DIR)/test/$(PERF_SP_BAND1).s1.log $(PERF_SP_DIR)/test/$(PERF_SP_PLANE0).s1.log

# Deep layers in INT8 F(2x2) and direct, two chained layers, the 7x7x512 layer
# in the streaming order beside its resident run, the 14x14x256 and 7x7x512
# layers in SPARSE beside their dense runs, and the 14x14x512-to-7x7x512
# layer in stride-2 Winograd and direct stride 2. These runs take up to hours
# each, so each can be picked alone with PERF_DEEP_CASES.
PERF_DEEP := deep_int8_14x14_512_stride2_f2 deep_int8_14x14_512_stride2_direct deep_int8_28x28_128_f2 deep_int8_14x14_256_f2 deep_int8_14x14_256_sparse \
	deep_int8_14x14_256_chain_f2 deep_int8_7x7_512_f2 deep_int8_7x7_512_sparse deep_int8_28x28_128_direct deep_int8_14x14_256_direct \
	deep_int8_7x7_2048_f2 deep_int8_7x7_512_f2_stream deep_int8_7x7_512_direct deep_int8_7x7_2048_direct
PERF_DEEP_CASES ?= $(PERF_DEEP)
PERF_DEEP_JOBS ?= 2
PERF_DEEP_DIR := $(PERF_DIR)/deep

.PHONY: perf-deep perf-deep-report

perf: perf-deep

perf-deep:
	@mkdir -p $(PERF_DEEP_DIR)/lists
	@echo "perf-deep: generating $(PERF_DEEP_CASES) into $(PERF_DEEP_DIR)/cases"
	$(PYTHON) dv/model/gen_case.py --out $(PERF_DEEP_DIR)/cases $(patsubst %,dv/tests/cases/perf/%.json,$(PERF_DEEP_CASES))
	@echo "perf-deep: running $(words $(PERF_DEEP_CASES)) cases with seed 1, $(PERF_DEEP_JOBS) at a time"
	@for name in $(PERF_DEEP_CASES); do \
	  budget=$$(sed -n 's/^budget //p' $(PERF_DEEP_DIR)/cases/$$name/figures.txt); \
	  printf '%s | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case=$(PERF_DEEP_DIR)/cases/%s +max_cycles=%d\n' \
	    $$name $$name $$((budget + 100000)) > $(PERF_DEEP_DIR)/lists/$$name.list; \
	done
	-@printf '%s\n' $(PERF_DEEP_CASES) | xargs -P $(PERF_DEEP_JOBS) -I NAME \
	  env SIM_CMD='$(SIM_CMD)' $(PYTHON) dv/run_tests.py --lists $(PERF_DEEP_DIR)/lists/NAME.list \
	    --known /dev/null --out $(PERF_DEEP_DIR)/test/NAME --timeout 36000
	@$(MAKE) --no-print-directory perf-deep-report

perf-deep-report:
	@echo "perf-deep: reading the figures from $(PERF_DEEP_DIR)/test"
	$(PYTHON) dv/perf/deep_report.py --cases $(PERF_DEEP_DIR)/cases --logs $(PERF_DEEP_DIR)/test $(PERF_DEEP_CASES)
