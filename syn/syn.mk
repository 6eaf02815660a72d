# Synthesis, timing and layout on the OpenROAD flow for ASAP7
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD = $(abspath $(BUILD)/syn)
SYN_CORES ?= 3
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)
SYN_RESULTS = $(SYN_BUILD)/results/asap7
SYN_UNITS := modmul cmd param dma auto ntt xpose twid bconv kmac mdown spad kexp seq
SPAD_ROWS_FULL := 4864
SPAD_ROWS_PNR := 304
SYN_SPAD_ROWS ?= $(SPAD_ROWS_FULL)
SYN_PARAMS ?=

.PHONY: synth pnr

synth: synth-top

# Synthesize one unit at full size and time it at the slow corner
synth-%:
	@mkdir -p $(SYN_BUILD)
	@rm -rf $(foreach dir,results logs reports objects,$(SYN_BUILD)/$(dir)/asap7/gb_$*/synth)
	@echo "synthesizing gb_$* $(SYN_PARAMS)"
	@$(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=synth SPAD_ROWS=$(SYN_SPAD_ROWS) GB_PARAMS="$(SYN_PARAMS)" synth \
	  > $(SYN_BUILD)/gb_$*.synth.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/gb_$*.synth.log; exit 1; }
	@grep -E "Chip area for module|cells$$" $(SYN_BUILD)/reports/asap7/gb_$*/synth/synth_stat.txt | head -2
	@awk '$$3 ~ /DFF/ {flops += $$1} $$3 ~ /^fake/ {macros += $$1} END {print flops+0, "flip-flops,", macros+0, "RAM macros"}' \
	  $(SYN_BUILD)/reports/asap7/gb_$*/synth/synth_stat.txt
	@echo "timing gb_$* at the slow corner"
	@STA_LIBS="$$($(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=synth -s print-LIB_FILES | sed 's/^LIB_FILES: *//')" \
	  STA_DB=$(SYN_RESULTS)/gb_$*/synth/1_synth.odb \
	  STA_SDC=$(CURDIR)/syn/constraints.sdc \
	  openroad -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/gb_$*.sta.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/gb_$*.sta.log; exit 1; }
	@grep -E "^(violating endpoints|worst slack|tns)" $(SYN_BUILD)/gb_$*.sta.log
	@grep -q "^worst slack max [0-9]" $(SYN_BUILD)/gb_$*.sta.log \
	  || { echo "gb_$* fails timing, paths in $(SYN_BUILD)/gb_$*.sta.log"; exit 1; }

# Take units through the whole flow with the layout scratchpad
pnr:
	@set -e; for unit in $(SYN_UNITS); do \
	  if [ -e rtl/units/gb_$$unit.v ] || [ -e rtl/common/gb_$$unit.v ]; then \
	    $(MAKE) --no-print-directory pnr-$$unit; \
	  else \
	    echo "gb_$$unit has no source"; exit 1; \
	  fi; \
	done

pnr-%:
	@mkdir -p $(SYN_BUILD)
	@echo "laying out gb_$*"
	@$(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=pnr SPAD_ROWS=$(SPAD_ROWS_PNR) finish \
	  > $(SYN_BUILD)/gb_$*.pnr.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/gb_$*.pnr.log; exit 1; }
	@echo "checking routed gb_$* at both corners"
	@WC_LIBS="$$($(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=pnr -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: *//')" \
	  BC_LIBS="$$($(SYN_FLOW) GB_UNIT=gb_$* FLOW_VARIANT=pnr -s print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: *//')" \
	  SIGNOFF_RESULTS=$(SYN_RESULTS)/gb_$*/pnr \
	  SIGNOFF_DRC=$(SYN_BUILD)/reports/asap7/gb_$*/pnr/5_route_drc.rpt \
	  openroad -no_init -no_splash -exit syn/signoff.tcl > $(SYN_BUILD)/gb_$*.signoff.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/gb_$*.signoff.log; exit 1; }
	@grep -E "^(unrouted nets|drc violations|setup|hold)" $(SYN_BUILD)/gb_$*.signoff.log
	@! grep -qE "^(unrouted nets|drc violations) [1-9]|^(setup|hold) .* -" $(SYN_BUILD)/gb_$*.signoff.log \
	  || { echo "gb_$* fails sign-off, details in $(SYN_BUILD)/gb_$*.signoff.log"; exit 1; }
