# NTT datapath synthesis and slow-corner timing

SYN_NTT_DIR := $(BUILD)/syn-ntt
SYN_NTT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/ntt/config.mk WORK_HOME=$(abspath $(SYN_NTT_DIR))
SYN_NTT_TOPS := gb_modmul gb_ntt_bfly

.PHONY: syn-modmul syn-ntt-ctrl

# Synthesize each top of the list given as $(1), then time it at the slow corner
syn_ntt_run = mkdir -p $(SYN_NTT_DIR); \
	set -e; for top in $(1); do \
	  echo "synthesizing $$top"; \
	  $(SYN_NTT_FLOW) SYN_TOP=$$top synth > $(SYN_NTT_DIR)/$$top.flow.log 2>&1 \
	    || { tail -20 $(SYN_NTT_DIR)/$$top.flow.log; exit 1; }; \
	  echo "timing $$top at the slow corner"; \
	  STA_LIBS="$$($(SYN_NTT_FLOW) SYN_TOP=$$top -s print-LIB_FILES | sed 's/^LIB_FILES: *//')" \
	  STA_NETLIST=$(abspath $(SYN_NTT_DIR))/results/asap7/$$top/base/1_2_yosys.v \
	  STA_SDC=$(CURDIR)/syn/ntt/constraints.sdc SYN_TOP=$$top \
	    sta -no_init -no_splash -exit syn/ntt/sta.tcl > $(SYN_NTT_DIR)/$$top.sta.log 2>&1; \
	  grep -E "^(worst slack|tns)" $(SYN_NTT_DIR)/$$top.sta.log; \
	  grep -q "^worst slack max [0-9]" $(SYN_NTT_DIR)/$$top.sta.log; \
	done

syn-modmul:
	@$(call syn_ntt_run,$(SYN_NTT_TOPS))

# The window scheduler and first-window power sets of the engine
syn-ntt-ctrl:
	@$(call syn_ntt_run,gb_ntt_sched gb_ntt_lead)
