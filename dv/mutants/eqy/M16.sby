# M16: gb_kmac loads done_tag_reg from the completion queue head in every
# cycle except the pop, instead of in the pop only
#
# The two copies of gb_kmac run side by side on the same inputs, and every
# output except the write data must match, with done_tag compared while
# done_valid is asserted. The lane groups and the accumulator and output RAMs
# are replaced by stubs whose outputs are free, and nothing is assumed of
# them, so only the control around the completion queue is proved. The write
# data comes from those stubs alone, and the script checks that done_tag_reg
# drives no output but done_tag.
#
# The miter returns every granted read four cycles after its grant and sends
# no other response, as the scratchpad's read interface specifies, and
# asserts reset in the first cycle. Nothing else is assumed. Without the read
# model a response with no read in flight could carry a stale last-line flag,
# and the mutant would be seen. Both copies start with every flip-flop at
# zero, and undefined values in their netlists (the write data of a queue
# that is not pushed) are free.
#
# The invariants use hierarchical references, which only read_slang resolves,
# and slang takes one definition per module name. Each copy is therefore
# elaborated by read_verilog and written back out under its own name. The
# gold netlist uses the queue modules of the gate netlist, which come from
# the same gb_fifo source.
#
# k-induction closes at depth 2 on these invariants, each asserted and so
# proved along with the outputs:
#  - the two copies agree in every register except done_tag_reg and those
#    that feed only the stubs (operand lines, accumulator write pointers)
#  - each queue's write pointer is its read pointer plus its count
#  - the read-control queue holds exactly the reads in flight, in order, and
#    its key-a entries and their last-line flags match the miter's record
#  - key-a reads are granted at least five cycles apart, so a key-a response
#    never meets a line that is still issuing quarters
#  - the credits in use equal the lines between their key-a grant and their
#    fetch from the output queue
#  - the last lines from key-a grant to write number the queued commands
#    that have issued all their reads
#  - while the second half of a last line waits for its write grant, the
#    mutant's done_tag_reg already holds the queue head
# The last two carry the waiver's old argument: pops are never in adjacent
# cycles, and a command pushed into an empty queue has no last line in
# flight.
#
# As a check that the miter sees a stale tag, the fault
# if (!(cq_pop) && !wr_valid_reg) on the same line, which reloads the head
# only while no line is being written, fails induction on the last invariant,
# and a cover run finds a done_tag mismatch in step 31.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# Gate netlist, with the check that done_tag_reg reaches done_tag only
read_verilog -lib -I @ROOT@/rtl/include stubs.sv
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/common/gb_fifo.v
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @GATE@/rtl/units/gb_kmac.v
hierarchy -top gb_kmac
proc
rename gb_kmac gb_kmac_gate
write_verilog -noattr gate.v
prep -top gb_kmac_gate
select -assert-count 1 gb_kmac_gate/o:done_tag %ci2 gb_kmac_gate/t:$dff gb_kmac_gate/t:$dffe %u %i
select -assert-none gb_kmac_gate/o:done_tag %ci2 %co* gb_kmac_gate/o:* %i gb_kmac_gate/o:done_tag %d
design -reset

# Gold netlist
read_verilog -lib -I @ROOT@/rtl/include stubs.sv
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/common/gb_fifo.v
read_verilog -sv -nosynthesis -I @ROOT@/rtl/include @ROOT@/rtl/units/gb_kmac.v
hierarchy -top gb_kmac
proc
rename gb_kmac gb_kmac_gold
select gb_kmac_gold
write_verilog -noattr -selected gold.v
select -clear
prep -top gb_kmac_gold
select -assert-count 1 gb_kmac_gold/o:done_tag %ci2 gb_kmac_gold/t:$dff gb_kmac_gold/t:$dffe %u %i
select -assert-none gb_kmac_gold/o:done_tag %ci2 %co* gb_kmac_gold/o:* %i gb_kmac_gold/o:done_tag %d
design -reset

