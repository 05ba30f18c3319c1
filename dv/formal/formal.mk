# Formal proofs of descriptor ordering and region ownership

FORMAL_OUT := $(BUILD)/formal
FORMAL_RTL := rtl/pnp_pkg.sv rtl/pnp_fifo.sv rtl/pnp_cmd_count64.sv rtl/pnp_cmd_satcount.sv \
	rtl/pnp_cmd.sv rtl/pnp_seq_pkg.sv rtl/pnp_seq_mul.sv rtl/pnp_csel_add.sv rtl/pnp_seq_check.sv \
	rtl/pnp_seq_strip.sv rtl/pnp_seq_payload.sv rtl/pnp_seq_tiler.sv rtl/pnp_seq_comp.sv rtl/pnp_seq_sb.sv rtl/pnp_seq.sv
FORMAL_SEQ_SRC := pnp_pkg.sv pnp_seq_pkg.sv pnp_fifo.sv pnp_seq_mul.sv pnp_csel_add.sv pnp_seq_check.sv \
	pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq_sb.sv pnp_seq.sv pnp_seq_shape.sv \
	pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
FORMAL_SEQ_DV := dv/formal/pnp_seq_shape.sv dv/formal/pnp_seq_props.sv \
	dv/formal/pnp_seq_bind.sv dv/formal/pnp_seq_formal.sv
FORMAL_SBY := cmd seq seq_sb
# Tasks at once; by default every slot of the processor budget
FORMAL_JOBS ?=

# Layer shapes that the sequencer proofs start from, and the event that ends each prefix
FORMAL_SHAPE_wino := -G SHAPE_MODE=1 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=8 -G SHAPE_RES=1 -G SHAPE_STREAM=0
FORMAL_SHAPE_stream := -G SHAPE_MODE=0 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=16 -G SHAPE_RES=0 -G SHAPE_STREAM=1 \
	-G SHAPE_KEEP=1
FORMAL_SHAPE_chunk := -G SHAPE_MODE=0 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=16 -G SHAPE_RES=0 -G SHAPE_STREAM=1 \
	-G SHAPE_KEEP=0
FORMAL_SHAPE_s2w := -G SHAPE_MODE=1 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=8 -G SHAPE_RES=1 -G SHAPE_STREAM=0 \
	-G SHAPE_STRIDE2=1
FORMAL_SHAPE_sparse := -G SHAPE_MODE=1 -G SHAPE_IN_C=24 -G SHAPE_OUT_C=8 -G SHAPE_RES=1 -G SHAPE_STREAM=0 \
	-G SHAPE_SPARSE=1
# Steps that the proofs from a prefix must reach within their depth (seq.sby)
FORMAL_REACH_sparse := --reach pair_step --reach odd_pair_step --depth 20
FORMAL_UNTIL_start := u_dut.tiler_start
FORMAL_UNTIL_mid := u_dut.cq_pop
FORMAL_UNTIL_late := job_done_valid
FORMAL_PREFIXES := wino_start wino_mid wino_late stream_start chunk_start s2w_start s2w_mid sparse_mid

FORMAL_TASKS := cmd:ring2 cmd:ring4 cmd:cover4 cmd:progress2 cmd:progress4 \
	seq_sb:own seq_sb:cover \
	$(foreach p,$(FORMAL_PREFIXES),seq:$(p)) seq:wino_late_progress seq:wino_cover_early \
	seq:wino_cover_late

.PHONY: formal formal-rtl

# Copy the RTL without its simulation assertions, which the formal front end
# does not read, and point the task files at this build folder
formal-rtl:
	@mkdir -p $(FORMAL_OUT)/rtl $(FORMAL_OUT)/prefix
	$(PYTHON) dv/formal/strip_sva.py --out $(FORMAL_OUT)/rtl $(FORMAL_RTL)
	cp $(FORMAL_SEQ_DV) $(FORMAL_OUT)/rtl/
	for task in $(FORMAL_SBY); do \
		sed 's#@FORMAL_OUT@#$(FORMAL_OUT)#g' dv/formal/$$task.sby > $(FORMAL_OUT)/$$task.sby; \
	done

# Input traces from reset into each fixed layer, cut at the events named above
$(FORMAL_OUT)/prefix/%.stamp: formal-rtl
	cd $(FORMAL_OUT)/rtl && $(PYTHON) $(CURDIR)/dv/slots.py --run -- $(PYTHON) $(CURDIR)/dv/formal/prefix_trace.py \
	  --read "read_slang -D FORMAL --top pnp_seq_formal -G PREFIX=1 $(FORMAL_SHAPE_$*) $(FORMAL_SEQ_SRC)" \
	  --never inval_valid $(FORMAL_REACH_$*) \
	  $(foreach p,$(filter $*_%,$(FORMAL_PREFIXES)), \
	    --cut $(FORMAL_UNTIL_$(patsubst $*_%,%,$(p)))=$(CURDIR)/$(FORMAL_OUT)/prefix/$(p).yw)
	touch $@

formal: formal-rtl $(FORMAL_OUT)/prefix/wino.stamp $(FORMAL_OUT)/prefix/stream.stamp \
	$(FORMAL_OUT)/prefix/chunk.stamp $(FORMAL_OUT)/prefix/s2w.stamp $(FORMAL_OUT)/prefix/sparse.stamp
	$(PYTHON) dv/formal/run_formal.py --out $(FORMAL_OUT) $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) \
	  $(foreach t,$(FORMAL_TASKS),$(FORMAL_OUT)/$(subst :,.sby:,$(t)))
