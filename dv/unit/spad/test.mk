UNIT_TESTS += spad
FORMAL_TARGETS += formal-spad

SPAD_RTL := rtl/common/gb_ram_sp.v rtl/units/gb_spad_group.v rtl/units/gb_spad_row.v \
	rtl/units/gb_spad_arb.v rtl/units/gb_spad_bank_group.v rtl/units/gb_spad_slice.v rtl/units/gb_spad.v
SPAD_TEST_ROWS ?= 4864

.PHONY: test-spad spad-build formal-spad
spad-build:
	@mkdir -p $(BUILD)/spad
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module tb_spad -GROWS=$(SPAD_TEST_ROWS) \
		-CFLAGS -DTB_ROWS=$(SPAD_TEST_ROWS) -Mdir $(BUILD)/spad -o tb_spad \
		$(SPAD_RTL) rtl/sva/gb_spad_chk.sv dv/unit/spad/tb_spad.sv $(CURDIR)/dv/unit/spad/tb_spad.cpp

test-spad: spad-build
	$(BUILD)/spad/tb_spad +verilator+rand+reset+2

formal-spad:
	@mkdir -p $(BUILD)/formal-spad
	@cd dv/formal/spad && for task in decode prove_5 prove_7 prove_13 reach_13; do \
		echo "formal-spad: $$task"; \
		sby -f -d $(abspath $(BUILD))/formal-spad/$$task gb_spad_grant.sby $$task \
			> $(abspath $(BUILD))/formal-spad/$$task.log 2>&1; rc=$$?; \
		tail -n 1 $(abspath $(BUILD))/formal-spad/$$task.log; \
		test $$rc -eq 0 || exit 1; \
	done