# Miter, with the undriven stub outputs made free
read_slang -I @ROOT@/rtl/include stubs.sv gold.v gate.v miter.sv --top miter
prep -top miter
flatten
memory -nordff
opt_clean
setundef -undriven -anyseq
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
  wire [2*LANES*`GB_COEF_W-1:0] free;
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
  wire [WIDTH-1:0] free;
  assign rd_data = free;
endmodule

[file miter.sv]
`include "gb_defs.vh"

// Assert that a register agrees in the two copies
`define SAME(name) assert (u_gold.name == u_gate.name)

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
  localparam integer Stages = `GB_MODMUL_LAT + 2;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer CtxW = `GB_COEF_W + `GB_MU_W + 1 + 2 * SlotW + 1;
  localparam integer ReadCtlW = 3 + CtxW;
  localparam integer SideW = 2 + 1 + 2 + `GB_COEF_W + 2 * SlotW + 1;
  localparam integer OutEntryW = 2 + 2 * SlotW + 1;
  localparam [2:0] KindB = 3'd3;
  localparam [2:0] KindA = 3'd4;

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
  reg  [     RdLat-1:0] key_a_flight_reg;
  reg  [     RdLat-1:0] last_flight_reg;
  reg                   started_reg = 1'b0;
  wire                  rsp_valid = rst_n && rd_flight_reg[RdLat-1];
  wire                  rd_grant = gold_rd_valid && spad_rd_req_ready;
  wire                  key_a = (u_gold.iss_kind_reg == KindA);
  wire                  last_line = (u_gold.iss_line_reg == u_gold.iss_lines_reg - 1'b1);

  // Return every granted read after the scratchpad latency
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_flight_reg <= {RdLat{1'b0}};
    end else begin
      rd_flight_reg <= {rd_flight_reg[RdLat-2:0], rd_grant};
    end
    started_reg <= 1'b1;
  end

  // Record which reads in flight are key-a reads and which of those end a command
  always @(posedge clk) begin
    if (!rst_n) begin
      key_a_flight_reg <= {RdLat{1'b0}};
      last_flight_reg  <= {RdLat{1'b0}};
    end else begin
      key_a_flight_reg <= {key_a_flight_reg[RdLat-2:0], rd_grant && key_a};
      last_flight_reg  <= {last_flight_reg[RdLat-2:0], rd_grant && key_a && last_line};
    end
  end

  always @* begin
    if (!started_reg) assume (!rst_n);
  end

  gb_kmac_gold u_gold (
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

  // Agree on every register in the cone of the outputs
  always @* begin
    `SAME(cmd_hold_valid_reg);
    `SAME(cmd_hold_reg);
    `SAME(iss_active_reg);
    `SAME(iss_first_reg);
    `SAME(iss_lines_reg);
    `SAME(iss_line_reg);
    `SAME(iss_kind_reg);
    `SAME(iss_q_reg);
    `SAME(iss_mu_reg);
    `SAME(iss_x_reg);
    `SAME(iss_kb_reg);
    `SAME(iss_ka_reg);
    `SAME(iss_acc0_reg);
    `SAME(iss_acc1_reg);
    `SAME(x_gap_reg);
    `SAME(credit_used_reg);
    `SAME(acc_rd_ptr_reg);
    `SAME(comp_active_reg);
    `SAME(comp_quarter_reg);
    `SAME(comp_ctx_reg);
    `SAME(comp_acc_reg);
    `SAME(side_valid_reg);
    `SAME(side_reg);
    `SAME(out_row_reg);
    `SAME(wr_valid_reg);
    `SAME(wr_second_reg);
    `SAME(wr_slot0_reg);
    `SAME(wr_slot1_reg);
    `SAME(wr_last_reg);
    `SAME(done_valid_reg);
    `SAME(u_cq.count_reg);
    `SAME(u_cq.rd_ptr_reg);
    `SAME(u_cq.wr_ptr_reg);
    `SAME(u_read_ctl.count_reg);
    `SAME(u_read_ctl.rd_ptr_reg);
    `SAME(u_read_ctl.wr_ptr_reg);
    `SAME(u_out_queue.count_reg);
    `SAME(u_out_queue.rd_ptr_reg);
    `SAME(u_out_queue.wr_ptr_reg);
    for (int entry = 0; entry < 4; entry++) begin
      `SAME(u_cq.mem_reg[entry]);
      `SAME(u_out_queue.mem_reg[entry]);
    end
    for (int entry = 0; entry < 8; entry++) begin
      `SAME(u_read_ctl.mem_reg[entry]);
    end
  end

  // Keep each queue's write pointer at its read pointer plus its count
  always @* begin
    assert (u_gold.u_cq.count_reg <= 3'd4);
    assert (u_gold.u_cq.wr_ptr_reg == u_gold.u_cq.rd_ptr_reg + u_gold.u_cq.count_reg[1:0]);
    assert (u_gold.u_read_ctl.count_reg <= 4'd8);
    assert (u_gold.u_read_ctl.wr_ptr_reg
        == u_gold.u_read_ctl.rd_ptr_reg + u_gold.u_read_ctl.count_reg[2:0]);
    assert (u_gold.u_out_queue.count_reg <= 3'd4);
    assert (u_gold.u_out_queue.wr_ptr_reg
        == u_gold.u_out_queue.rd_ptr_reg + u_gold.u_out_queue.count_reg[1:0]);
  end

  // Match the reads in flight with the read-control entries, oldest first
  reg [2:0] ahead;
  reg [ReadCtlW-1:0] read_ctl;
  always @* begin
    assert (u_gold.u_read_ctl.count_reg == {3'd0, rd_flight_reg[0]} + rd_flight_reg[1]
        + rd_flight_reg[2] + rd_flight_reg[3]);
    assert ((key_a_flight_reg & ~rd_flight_reg) == {RdLat{1'b0}});
    assert ((last_flight_reg & ~key_a_flight_reg) == {RdLat{1'b0}});
    ahead = 3'd0;
    read_ctl = {ReadCtlW{1'b0}};
    for (int age = RdLat - 1; age >= 0; age--) begin
      if (rd_flight_reg[age]) begin
        read_ctl = u_gold.u_read_ctl.mem_reg[u_gold.u_read_ctl.rd_ptr_reg+ahead];
        assert ((read_ctl[ReadCtlW-1-:3] == KindA) == key_a_flight_reg[age]);
        assert (!key_a_flight_reg[age] || read_ctl[0] == last_flight_reg[age]);
        ahead = ahead + 3'd1;
      end
    end
  end

  // Space key-a grants five cycles apart, clear of the quarter issue
  always @* begin
    assert ((key_a_flight_reg & (key_a_flight_reg - 1'b1)) == {RdLat{1'b0}});
    assert (!key_a_flight_reg[0] || u_gold.x_gap_reg == 2'd1);
    assert (!key_a_flight_reg[1] || u_gold.x_gap_reg == 2'd2);
    assert (!(|key_a_flight_reg[2:0]) || u_gold.iss_kind_reg < KindB);
    assert (!key_a_flight_reg[3] || u_gold.iss_kind_reg != KindA);
    assert (!u_gold.comp_active_reg || u_gold.comp_quarter_reg != 2'd0);
    assert (!(u_gold.comp_active_reg && key_a_flight_reg[0]) || u_gold.comp_quarter_reg[1]);
    assert (!(u_gold.comp_active_reg && key_a_flight_reg[1]) || u_gold.comp_quarter_reg == 2'd3);
    assert (!(u_gold.comp_active_reg && |key_a_flight_reg[3:2]));
  end

  // Count the lines and the last lines from key-a grant to write
  reg [SideW-1:0] side;
  reg [OutEntryW-1:0] out_entry;
  reg [5:0] lines;
  reg [5:0] last_lines;
  always @* begin
    lines = {5'd0, u_gold.comp_active_reg} + u_gold.u_out_queue.count_reg;
    last_lines = {5'd0, u_gold.comp_active_reg && u_gold.comp_ctx_reg[0]};
    for (int age = 0; age < RdLat; age++) begin
      lines = lines + key_a_flight_reg[age];
      last_lines = last_lines + last_flight_reg[age];
    end
    for (int stage = 0; stage < Stages; stage++) begin
      side = u_gold.side_reg[stage*SideW+:SideW];
      if (u_gold.side_valid_reg[stage] && side[SideW-1-:2] == 2'd3) begin
        lines = lines + 6'd1;
        last_lines = last_lines + side[0];
      end
    end
    for (int slot = 0; slot < 4; slot++) begin
      out_entry = u_gold.u_out_queue.mem_reg[u_gold.u_out_queue.rd_ptr_reg+slot[1:0]];
      if (slot < u_gold.u_out_queue.count_reg) begin
        last_lines = last_lines + out_entry[0];
      end
    end
    last_lines = last_lines + (u_gold.wr_valid_reg && u_gold.wr_last_reg);
    assert (u_gold.credit_used_reg <= 3'd4);
    assert (lines == u_gold.credit_used_reg);
    assert (last_lines + u_gold.iss_active_reg == u_gold.u_cq.count_reg);
  end

  // Hold the queue head in the mutant's register ahead of a pop
  always @* begin
    if (u_gold.wr_valid_reg && u_gold.wr_second_reg && u_gold.wr_last_reg) begin
      assert (u_gate.done_tag_reg == u_gold.cq_head);
    end
  end
endmodule
