UNIT_TESTS += kmac

KMAC_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_kmac.v rtl/units/gb_kmac_group.v \
	rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_modmul_chk.sv rtl/sva/gb_handshake_chk.sv \
	rtl/sva/gb_limb_chk.sv rtl/sva/gb_quarter_chk.sv rtl/sva/gb_kmac_chk.sv

.PHONY: test-kmac kmac-build
kmac-build:
	@mkdir -p $(BUILD)/kmac
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_kmac \
		--output-split 20000 --output-split-cfuncs 1000 \
		-CFLAGS "-I$(CURDIR)/dv/unit/bconv $(TB_INC)" -Mdir $(BUILD)/kmac -o tb_kmac \
		$(KMAC_RTL) $(CURDIR)/dv/unit/kmac/tb_kmac.cpp

test-kmac: kmac-build
	$(BUILD)/kmac/tb_kmac +verilator+rand+reset+2 +seed=1
