# Top-level tests on the netlists of the control units
GATE_TOP_UNITS ?= cmd seq param
GATE_TOP_ROWS := $(SPAD_ROWS_PNR)
GATE_TOP_TESTS ?= top_ks,top_rot,top_mem_error,top_abort
GATE_TOP_BUILD = $(BUILD)/gate/top
GATE_TOP_SYN = $(GATE_TOP_BUILD)/syn/results/asap7
GATE_TOP_NETLISTS = $(foreach unit,$(GATE_TOP_UNITS),$(GATE_TOP_SYN)/gb_$(unit)/synth/1_2_yosys.v)
GATE_TOP_MACROS = $(wildcard dv/gate/fakeram*.v dv/gate/fakeregfile*.v)

# Compile the model in many small groups, because the default of one group per job
# needs more memory per compiler than the shared machine has, and ccache then keeps
# the groups that finished when a build is killed
GATE_TOP_GROUPS ?= 32

# Parameters that gb_top passes to each unit, as the netlists were synthesized
GATE_TOP_PARAMS_cmd = KSR=1 SPAD_ROWS=$(GATE_TOP_ROWS)
GATE_TOP_PARAMS_seq = KSR=1 SPAD_ROWS=$(GATE_TOP_ROWS) ONE_LIMB_RINGS=0
GATE_TOP_PARAMS_param =

# RTL sources of each unit, and the checker files that bind to it or reach inside it
GATE_TOP_SRC_cmd = gb_cmd gb_cmd_[a-z_]*
GATE_TOP_SRC_seq = gb_seq gb_seq_[a-z_]*
GATE_TOP_SRC_param = gb_param gb_param_[a-z_]* gb_crc32
GATE_TOP_SVA_cmd = gb_cmd_chk gb_cov_cmd
GATE_TOP_SVA_seq = gb_seq_chk gb_cov_seq gb_cov_launch gb_perf_chk
GATE_TOP_SVA_param = gb_param_chk gb_cov_param
gate_top_pattern = $(subst $(eval) ,|,$(strip $(foreach unit,$(GATE_TOP_UNITS),$($(1)_$(unit)))))

.PHONY: gate-top gate-top-synth gate-top-prepare gate-top-sim gate-top-reset

gate-top: gate-top-sim gate-top-reset

# Synthesize the units at the depth and KSR value of the top-level build, one at a time
gate-top-synth:
	@for unit in $(GATE_TOP_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit SYN_SPAD_ROWS=$(GATE_TOP_ROWS) SYN_PARAMS= \
	    BUILD=$(abspath $(GATE_TOP_BUILD)) || exit 1; \
	done

# Check tools, cell models and netlists, then write the file lists and the netlist copies
gate-top-prepare:
	@for tool in $(VERILATOR) $(IVERILOG) $(VVP); do \
	  command -v $$tool > /dev/null || { echo "gate-top: $$tool is not on the path"; exit 1; }; \
	done
	@for file in $(GATE_CELLS); do \
	  test -f $$file || { echo "gate-top: cell model $$file is missing"; exit 1; }; \
	done
	@for unit in $(GATE_TOP_UNITS); do \
	  netlist=$(GATE_TOP_SYN)/gb_$$unit/synth/1_2_yosys.v; \
	  test -f $$netlist || { echo "gate-top: no netlist $$netlist, run make gate-top-synth first"; exit 1; }; \
	  newer="$$(find rtl/include rtl/common $$(ls rtl/units/gb_$$unit*.v) -newer $$netlist | head -1)"; \
	  test -z "$$newer" || { echo "gate-top: $$newer is newer than $$netlist, run make gate-top-synth again"; exit 1; }; \
	done
	@mkdir -p $(GATE_TOP_BUILD)
	@grep -hv '^-f' rtl/gb_ksr.f rtl/gb_ks.f \
	  | grep -Ev 'rtl/units/($(call gate_top_pattern,GATE_TOP_SRC))\.v$$' > $(GATE_TOP_BUILD)/rtl.f
	@cat rtl/gb_sva.f rtl/gb_sva_ksr.f \
	  | grep -Ev 'rtl/sva/($(call gate_top_pattern,GATE_TOP_SVA))\.sv$$' > $(GATE_TOP_BUILD)/sva.f
	$(if $(filter cmd,$(GATE_TOP_UNITS)),@echo "dv/gate/gb_gate_bind.sv" >> $(GATE_TOP_BUILD)/sva.f)
	@for unit in $(GATE_TOP_UNITS); do \
	  case $$unit in \
	    cmd) params="$(GATE_TOP_PARAMS_cmd)";; \
	    seq) params="$(GATE_TOP_PARAMS_seq)";; \
	    *) params="";; \
	  esac; \
	  awk -v unit=gb_$$unit -v params="$$params" -f dv/gate/netlist_params.awk \
	    $(GATE_TOP_SYN)/gb_$$unit/synth/1_2_yosys.v > $(GATE_TOP_BUILD)/gb_$$unit.v \
	    || { echo "gate-top: cannot declare the parameters of gb_$$unit"; exit 1; }; \
	  echo "gate-top: gb_$$unit netlist, $$(grep -c '_ASAP7_75t_R ' $(GATE_TOP_BUILD)/gb_$$unit.v) cells," \
	    "$$(grep -cE '^ +fake(ram|regfile)' $(GATE_TOP_BUILD)/gb_$$unit.v) RAM macros, parameters $${params:-none}"; \
	done

