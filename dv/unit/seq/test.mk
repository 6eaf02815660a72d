UNIT_TESTS += seq

SEQ_RTL := $(sort $(wildcard rtl/units/gb_seq*.v)) rtl/common/gb_ram_1r1w.v
SEQ_SVA := $(wildcard rtl/sva/gb_seq_chk.sv)
SEQ_MODEL := $(addprefix $(CURDIR)/dv/model/,gb_arith.cpp gb_formats.cpp gb_engine.cpp gb_build.cpp)
SEQ_CFLAGS := -CFLAGS "$(TB_INC) -DSPAD_ROWS=304"

.PHONY: test-seq seq-build
seq-build:
	@mkdir -p $(BUILD)/seq/rings $(BUILD)/seq/one $(BUILD)/seq/ksr $(BUILD)/seq/ksrone
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) $(SEQ_CFLAGS) --top-module gb_seq \
		-GSPAD_ROWS=304 -GONE_LIMB_RINGS=0 -Mdir $(BUILD)/seq/rings -o tb_seq \
		$(SEQ_RTL) $(SEQ_SVA) $(CURDIR)/dv/unit/seq/tb_seq.cpp $(SEQ_MODEL)
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) $(SEQ_CFLAGS) -CFLAGS -DONE_LIMB_RINGS=1 \
		--top-module gb_seq -GSPAD_ROWS=304 -GONE_LIMB_RINGS=1 -Mdir $(BUILD)/seq/one -o tb_seq \
		$(SEQ_RTL) $(SEQ_SVA) $(CURDIR)/dv/unit/seq/tb_seq.cpp $(SEQ_MODEL)
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) $(SEQ_CFLAGS) -CFLAGS -DKSR=1 \
		--top-module gb_seq -GKSR=1 -GSPAD_ROWS=304 -GONE_LIMB_RINGS=0 -Mdir $(BUILD)/seq/ksr \
		-o tb_seq $(SEQ_RTL) $(SEQ_SVA) $(CURDIR)/dv/unit/seq/tb_seq.cpp $(SEQ_MODEL)
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) $(SEQ_CFLAGS) -CFLAGS "-DKSR=1 -DONE_LIMB_RINGS=1" \
		--top-module gb_seq -GKSR=1 -GSPAD_ROWS=304 -GONE_LIMB_RINGS=1 -Mdir $(BUILD)/seq/ksrone \
		-o tb_seq $(SEQ_RTL) $(SEQ_SVA) $(CURDIR)/dv/unit/seq/tb_seq.cpp $(SEQ_MODEL)

# KS build with deep rings and two seeds and with one-limb rings, then the KSR build with both;
# the runs stop at the first failing one, and a run without a summary counts as failed
SEQ_RUNS := rings:12345 rings:2718 one:12345 ksr:12345 ksrone:2718

test-seq: seq-build
	@rm -f $(BUILD)/seq/run-*.log; status=0; \
	for run in $(SEQ_RUNS); do \
	  cfg=$${run%%:*}; seed=$${run##*:}; log=$(BUILD)/seq/run-$$cfg-$$seed.log; \
	  $(BUILD)/seq/$$cfg/tb_seq +verilator+rand+reset+2 +seed=$$seed 2>&1 | tee $$log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { status=1; break; }; \
	done; \
	cat $(BUILD)/seq/run-*.log | awk -v runs=$(words $(SEQ_RUNS)) \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	   END {printf "%d passed, %d failed\n", p, f + runs - n}'; \
	exit $$status

# Use-case-2 and use-case-6 sized jobs with unit occupancies from the architecture's rates,
# on the KSR build
.PHONY: test-seq-perf
test-seq-perf:
	@mkdir -p $(BUILD)/seq/perf
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) -CFLAGS "$(TB_INC)" \
		-CFLAGS "-DSPAD_ROWS=4864 -DSEQ_PERF=1 -DKSR=1" --top-module gb_seq -GSPAD_ROWS=4864 -GKSR=1 \
		-Mdir $(BUILD)/seq/perf -o tb_seq \
		$(SEQ_RTL) $(SEQ_SVA) $(CURDIR)/dv/unit/seq/tb_seq.cpp $(SEQ_MODEL)
	$(BUILD)/seq/perf/tb_seq +verilator+rand+reset+2
