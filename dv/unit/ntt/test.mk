UNIT_TESTS += ntt

NTT_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_sp.v rtl/common/gb_modmul.v \
	rtl/units/gb_ntt_bfly.v rtl/units/gb_twid_pow.v rtl/units/gb_twid.v \
	rtl/units/gb_ntt_ctx.v rtl/units/gb_ntt_exp.v rtl/units/gb_ntt_lead.v rtl/units/gb_ntt_sched.v \
	rtl/units/gb_xpose_slice.v rtl/units/gb_xpose.v rtl/units/gb_ntt.v
NTT_SVA := rtl/sva/gb_chk_pkg.sv rtl/sva/gb_modmul_chk.sv rtl/sva/gb_ntt_chk.sv

$(BUILD)/ntt/tb_ntt: $(NTT_RTL) $(NTT_SVA) dv/unit/ntt/tb_ntt.cpp dv/unit/ntt/ntt_ref.h \
	$(TB_UTIL)
	@mkdir -p $(BUILD)/ntt
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_ntt \
		-Mdir $(BUILD)/ntt -o tb_ntt -CFLAGS "-I$(CURDIR)/dv/unit/ntt $(TB_INC)" \
		$(NTT_RTL) $(NTT_SVA) $(CURDIR)/dv/unit/ntt/tb_ntt.cpp

.PHONY: test-ntt test-ntt-long ntt-build
ntt-build: $(BUILD)/ntt/tb_ntt

test-ntt: $(BUILD)/ntt/tb_ntt
	$(BUILD)/ntt/tb_ntt +verilator+rand+reset+2

test-ntt-long: $(BUILD)/ntt/tb_ntt
	$(BUILD)/ntt/tb_ntt +verilator+rand+reset+2 +long
