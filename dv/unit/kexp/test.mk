UNIT_TESTS += kexp

KEXP_RTL := rtl/common/gb_ram_1r1w.v rtl/units/gb_keccak_round.v rtl/units/gb_keccak_perm.v \
	rtl/units/gb_kexp_sampler.v rtl/units/gb_kexp_rr.v rtl/units/gb_kexp_lane.v rtl/units/gb_kexp.v

.PHONY: test-kexp kexp-build
kexp-build:
	@mkdir -p $(BUILD)/kexp
	$(PYTHON) dv/unit/kexp/gen_cases.py $(BUILD)/kexp/cases.txt
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module tb_kexp \
		-CFLAGS "$(TB_INC)" -Mdir $(BUILD)/kexp -o tb_kexp dv/unit/kexp/tb_kexp.sv \
		$(KEXP_RTL) rtl/sva/gb_kexp_chk.sv $(CURDIR)/dv/unit/kexp/tb_kexp.cpp

test-kexp: kexp-build
	$(BUILD)/kexp/tb_kexp $(BUILD)/kexp/cases.txt +verilator+rand+reset+2
