UNIT_TESTS += bconv

BCONV_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_bconv_const.v rtl/units/gb_bconv_mac.v rtl/units/gb_bconv_mac_group.v \
	rtl/units/gb_bconv_reduce.v rtl/units/gb_bconv_reduce_group.v \
	rtl/units/gb_bconv_out.v rtl/units/gb_bconv.v \
	rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_modmul_chk.sv rtl/sva/gb_handshake_chk.sv \
	rtl/sva/gb_limb_chk.sv rtl/sva/gb_bconv_chk.sv

.PHONY: test-bconv test-bconv-long bconv-build
bconv-build:
	@mkdir -p $(BUILD)/bconv
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_bconv --output-split 20000 --output-split-cfuncs 1000 \
		-CFLAGS "-I$(CURDIR)/dv/unit/bconv $(TB_INC)" -Mdir $(BUILD)/bconv -o tb_bconv \
		$(BCONV_RTL) $(CURDIR)/dv/unit/bconv/tb_bconv.cpp

test-bconv: bconv-build
	$(PYTHON) dv/unit/bconv/run_bconv.py --sim $(BUILD)/bconv/tb_bconv --dump $(BUILD)/bconv/excess.txt \
		--suite quick --logn 12

test-bconv-long: bconv-build
	$(PYTHON) dv/unit/bconv/run_bconv.py --sim $(BUILD)/bconv/tb_bconv --dump $(BUILD)/bconv/excess_long.txt \
		--suite long --logn 16
