UNIT_TESTS += param

PARAM_RTL := rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v rtl/units/gb_crc32.v \
	rtl/units/gb_param_ctrl.v rtl/units/gb_param_load.v rtl/units/gb_param_check.v \
	rtl/units/gb_param_store.v rtl/units/gb_param.v rtl/sva/gb_modmul_chk.sv rtl/sva/gb_param_chk.sv

.PHONY: test-param param-build
param-build:
	@mkdir -p $(BUILD)/param
	$(PYTHON) dv/unit/param/gen_images.py $(BUILD)/param/images
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_param \
		-Mdir $(BUILD)/param -o tb_param $(PARAM_RTL) $(CURDIR)/dv/unit/param/tb_param.cpp

test-param: param-build
	$(BUILD)/param/tb_param +verilator+rand+reset+2 +images=$(BUILD)/param/images
