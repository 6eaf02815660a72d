// Barrett multiplier checker
`include "gb_defs.vh"

module gb_modmul_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      en,
    input logic                      in_valid,
    input logic [    `GB_COEF_W-1:0] in_a,
    input logic [    `GB_COEF_W-1:0] in_b,
    input logic [    `GB_COEF_W-1:0] in_q,
    input logic [`GB_MODMUL_LAT-1:0] valid_reg,
    input logic [    `GB_COEF_W+1:0] rem6_reg,
    input logic [    `GB_COEF_W-1:0] q6_reg,
    input logic [    `GB_COEF_W+1:0] rem7_reg,
    input logic [    `GB_COEF_W-1:0] q7_reg
);

  logic                      hold_reg;
  logic [`GB_MODMUL_LAT-1:0] valid_prev_reg;

  // Remember a disabled cycle
  always_ff @(posedge clk) begin
    hold_reg <= rst_n && !en;
    valid_prev_reg <= valid_reg;
  end

  // Check the operand contract
  a_inputs_reduced :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(en && in_valid) || ((in_a < in_q) && (in_b < in_q)));

  // Check the Barrett remainder bounds
  a_rem_below_3q :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid_reg[5] || ({2'b0, rem6_reg} < 3 * {4'b0, q6_reg}));

  a_rem_below_2q :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid_reg[6] || ({1'b0, rem7_reg} < {2'b0, q7_reg, 1'b0}));

  // Hold the valid pipe while disabled
  a_hold_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_reg || (valid_reg == valid_prev_reg));

endmodule

bind gb_modmul gb_modmul_chk u_gb_modmul_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .in_valid(in_valid),
    .in_a(in_a),
    .in_b(in_b),
    .in_q(in_q),
    .valid_reg(valid_reg),
    .rem6_reg(rem6_reg),
    .q6_reg(q6_reg),
    .rem7_reg(rem7_reg),
    .q7_reg(q7_reg)
);
