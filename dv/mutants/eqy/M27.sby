# M27: gb_spad enables the write-data register of its line slices on any
# grant or write flag instead of a granted write only
#
# eqy does not finish partitioning gb_spad, so this is an sby miter built the
# way eqy builds one merged partition. The scratchpad is reduced to its
# smallest legal size, two rows and one coefficient per bank, so there is one
# line slice. The slice's access_wdata and gb_spad's access_valid_reg and
# access_write_reg stay uncut in both copies. Every other flip-flop (the bank
# words included) is exposed, cut and compared, and both copies start with
# every flip-flop at zero.
#
# The three registers are renamed by their flattened names, which must exist,
# or yosys stops before the engine starts. The check after expose fails the
# run if a write-data register was cut under another name.
#
# The requester selects index 13 requesters with four bits, and an index past
# the last one reads x. Map those selects and set their x bits to zero in both
# copies, because the AIGER backend of abc pdr takes no x.
#
# k-induction with smtbmc and yices at depth 3 was undecided after 20 minutes
# on an earlier miter, so this one is given to abc pdr, which needs no depth
# bound.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v @ROOT@/rtl/common/gb_ram_sp.v
chparam -set ROWS 2 -set BANK_COEFS 1 gb_spad
hierarchy -top gb_spad
proc
flatten
memory
opt_clean
rename gb_spad gate
cd gate
rename g_slice[0].u_slice.access_wdata gate_access_wdata
rename access_valid_reg gate_access_valid_reg
rename access_write_reg gate_access_write_reg
cd
design -stash gate
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v @ROOT@/rtl/common/gb_ram_sp.v
chparam -set ROWS 2 -set BANK_COEFS 1 gb_spad
hierarchy -top gb_spad
proc
flatten
memory
opt_clean
rename gb_spad gold
cd gold
rename g_slice[0].u_slice.access_wdata gold_access_wdata
rename access_valid_reg gold_access_valid_reg
rename access_write_reg gold_access_write_reg
cd
design -copy-from gate -as gate gate
expose -dff -cut -shared gold gate
select -assert-none gold/w:*wdata*.i gate/w:*wdata*.i
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -full
techmap t:$shiftx
opt -fast
setundef -zero -init
