# Gate-level checks of synthesized unit netlists with the ASAP7 cell models
GATE_UNITS := modmul cmd
GATE_BUILD = $(BUILD)/gate
GATE_NETLIST = $(SYN_RESULTS)/gb_$*/synth/1_2_yosys.v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
# Verilator takes the flip-flops from dv/gate in place of the library's sequential cells,
# so a netlist that uses any other sequential cell fails to build
GATE_CELLS_VL = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_dff.v
GATE_RTL = rtl/include/*.vh rtl/common/*.v $(wildcard rtl/units/gb_$*.v rtl/units/gb_$*_*.v)
IVERILOG ?= iverilog
VVP ?= vvp

# Ask the flow for the top parameters that synth-UNIT gives the unit with the same SYN_SPAD_ROWS
# and SYN_PARAMS, because the netlist does not record them
GATE_PARAMS = $(GATE_BUILD)/$*/params.txt
gate_params = $(SYN_FLOW) GB_UNIT=gb_$(1) FLOW_VARIANT=synth SPAD_ROWS=$(SYN_SPAD_ROWS) \
	GB_PARAMS="$(SYN_PARAMS)" -s print-VERILOG_TOP_PARAMS | awk -f dv/gate/synth_params.awk

# Icarus ignores the edge-sensitive ifnone paths of the flop models' specify blocks and says so
GATE_IVERILOG_SORRY = sorry: ifnone with an edge-sensitive path is not supported

# The cell models carry specify blocks and no timescale in the netlist, which Verilator only warns about
VL_GATE_FLAGS = $(VL_SIM_FLAGS) -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

.PHONY: gate $(addprefix gate-,$(GATE_UNITS))
gate: $(addprefix gate-,$(GATE_UNITS))

$(addprefix gate-,$(GATE_UNITS)): gate-%:
	@for tool in $(VERILATOR) $(IVERILOG) $(VVP); do \
	  command -v $$tool > /dev/null || { echo "gate-$*: $$tool is not on the path"; exit 1; }; \
	done
	@for file in $(GATE_CELLS); do \
	  test -f $$file || { echo "gate-$*: cell model $$file is missing"; exit 1; }; \
	done
	@test -f $(GATE_NETLIST) || { echo "gate-$*: no netlist $(GATE_NETLIST), run make synth-$* first"; exit 1; }
	@newer="$$(find $(GATE_RTL) -newer $(GATE_NETLIST) | head -1)"; \
	  test -z "$$newer" || { echo "gate-$*: $$newer is newer than the netlist, run make synth-$* again"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@$(call gate_params,$*) > $(GATE_PARAMS) \
	  || { echo "gate-$*: cannot read the synthesis parameters of gb_$*"; exit 1; }
	@params="$$(paste -sd ' ' $(GATE_PARAMS))"; echo "gate-$*: parameters of the synth-$* netlist: $${params:-none}"
	@echo "gate-$*: building tb_$* on the gb_$* netlist"
	@$(VERILATOR) --cc --exe --build $(VL_GATE_FLAGS) --top-module gb_$* \
	  -CFLAGS "$(TB_INC)" $$(sed 's/^/-CFLAGS -DGB_TB_/' $(GATE_PARAMS)) \
	  -Mdir $(GATE_BUILD)/$* -o tb_$* $(GATE_NETLIST) $(GATE_CELLS_VL) $(CURDIR)/dv/unit/$*/tb_$*.cpp \
	  > $(GATE_BUILD)/$*/build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/$*/build.log; echo "gate-$*: build failed"; exit 1; }
	@echo "gate-$*: running tb_$* on the netlist"
	@stdbuf -oL $(GATE_BUILD)/$*/tb_$* +verilator+rand+reset+2
	@echo "gate-$*: reset and first access in Icarus from unknown state"
	@$(IVERILOG) -g2005 -Irtl/include -s tb_gate_$* -o $(GATE_BUILD)/$*/reset.vvp \
	  $$(sed 's/^/-Ptb_gate_$*./' $(GATE_PARAMS)) dv/gate/tb_gate_$*.v $(GATE_NETLIST) $(GATE_CELLS) \
	  > $(GATE_BUILD)/$*/reset_build.log 2>&1 \
	  || { grep -v "$(GATE_IVERILOG_SORRY)" $(GATE_BUILD)/$*/reset_build.log | tail -20; \
	       echo "gate-$*: Icarus build failed"; exit 1; }
	@! grep -v "$(GATE_IVERILOG_SORRY)" $(GATE_BUILD)/$*/reset_build.log \
	  || { echo "gate-$*: Icarus warned about the netlist or the testbench"; exit 1; }
	@$(VVP) -n $(GATE_BUILD)/$*/reset.vvp | tee $(GATE_BUILD)/$*/reset.log
	@grep -q "control output known .* after reset: ok$$" $(GATE_BUILD)/$*/reset.log \
	  && ! grep -q "FAIL" $(GATE_BUILD)/$*/reset.log \
	  || { echo "gate-$*: reset check failed"; exit 1; }
