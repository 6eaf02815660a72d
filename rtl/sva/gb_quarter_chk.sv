// Quarter pipeline checker
module gb_quarter_chk #(
    parameter int STAGES = 10
) (
    input logic       clk,
    input logic       rst_n,
    input logic       operand_rsp,
    input logic       rsp_trigger,
    input logic       comp_active,
    input logic [1:0] comp_quarter,
    input logic       issue_valid,
    input logic [1:0] issue_quarter,
    input logic       pre_valid,
    input logic [1:0] pre_quarter,
    input logic       out_valid,
    input logic [1:0] out_quarter,
    input logic       out_line_in,
    input logic       out_queue_ready
);

  // Operand lines change only after the last quarter has read them
  a_operand_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !operand_rsp || !comp_active || (comp_quarter == 2'd3));

  a_trigger_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_trigger || !comp_active);

  // Credits keep a place in the output queue for every finished line
  a_out_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !out_line_in || out_queue_ready);

  // Issued quarters in step with the multipliers, the read ahead of the output
  // RAM write and the result registers of the groups
  logic [STAGES-1:0] issued_q;
  logic [STAGES-1:0][1:0] issued_quarter_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[STAGES-2:0], issue_valid};
    end
    issued_quarter_q <= {issued_quarter_q[STAGES-2:0], issue_quarter};
  end

  // The RAMs ahead of the output are read two cycles before the output RAM
  // write, one cycle for the read and one for the result registers
  a_read_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid == issued_q[STAGES-3]);

  a_read_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pre_valid || (pre_quarter == issued_quarter_q[STAGES-3]));

  // Every issued quarter is written once, in issue order
  a_result_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == issued_q[STAGES-1]);

  a_result_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || (out_quarter == issued_quarter_q[STAGES-1]));

endmodule
