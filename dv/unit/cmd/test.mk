UNIT_TESTS += cmd

CMD_RTL := rtl/units/gb_cmd.v rtl/units/gb_cmd_queue.v rtl/units/gb_cmd_stat.v \
	rtl/sva/gb_chk_pkg.sv rtl/sva/gb_axil_chk.sv rtl/sva/gb_cmd_chk.sv

.PHONY: test-cmd cmd-build
cmd-build:
	@mkdir -p $(BUILD)/cmd
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_cmd \
		-Mdir $(BUILD)/cmd -o tb_cmd $(CMD_RTL) $(CURDIR)/dv/unit/cmd/tb_cmd.cpp

test-cmd: cmd-build
	$(BUILD)/cmd/tb_cmd +verilator+rand+reset+2
