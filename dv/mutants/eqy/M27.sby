# M27: gb_spad enables the write-data register of its line slices on any
# grant or write flag instead of a granted write only
#
# eqy does not finish partitioning gb_spad, so this is an sby miter built the
# way eqy builds one merged partition. The scratchpad is reduced to its
# smallest legal size, two rows and one coefficient per bank, so there is one
# line slice. The slice's access_wdata and gb_spad's access_valid_reg and
# access_write_reg stay uncut in both copies. Every other flip-flop is
# exposed, cut and compared, and both copies start with every flip-flop at
# zero. Note that expose keeps a cut flip-flop and compares its output, while
# its readers take a free input that the two copies share.
#
# The three registers are renamed by their flattened names, which must exist,
# or yosys stops before the engine starts. The check after expose fails the
# run if a write-data register was cut under another name.
#
# Two more cuts keep the model small. Each cut signal is compared between the
# copies, and both copies read one shared free value in its place, so a cut
# can hide no mismatch.
#  - Each bank RAM is the stub below. It registers its port as a RAM uses it:
#    the enable, the write flag and the address while enabled, and the write
#    data while writing. That register is cut, so the miter compares the RAM
#    ports, and the read data is free but the same in both copies. RAMs that
#    see the same port values return the same data.
#  - The outputs of the slice's requester selects (the $shiftx cells that
#    read req_wdata) are cut. They depend on shared values only, so they
#    always agree. Each is a 3,744-bit shifter that the solver would
#    otherwise bit-blast in every step.
# With the bank words and the selects in the model, bitwuzla took 5 to 17
# minutes. The stubs are read from this file, and the checks after expose
# fail the run if a stub register or a select was not cut.
#
# The three registers are loaded from the grant of the cycle before, so
# k-induction closes at depth 2. The depth is 3 so that the base case reaches
# a RAM write. As a check that the miter sees the write data, the observable
# fault grant_valid & ~grant_write on the same line was run through it, and
# the base case fails in step 2 on the write data of a bank RAM.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# Gate netlist, with the requester selects named
read_verilog -defer -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v ram.v
hierarchy -top gb_spad -chparam ROWS 2 -chparam BANK_COEFS 1
proc
setattr -set steer 1 *gb_spad_slice*/w:req_wdata %co1:+[A] *gb_spad_slice*/t:$shiftx %i %co1:+[Y] *gb_spad_slice*/w:* %i
rename -src a:steer
flatten
opt_clean
rename gb_spad gate
cd gate
rename g_slice[0].u_slice.access_wdata gate_access_wdata
rename access_valid_reg gate_access_valid_reg
rename access_write_reg gate_access_write_reg
cd
design -stash gate

# Gold netlist
read_verilog -defer -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_spad.v @ROOT@/rtl/units/gb_spad_arb.v @ROOT@/rtl/units/gb_spad_bank_group.v @ROOT@/rtl/units/gb_spad_group.v @ROOT@/rtl/units/gb_spad_row.v @ROOT@/rtl/units/gb_spad_slice.v ram.v
hierarchy -top gb_spad -chparam ROWS 2 -chparam BANK_COEFS 1
proc
setattr -set steer 1 *gb_spad_slice*/w:req_wdata %co1:+[A] *gb_spad_slice*/t:$shiftx %i %co1:+[Y] *gb_spad_slice*/w:* %i
rename -src a:steer
flatten
opt_clean
rename gb_spad gold
cd gold
rename g_slice[0].u_slice.access_wdata gold_access_wdata
rename access_valid_reg gold_access_valid_reg
rename access_write_reg gold_access_write_reg
cd
design -copy-from gate -as gate gate

# Miter, with the selects and every other flip-flop cut
expose -cut -shared gold/a:steer gate/a:steer
expose -dff -cut -shared gold gate
select -assert-none gold/w:*wdata*.i gate/w:*wdata*.i
select -assert-count 12 gold/w:*gb_spad_slice.v:*.i
select -assert-count 96 gold/w:*.u_ram.sample_reg.i
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
opt -fast
setundef -zero -init

[file ram.v]
// Bank RAM stub
module gb_ram_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);
  localparam integer SampleW = 2 + ADDR_W + WIDTH;

  reg [SampleW-1:0] sample_reg;

  // Register the port as the RAM uses it
  always @(posedge clk) begin
    sample_reg <= {en, en && we, en ? addr : {ADDR_W{1'b0}}, (en && we) ? wdata : {WIDTH{1'b0}}};
  end

  // Read the cut register, which is free once cut
  assign rdata = sample_reg[WIDTH-1:0];
endmodule
