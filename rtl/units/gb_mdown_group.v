// ModDown lane group
`include "gb_defs.vh"

module gb_mdown_group #(
    parameter integer LANES = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          issue_combine,
    input  wire [        `GB_COEF_W-1:0] issue_q,
    input  wire [        `GB_COEF_W-1:0] sel_s1,
    input  wire [        `GB_COEF_W-1:0] sel_s2,
    input  wire                          pre_combine,
    input  wire [        `GB_COEF_W-1:0] pre_q,
    input  wire [                   1:0] pre_quarter,
    input  wire [  LANES*`GB_COEF_W-1:0] sel_acc,
    input  wire [  LANES*`GB_COEF_W-1:0] sel_conv,
    input  wire [  LANES*`GB_COEF_W-1:0] sel_c,
    input  wire                          in_valid,
    input  wire [        `GB_COEF_W-1:0] in_q,
    input  wire [          `GB_MU_W-1:0] in_mu,
    input  wire [4*LANES*`GB_COEF_W-1:0] late_line,
    output wire [  LANES*`GB_COEF_W-1:0] res
);

  localparam integer COEF_W = `GB_COEF_W;
  localparam integer GROUP_W = LANES * COEF_W;

  // Copy the scalars, primes and selects once per group, because one copy
  // cannot drive the arithmetic of all 64 lanes in the cycle
  reg              combine_reg;
  reg [COEF_W-1:0] q_reg;
  reg [COEF_W-1:0] s1_reg;
  reg [COEF_W-1:0] s2_reg;
  reg              out_combine_reg;
  reg [COEF_W-1:0] out_q_reg;
  reg [       1:0] out_quarter_reg;

  always @(posedge clk) begin
    combine_reg <= issue_combine;
    q_reg <= issue_q;
    s1_reg <= sel_s1;
    s2_reg <= sel_s2;
    out_combine_reg <= pre_combine;
    out_q_reg <= pre_q;
    out_quarter_reg <= pre_quarter;
  end

  // Pick the pre-step quarter of the products in flight
  wire [GROUP_W-1:0] late_quarter = late_line[out_quarter_reg*GROUP_W+:GROUP_W];

  // Scale and add, two products per lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [COEF_W-1:0] late_coef = late_quarter[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] acc_coef = sel_acc[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] conv_coef = sel_conv[lane*COEF_W+:COEF_W];
      wire [COEF_W-1:0] c_coef = sel_c[lane*COEF_W+:COEF_W];
      wire [  COEF_W:0] diff = {1'b0, acc_coef} - {1'b0, conv_coef};
      wire [COEF_W-1:0] diff_mod = diff[COEF_W] ? diff[COEF_W-1:0] + q_reg : diff[COEF_W-1:0];
      wire [COEF_W-1:0] first_a = combine_reg ? diff_mod : c_coef;
      wire [COEF_W-1:0] second_a = combine_reg ? c_coef : {COEF_W{1'b0}};
      reg  [COEF_W-1:0] first_a_reg;
      reg  [COEF_W-1:0] second_a_reg;
      wire [COEF_W-1:0] prod_first;
      wire [COEF_W-1:0] prod_second;
      // The side band carries the valid of both products
      /* verilator lint_off UNUSEDSIGNAL */
      wire              prod_first_valid;
      wire              prod_second_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      // Register the operands, because the difference needs its own cycle
      always @(posedge clk) begin
        first_a_reg  <= first_a;
        second_a_reg <= second_a;
      end

      gb_modmul u_mul_first (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (in_valid),
          .in_a     (first_a_reg),
          .in_b     (s1_reg),
          .in_q     (in_q),
          .in_mu    (in_mu),
          .out_valid(prod_first_valid),
          .out_r    (prod_first)
      );

      gb_modmul u_mul_second (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (in_valid),
          .in_a     (second_a_reg),
          .in_b     (s2_reg),
          .in_q     (in_q),
          .in_mu    (in_mu),
          .out_valid(prod_second_valid),
          .out_r    (prod_second)
      );

      wire [COEF_W-1:0] addend = out_combine_reg ? prod_second : late_coef;
      wire [  COEF_W:0] sum = {1'b0, addend} + {1'b0, prod_first};
      wire [  COEF_W:0] reduced = sum - {1'b0, out_q_reg};

      wire [COEF_W-1:0] res_next = reduced[COEF_W] ? sum[COEF_W-1:0] : reduced[COEF_W-1:0];
      reg  [COEF_W-1:0] res_reg;

      // Register the result, because the quarter select, sum and reduction
      // fill most of the cycle and cannot share it with a RAM access on either
      // side
      always @(posedge clk) begin
        res_reg <= res_next;
      end

      assign res[lane*COEF_W+:COEF_W] = res_reg;
    end
  endgenerate

endmodule
