# M07: gb_cmd_stat clears sent_reg to 1 instead of 0 when a record completes
#
# hold_reg and sent_reg stay unmatched so that both live inside one merged
# partition, where k-induction sees the invariant that sent_reg only matters
# while hold_reg is set. Every other register is matched and cut. Both copies
# start with every flip-flop at zero, which is the reset value of the two
# unmatched registers.

[options]
splitnets off

[gold]
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_cmd_stat.v
prep -top gb_cmd_stat
setundef -zero -init

[gate]
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_cmd_stat.v
prep -top gb_cmd_stat
setundef -zero -init

[match gb_cmd_stat]
gold-nomatch sent_reg
gold-nomatch hold_reg
gate-nomatch sent_reg
gate-nomatch hold_reg

[partition gb_cmd_stat]
merge *

[strategy sby]
use sby
depth 3
engine smtbmc yices
