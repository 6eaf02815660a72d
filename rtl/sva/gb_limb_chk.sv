// Limb read tracker
`include "gb_defs.vh"

module gb_limb_chk #(
    parameter int ENTRIES = 8,
    parameter int INDEX_W = 3,
    parameter int KINDS   = 1,
    parameter int SPAN_W  = 9
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cmd_fire,
    input  logic [     KINDS-1:0][`GB_SLOT_W-1:0] cmd_base,
    input  logic [     KINDS-1:0]                 cmd_reads,
    input  logic [    SPAN_W-1:0]                 cmd_span,
    input  logic [   INDEX_W-1:0]                 head,
    input  logic [     INDEX_W:0]                 count,
    input  logic [`GB_SLOT_W-1:0]                 rd_slot,
    output logic                                  rd_allowed
);

  // Limbs that every command accepted and not yet reported reads
  logic [ENTRIES-1:0][KINDS-1:0][`GB_SLOT_W-1:0] base_q;
  logic [ENTRIES-1:0][KINDS-1:0] reads_q;
  logic [ENTRIES-1:0][`GB_SLOT_W:0] span_q;

  wire [INDEX_W-1:0] tail = head + count[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (rst_n && cmd_fire) begin
      base_q[tail]  <= cmd_base;
      reads_q[tail] <= cmd_reads;
      span_q[tail]  <= (`GB_SLOT_W + 1)'(cmd_span);
    end
  end

  // Find the read slot among the limbs of unreported commands
  always_comb begin
    logic [INDEX_W-1:0] index;
    rd_allowed = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      index = head + k[INDEX_W-1:0];
      for (int kind = 0; kind < KINDS; kind++) begin
        if ((k < count) && reads_q[index][kind]
            && ({1'b0, rd_slot} >= {1'b0, base_q[index][kind]})
            && ({1'b0, rd_slot} < {1'b0, base_q[index][kind]} + span_q[index])) begin
          rd_allowed = 1'b1;
        end
      end
    end
  end

endmodule
