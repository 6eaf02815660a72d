rtl/sva/gb_auto_chk.sv
