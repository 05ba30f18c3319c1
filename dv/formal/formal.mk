# Formal proofs of descriptor ordering and region ownership

FORMAL_OUT := $(BUILD)/formal
FORMAL_RTL := rtl/pnp_pkg.sv rtl/pnp_cmd_fifo.sv rtl/pnp_cmd_count64.sv rtl/pnp_cmd_satcount.sv \
	rtl/pnp_cmd.sv rtl/pnp_seq_pkg.sv rtl/pnp_seq_fifo.sv rtl/pnp_seq_mul.sv rtl/pnp_seq_check.sv \
	rtl/pnp_seq_tiler.sv rtl/pnp_seq_comp.sv rtl/pnp_seq.sv
FORMAL_SEQ_SRC := pnp_pkg.sv pnp_seq_pkg.sv pnp_seq_fifo.sv pnp_seq_mul.sv pnp_seq_check.sv \
	pnp_seq_tiler.sv pnp_seq_comp.sv pnp_seq.sv pnp_formal_fifo.sv pnp_seq_shape.sv \
	pnp_seq_props.sv pnp_seq_bind.sv pnp_seq_formal.sv
FORMAL_SEQ_DV := dv/formal/pnp_formal_fifo.sv dv/formal/pnp_seq_shape.sv dv/formal/pnp_seq_props.sv \
	dv/formal/pnp_seq_bind.sv dv/formal/pnp_seq_formal.sv
FORMAL_JOBS ?= 6

# Layer shapes that the sequencer proofs start from, and the event that ends each prefix
FORMAL_SHAPE_wino := -G SHAPE_MODE=1 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=8 -G SHAPE_RES=1 -G SHAPE_STREAM=0
FORMAL_SHAPE_stream := -G SHAPE_MODE=0 -G SHAPE_IN_C=16 -G SHAPE_OUT_C=16 -G SHAPE_RES=0 -G SHAPE_STREAM=1
FORMAL_UNTIL_start := u_dut.tiler_start
FORMAL_UNTIL_mid := u_dut.cq_pop
FORMAL_UNTIL_late := job_done_valid
FORMAL_PREFIXES := wino_start wino_mid wino_late stream_start

FORMAL_TASKS := dv/formal/cmd.sby:ring2 dv/formal/cmd.sby:ring4 dv/formal/cmd.sby:cover4 \
	dv/formal/cmd.sby:progress2 dv/formal/cmd.sby:progress4 $(foreach p,$(FORMAL_PREFIXES),dv/formal/seq.sby:$(p)) \
	dv/formal/seq.sby:wino_late_progress dv/formal/seq.sby:wino_cover_early dv/formal/seq.sby:wino_cover_late

.PHONY: formal formal-rtl

# Copy the RTL without its simulation assertions, which the formal front end does not read
formal-rtl:
	@mkdir -p $(FORMAL_OUT)/rtl $(FORMAL_OUT)/prefix
	$(PYTHON) dv/formal/strip_sva.py --out $(FORMAL_OUT)/rtl $(FORMAL_RTL)
	cp $(FORMAL_SEQ_DV) $(FORMAL_OUT)/rtl/

# Input traces from reset into each fixed layer, cut at the events named above
$(FORMAL_OUT)/prefix/%.stamp: formal-rtl
	cd $(FORMAL_OUT)/rtl && $(PYTHON) $(CURDIR)/dv/formal/prefix_trace.py \
	  --read "read_slang -D FORMAL --top pnp_seq_formal -G PREFIX=1 $(FORMAL_SHAPE_$*) $(FORMAL_SEQ_SRC)" \
	  $(foreach p,$(filter $*_%,$(FORMAL_PREFIXES)), \
	    --cut $(FORMAL_UNTIL_$(patsubst $*_%,%,$(p)))=$(CURDIR)/$(FORMAL_OUT)/prefix/$(p).yw)
	touch $@

formal: formal-rtl $(FORMAL_OUT)/prefix/wino.stamp $(FORMAL_OUT)/prefix/stream.stamp
	$(PYTHON) dv/formal/run_formal.py --out $(FORMAL_OUT) --jobs $(FORMAL_JOBS) $(FORMAL_TASKS)
