# NTT timing models and block runs

.PHONY: syn-ntt-ctrl

# Write a block's timing model and outline from its own synthesis run
abstract-%: synth-%
	@echo "writing the timing model of gb_$*"
	@mkdir -p $(SYN_BUILD)/abstract
	@STA_LIBS="$$($(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=synth -s print-LIB_FILES | sed 's/^LIB_FILES: *//')" \
	  MAKE_TRACKS="$$($(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=synth -s print-MAKE_TRACKS | sed 's/^MAKE_TRACKS: *//')" \
	  STA_DB=$(SYN_RESULTS)/gb_$*/synth/1_synth.odb \
	  STA_SDC=$(CURDIR)/syn/constraints.sdc \
	  ABSTRACT_CELL=gb_$* \
	  ABSTRACT_LIB=$(SYN_BUILD)/abstract/gb_$*.lib \
	  ABSTRACT_LEF=$(SYN_BUILD)/abstract/gb_$*.lef \
	  openroad -no_init -no_splash -exit syn/ntt/abstract.tcl > $(SYN_BUILD)/gb_$*.abstract.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/gb_$*.abstract.log; exit 1; }
	@TMPDIR=/tmp yosys -q -p "read_liberty -lib $(SYN_BUILD)/abstract/gb_$*.lib; \
	  write_verilog -blackboxes $(SYN_BUILD)/abstract/gb_$*.v"

# Build the models that each parent links in place of its blocks
synth-twid: abstract-modmul
synth-ntt: abstract-ntt_bfly abstract-xpose abstract-twid

# The butterfly lane and the engine's controllers, each on its own
syn-ntt-ctrl:
	@set -e; for block in ntt_bfly ntt_sched ntt_lead; do \
	  $(MAKE) --no-print-directory synth-$$block; \
	done
