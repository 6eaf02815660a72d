# M16: gb_kmac loads done_tag_reg from the completion queue head in every
# cycle except the pop, instead of in the pop only
#
# The two copies of gb_kmac run side by side on the same inputs, and every
# output except the write data must match, with done_tag compared while
# done_valid is asserted. The lane groups and the accumulator and output RAMs
# are replaced by stubs whose outputs are free, so only the control around the
# completion queue is proved. The write data comes from those stubs alone, and
# the script checks that done_tag_reg drives no output but done_tag.
#
# The scratchpad returns a read four cycles after its grant and never
# otherwise, as the scratchpad's read interface specifies. Without that rule a
# response with no read in flight could carry a stale last-line flag, and the
# mutant would be seen. Reset is asserted in the first cycle, and both copies
# start with every flip-flop at zero.
#
# The proof needs the invariant that no last line is in flight while the
# completion queue is empty, and a line can wait in the output queue without
# bound, so k-induction cannot close it at any depth. abc pdr finds it.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -I @ROOT@/rtl/include stubs.sv
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/common/gb_fifo.v
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_kmac.v
hierarchy -top gb_kmac
proc
rename gb_kmac gb_kmac_gate
design -stash gate
read_verilog -formal -I @ROOT@/rtl/include stubs.sv
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/common/gb_fifo.v
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_kmac.v
hierarchy -top gb_kmac
proc
design -copy-from gate -as gb_kmac_gate gb_kmac_gate
read_verilog -sv -formal -I @ROOT@/rtl/include miter.sv
prep -top miter
select -assert-count 1 gb_kmac/o:done_tag %ci2 gb_kmac/t:$dff gb_kmac/t:$dffe %u %i
select -assert-none gb_kmac/o:done_tag %ci2 %co* gb_kmac/o:* %i gb_kmac/o:done_tag %d
select -assert-count 1 gb_kmac_gate/o:done_tag %ci2 gb_kmac_gate/t:$dff gb_kmac_gate/t:$dffe %u %i
select -assert-none gb_kmac_gate/o:done_tag %ci2 %co* gb_kmac_gate/o:* %i gb_kmac_gate/o:done_tag %d
flatten
memory -nomap
memory_map
opt_clean
setundef -zero -init

[file stubs.sv]
`include "gb_defs.vh"

module gb_kmac_group #(
    parameter integer LANES = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          pre_first,
    input  wire [        `GB_COEF_W-1:0] pre_q,
    input  wire [                   1:0] pre_quarter,
    input  wire                          in_valid,
    input  wire [  LANES*`GB_COEF_W-1:0] in_x,
    input  wire [  LANES*`GB_COEF_W-1:0] in_b,
    input  wire [  LANES*`GB_COEF_W-1:0] in_a,
    input  wire [        `GB_COEF_W-1:0] in_q,
    input  wire [          `GB_MU_W-1:0] in_mu,
    input  wire [4*LANES*`GB_COEF_W-1:0] acc0_line,
    input  wire [4*LANES*`GB_COEF_W-1:0] acc1_line,
    output wire [  LANES*`GB_COEF_W-1:0] res0,
    output wire [  LANES*`GB_COEF_W-1:0] res1
);
  (* anyseq *) reg [2*LANES*`GB_COEF_W-1:0] free;
  assign {res0, res1} = free;
endmodule

module gb_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);
  (* anyseq *) reg [WIDTH-1:0] free;
  assign rd_data = free;
endmodule

[file miter.sv]
`include "gb_defs.vh"

module miter (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cmd_valid,
    input wire [ `GB_KMC_W-1:0] cmd_data,
    input wire                  spad_rd_req_ready,
    input wire [`GB_LINE_W-1:0] spad_rd_rsp_data,
    input wire                  spad_wr_req_ready
);
  localparam integer RdLat = `GB_SPAD_RD_LAT;

  wire                  gold_cmd_ready;
  wire                  gold_done_valid;
  wire [ `GB_TAG_W-1:0] gold_done_tag;
  wire                  gold_rd_valid;
  wire [`GB_SLOT_W-1:0] gold_rd_slot;
  wire                  gold_wr_valid;
  wire [`GB_SLOT_W-1:0] gold_wr_slot;
  wire                  gate_cmd_ready;
  wire                  gate_done_valid;
  wire [ `GB_TAG_W-1:0] gate_done_tag;
  wire                  gate_rd_valid;
  wire [`GB_SLOT_W-1:0] gate_rd_slot;
  wire                  gate_wr_valid;
  wire [`GB_SLOT_W-1:0] gate_wr_slot;
  reg  [     RdLat-1:0] rd_flight_reg;
  reg                   started_reg = 1'b0;
  wire                  rsp_valid = rst_n && rd_flight_reg[RdLat-1];

  // Return every granted read after the scratchpad latency
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_flight_reg <= {RdLat{1'b0}};
    end else begin
      rd_flight_reg <= {rd_flight_reg[RdLat-2:0], gold_rd_valid && spad_rd_req_ready};
    end
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  gb_kmac u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (gold_cmd_ready),
      .cmd_data         (cmd_data),
      .done_valid       (gold_done_valid),
      .done_tag         (gold_done_tag),
      .spad_rd_req_valid(gold_rd_valid),
      .spad_rd_req_ready(spad_rd_req_ready),
      .spad_rd_req_slot (gold_rd_slot),
      .spad_rd_rsp_valid(rsp_valid),
      .spad_rd_rsp_data (spad_rd_rsp_data),
      .spad_wr_req_valid(gold_wr_valid),
      .spad_wr_req_ready(spad_wr_req_ready),
      .spad_wr_req_slot (gold_wr_slot),
      .spad_wr_req_wdata()
  );

  gb_kmac_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (gate_cmd_ready),
      .cmd_data         (cmd_data),
      .done_valid       (gate_done_valid),
      .done_tag         (gate_done_tag),
      .spad_rd_req_valid(gate_rd_valid),
      .spad_rd_req_ready(spad_rd_req_ready),
      .spad_rd_req_slot (gate_rd_slot),
      .spad_rd_rsp_valid(rsp_valid),
      .spad_rd_rsp_data (spad_rd_rsp_data),
      .spad_wr_req_valid(gate_wr_valid),
      .spad_wr_req_ready(spad_wr_req_ready),
      .spad_wr_req_slot (gate_wr_slot),
      .spad_wr_req_wdata()
  );

  // Compare the two copies once reset has been applied
  always @* begin
    if (started_reg) begin
      assert (gold_cmd_ready == gate_cmd_ready);
      assert (gold_done_valid == gate_done_valid);
      assert (!gold_done_valid || gold_done_tag == gate_done_tag);
      assert (gold_rd_valid == gate_rd_valid);
      assert (!gold_rd_valid || gold_rd_slot == gate_rd_slot);
      assert (gold_wr_valid == gate_wr_valid);
      assert (!gold_wr_valid || gold_wr_slot == gate_wr_slot);
    end
  end
endmodule
