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
# The requester selects stay word-level $shiftx cells, because mapping them to
# gates for abc pdr made a 200 MB model that took 13 minutes to build. The
# three registers are loaded from the grant of the cycle before, so
# k-induction closes at depth 2. yices was still in the induction step after
# 25 minutes, so the engine is bitwuzla. As a check that the miter sees the
# write data, an observable fault on the same line (grant_valid & ~grant_write)
# was run through it, and it fails in the third cycle.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -defer -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v @ROOT@/rtl/common/gb_ram_sp.v
hierarchy -top gb_spad -chparam ROWS 2 -chparam BANK_COEFS 1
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
read_verilog -defer -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v @ROOT@/rtl/common/gb_ram_sp.v
hierarchy -top gb_spad -chparam ROWS 2 -chparam BANK_COEFS 1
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
opt -fast
setundef -zero -init