# Build the KSR top level of test-top-ksr with the netlists and run the top-level tests
gate-top-sim: gate-top-prepare
	@echo "gate-top: building the KSR top level with the $(GATE_TOP_UNITS) netlists"
	@mkdir -p $(GATE_TOP_BUILD)/vl
	@rm -f $(GATE_TOP_BUILD)/vl/Vtb_top
	@$(VERILATOR) --cc --exe --build $(VL_GATE_FLAGS) --output-groups $(GATE_TOP_GROUPS) \
	  --top-module gb_top -f $(GATE_TOP_BUILD)/rtl.f -f $(GATE_TOP_BUILD)/sva.f \
	  $(foreach unit,$(GATE_TOP_UNITS),$(GATE_TOP_BUILD)/gb_$(unit).v) $(GATE_TOP_MACROS) $(GATE_CELLS_VL) \
	  -GKSR=1 -GSPAD_ROWS=$(GATE_TOP_ROWS) -GONE_LIMB_RINGS=0 \
	  -CFLAGS "$(TOP_TB_INC) -DGB_TB_KSR=1 -DGB_TB_SPAD_ROWS=$(GATE_TOP_ROWS)" \
	  -Mdir $(GATE_TOP_BUILD)/vl -o Vtb_top \
	  $(addprefix $(CURDIR)/,$(TOP_TB_SRC) $(TOP_MODEL_SRC)) \
	  > $(GATE_TOP_BUILD)/build.log 2>&1 \
	  || { tail -20 $(GATE_TOP_BUILD)/build.log; echo "gate-top: build failed"; exit 1; }
	@echo "gate-top: running $(GATE_TOP_TESTS)"
	@stdbuf -oL $(GATE_TOP_BUILD)/vl/Vtb_top $(TOP_RUN) +tests=$(GATE_TOP_TESTS)

# Start the same top level from unknown state in Icarus and check every control output
gate-top-reset: gate-top-prepare
	@echo "gate-top: reset of the KSR top level from unknown state in Icarus"
	@$(IVERILOG) -g2005 -Irtl/include -s tb_gate_top -o $(GATE_TOP_BUILD)/reset.vvp \
	  -Ptb_gate_top.SPAD_ROWS=$(GATE_TOP_ROWS) \
	  dv/gate/tb_gate_top.v -c $(GATE_TOP_BUILD)/rtl.f \
	  $(foreach unit,$(GATE_TOP_UNITS),$(GATE_TOP_BUILD)/gb_$(unit).v) $(GATE_TOP_MACROS) $(GATE_CELLS) \
	  > $(GATE_TOP_BUILD)/reset_build.log 2>&1 \
	  || { grep -v "$(GATE_IVERILOG_SORRY)" $(GATE_TOP_BUILD)/reset_build.log | tail -20; \
	       echo "gate-top: Icarus build failed"; exit 1; }
	@! grep -v "$(GATE_IVERILOG_SORRY)" $(GATE_TOP_BUILD)/reset_build.log \
	  || { echo "gate-top: Icarus warned about the design or the testbench"; exit 1; }
	@$(VVP) -n $(GATE_TOP_BUILD)/reset.vvp | tee $(GATE_TOP_BUILD)/reset.log
	@grep -q "control output known .* after reset: ok$$" $(GATE_TOP_BUILD)/reset.log \
	  && ! grep -q "FAIL" $(GATE_TOP_BUILD)/reset.log \
	  || { echo "gate-top: reset check failed"; exit 1; }
