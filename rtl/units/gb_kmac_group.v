// Key inner product lane group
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

  localparam integer COEF_W = `GB_COEF_W;
  localparam integer GROUP_W = LANES * COEF_W;

  // Copy the prime and the selects once per group, because one copy cannot
  // drive the sums of all 64 lanes within the cycle
  reg              first_reg;
  reg [COEF_W-1:0] q_reg;
  reg [       1:0] quarter_reg;

  always @(posedge clk) begin
    first_reg <= pre_first;
    q_reg <= pre_q;
    quarter_reg <= pre_quarter;
  end

  // Pick the accumulator quarter of the products in flight
  wire [GROUP_W-1:0] acc0_quarter = acc0_line[quarter_reg*GROUP_W+:GROUP_W];
  wire [GROUP_W-1:0] acc1_quarter = acc1_line[quarter_reg*GROUP_W+:GROUP_W];

  // Multiply and add, two products per lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [COEF_W-1:0] acc0_coef = acc0_quarter[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] acc1_coef = acc1_quarter[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] prod_b;
      wire [COEF_W-1:0] prod_a;
      // The side band carries the valid of both products
      /* verilator lint_off UNUSEDSIGNAL */
      wire              prod_b_valid;
      wire              prod_a_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      gb_modmul u_mul_b (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (in_valid),
          .in_a     (in_x[lane*COEF_W+:COEF_W]),
          .in_b     (in_b[lane*COEF_W+:COEF_W]),
          .in_q     (in_q),
          .in_mu    (in_mu),
          .out_valid(prod_b_valid),
          .out_r    (prod_b)
      );

      gb_modmul u_mul_a (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (in_valid),
          .in_a     (in_x[lane*COEF_W+:COEF_W]),
          .in_b     (in_a[lane*COEF_W+:COEF_W]),
          .in_q     (in_q),
          .in_mu    (in_mu),
          .out_valid(prod_a_valid),
          .out_r    (prod_a)
      );

      wire [COEF_W:0] sum0 = {1'b0, acc0_coef} + {1'b0, prod_b};
      wire [COEF_W:0] sum1 = {1'b0, acc1_coef} + {1'b0, prod_a};
      wire [COEF_W:0] red0 = sum0 - {1'b0, q_reg};
      wire [COEF_W:0] red1 = sum1 - {1'b0, q_reg};

      wire [COEF_W-1:0] res0_next = first_reg ? prod_b : (red0[COEF_W] ? sum0[COEF_W-1:0] : red0[COEF_W-1:0]);
      wire [COEF_W-1:0] res1_next = first_reg ? prod_a : (red1[COEF_W] ? sum1[COEF_W-1:0] : red1[COEF_W-1:0]);
      reg [COEF_W-1:0] res0_reg;
      reg [COEF_W-1:0] res1_reg;

      // Register the results, because the quarter select, sum and reduction
      // fill most of the cycle and cannot share it with a RAM access on either
      // side
      always @(posedge clk) begin
        res0_reg <= res0_next;
        res1_reg <= res1_next;
      end

      assign res0[lane*COEF_W+:COEF_W] = res0_reg;
      assign res1[lane*COEF_W+:COEF_W] = res1_reg;
    end
  endgenerate

endmodule
