# M27: gb_spad captures the write data on any grant or write flag instead of
# a granted write only
#
# eqy does not finish partitioning gb_spad, so this is an sby miter built the
# way eqy builds one merged partition. The scratchpad is reduced to two rows
# and one coefficient per bank. access_valid_reg, access_write_reg and
# access_wdata_reg stay uncut in both copies, every other flip-flop (the bank
# words included) is exposed, cut and compared, and both copies start with
# every flip-flop at zero.
#
# k-induction with smtbmc and yices at depth 3 was undecided after 20
# minutes, so the miter is given to abc pdr, which needs no depth bound.
# The three renamed registers must exist in gb_spad, or yosys stops before
# the engine starts.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/common/gb_ram_sp.v
chparam -set ROWS 2 -set BANK_COEFS 1 gb_spad
hierarchy -top gb_spad
proc
flatten
memory
opt_clean
rename gb_spad gate
cd gate
rename access_wdata_reg gate_access_wdata_reg
rename access_valid_reg gate_access_valid_reg
rename access_write_reg gate_access_write_reg
cd
design -stash gate
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/common/gb_ram_sp.v
chparam -set ROWS 2 -set BANK_COEFS 1 gb_spad
hierarchy -top gb_spad
proc
flatten
memory
opt_clean
rename gb_spad gold
cd gold
rename access_wdata_reg gold_access_wdata_reg
rename access_valid_reg gold_access_valid_reg
rename access_write_reg gold_access_write_reg
cd
design -copy-from gate -as gate gate
expose -dff -cut -shared gold gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
setundef -zero -init
