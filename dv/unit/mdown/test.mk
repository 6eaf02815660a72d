MDOWN_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_mdown.v rtl/units/gb_mdown_group.v \
	$(LINE_UNIT_SVA) rtl/sva/gb_quarter_chk.sv rtl/sva/gb_mdown_chk.sv

$(eval $(call line_unit_test,mdown,$(MDOWN_RTL)))
