KMAC_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v rtl/common/gb_modmul.v \
	rtl/units/gb_kmac.v rtl/units/gb_kmac_group.v \
	$(LINE_UNIT_SVA) rtl/sva/gb_quarter_chk.sv rtl/sva/gb_kmac_chk.sv

$(eval $(call line_unit_test,kmac,$(KMAC_RTL)))
