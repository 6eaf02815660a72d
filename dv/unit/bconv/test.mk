UNIT_TESTS += bconv

# Checkers of the line units gb_bconv, gb_kmac and gb_mdown
LINE_UNIT_SVA := rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_modmul_chk.sv \
	rtl/sva/gb_handshake_chk.sv rtl/sva/gb_limb_chk.sv

# Build the testbench of line unit $(1) from the sources $(2), on the environment of dv/unit/bconv
line_unit_build = $(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_$(1) \
	-CFLAGS "-I$(CURDIR)/dv/unit/bconv $(TB_INC)" -Mdir $(BUILD)/$(1) -o tb_$(1) \
	$(2) $(CURDIR)/dv/unit/$(1)/tb_$(1).cpp

# Targets $(1)-build and test-$(1) of line unit $(1), built from the sources $(2) and run on seed 1
define line_unit_test
UNIT_TESTS += $(1)

.PHONY: test-$(1) $(1)-build
$(1)-build:
	@mkdir -p $(BUILD)/$(1)
	$$(call line_unit_build,$(1),$(2))

test-$(1): $(1)-build
	$(BUILD)/$(1)/tb_$(1) +verilator+rand+reset+2 +seed=1
endef

BCONV_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_bconv_const.v rtl/units/gb_bconv_mac.v rtl/units/gb_bconv_mac_group.v \
	rtl/units/gb_bconv_reduce.v rtl/units/gb_bconv_reduce_group.v \
	rtl/units/gb_bconv_out.v rtl/units/gb_bconv.v $(LINE_UNIT_SVA) rtl/sva/gb_bconv_chk.sv

.PHONY: test-bconv test-bconv-long bconv-build
bconv-build:
	@mkdir -p $(BUILD)/bconv
	$(call line_unit_build,bconv,$(BCONV_RTL))

test-bconv: bconv-build
	$(PYTHON) dv/unit/bconv/run_bconv.py --sim $(BUILD)/bconv/tb_bconv --dump $(BUILD)/bconv/excess.txt \
		--suite quick --logn 12

test-bconv-long: bconv-build
	$(PYTHON) dv/unit/bconv/run_bconv.py --sim $(BUILD)/bconv/tb_bconv --dump $(BUILD)/bconv/excess_long.txt \
		--suite long --logn 16
