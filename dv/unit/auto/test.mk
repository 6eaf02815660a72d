UNIT_TESTS += auto

AUTO_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/units/gb_auto_remap.v \
	rtl/units/gb_auto_lanes.v rtl/units/gb_auto_obuf.v rtl/units/gb_auto.v
AUTO_SVA := rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_auto_chk.sv

$(BUILD)/auto/tb_auto: $(AUTO_RTL) $(AUTO_SVA) dv/unit/auto/tb_auto.cpp $(TB_UTIL)
	@mkdir -p $(BUILD)/auto
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_auto \
		-CFLAGS "$(TB_INC)" -Mdir $(BUILD)/auto -o tb_auto \
		$(AUTO_RTL) $(AUTO_SVA) $(CURDIR)/dv/unit/auto/tb_auto.cpp

.PHONY: test-auto test-auto-long auto-build
auto-build: $(BUILD)/auto/tb_auto

test-auto: $(BUILD)/auto/tb_auto
	$(BUILD)/auto/tb_auto +verilator+rand+reset+2

test-auto-long: $(BUILD)/auto/tb_auto
	$(BUILD)/auto/tb_auto +verilator+rand+reset+2 +long
