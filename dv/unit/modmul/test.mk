UNIT_TESTS += modmul

.PHONY: test-modmul modmul-build
modmul-build:
	@mkdir -p $(BUILD)/modmul
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_modmul \
		-CFLAGS "$(TB_INC)" -Mdir $(BUILD)/modmul -o tb_modmul \
		rtl/common/gb_modmul.v rtl/sva/gb_modmul_chk.sv \
		$(CURDIR)/dv/unit/modmul/tb_modmul.cpp

test-modmul: modmul-build
	$(BUILD)/modmul/tb_modmul +verilator+rand+reset+2
