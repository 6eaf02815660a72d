UNIT_TESTS += mdown

MDOWN_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_mdown.v rtl/units/gb_mdown_group.v \
	rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_modmul_chk.sv rtl/sva/gb_handshake_chk.sv \
	rtl/sva/gb_limb_chk.sv rtl/sva/gb_quarter_chk.sv rtl/sva/gb_mdown_chk.sv

.PHONY: test-mdown mdown-build
mdown-build:
	@mkdir -p $(BUILD)/mdown
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_mdown \
		--output-split 20000 --output-split-cfuncs 1000 \
		-CFLAGS "-I$(CURDIR)/dv/unit/bconv $(TB_INC)" -Mdir $(BUILD)/mdown -o tb_mdown \
		$(MDOWN_RTL) $(CURDIR)/dv/unit/mdown/tb_mdown.cpp

test-mdown: mdown-build
	$(BUILD)/mdown/tb_mdown +verilator+rand+reset+2 +seed=1
