// Basis conversion output reducers
`include "gb_defs.vh"

module gb_bconv_reduce #(
    parameter integer LANES  = 64,
    parameter integer SUM_W  = 76,
    parameter integer SIDE_W = 31
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire [     LANES*SUM_W-1:0] in_sum,
    input  wire [      `GB_COEF_W-1:0] in_q,
    input  wire [      `GB_COEF_W+4:0] in_m,
    input  wire [          SIDE_W-1:0] in_side,
    output wire                        out_valid,
    output wire [LANES*`GB_COEF_W-1:0] out_r,
    output wire [          SIDE_W-1:0] out_side
);

  localparam integer COEF_W = `GB_COEF_W;
  localparam integer CONST_W = COEF_W + 5;
  localparam integer SHIFT_IN = COEF_W - 1;
  localparam integer HIGH_W = SUM_W - SHIFT_IN;
  localparam integer CONST_LOW_W = CONST_W / 2;
  localparam integer CONST_HIGH_W = CONST_W - CONST_LOW_W;
  localparam integer PROD_LOW_W = HIGH_W + CONST_LOW_W;
  localparam integer PROD_HIGH_W = HIGH_W + CONST_HIGH_W;
  localparam integer PROD_W = HIGH_W + CONST_W;
  localparam integer QUOT_W = PROD_W - CONST_W;
  localparam integer REM_W = COEF_W + 2;
  localparam integer Q_LOW_W = COEF_W / 2;
  localparam integer STAGES = 6;
  localparam integer GROUP_LANES = 2;
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  // Valid and side band through every stage
  reg     [STAGES-1:0] valid_reg;
  reg     [SIDE_W-1:0] side_reg  [0:STAGES-1];
  reg     [COEF_W-1:0] q_reg     [0:STAGES-2];

  integer              stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    side_reg[0] <= in_side;
    q_reg[0] <= in_q;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
    for (stage = 1; stage < STAGES - 1; stage = stage + 1) begin
      q_reg[stage] <= q_reg[stage-1];
    end
  end

  // Copy the constants of the multipliers and the correction once per pair
  // of reducers, because one copy cannot drive all 64 within the cycle
  wire [GROUPS*CONST_W-1:0] group_m;
  wire [ GROUPS*COEF_W-1:0] group_q2;
  wire [ GROUPS*COEF_W-1:0] group_q4;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [CONST_W-1:0] m_reg;
      reg [ COEF_W-1:0] q2_reg;
      reg [ COEF_W-1:0] q4_reg;

      always @(posedge clk) begin
        m_reg  <= in_m;
        q2_reg <= q_reg[1];
        q4_reg <= q_reg[STAGES-3];
      end

      assign group_m[group*CONST_W+:CONST_W] = m_reg;
      assign group_q2[group*COEF_W+:COEF_W]  = q2_reg;
      assign group_q4[group*COEF_W+:COEF_W]  = q4_reg;
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CONST_W-1:0] m1 = group_m[(lane/GROUP_LANES)*CONST_W+:CONST_W];
      wire [COEF_W-1:0] q2 = group_q2[(lane/GROUP_LANES)*COEF_W+:COEF_W];
      wire [COEF_W-1:0] q4 = group_q4[(lane/GROUP_LANES)*COEF_W+:COEF_W];
      reg [SUM_W-1:0] sum_reg;
      reg [PROD_LOW_W-1:0] prod_low_reg;
      reg [PROD_HIGH_W-1:0] prod_high_reg;
      reg [REM_W-1:0] sum_low2_reg;
      reg [REM_W-1:0] sum_low3_reg;
      reg [REM_W-1:0] sum_low4_reg;
      reg [QUOT_W-1:0] quot_reg;
      reg [REM_W-1:0] qq_low_reg;
      reg [REM_W-1:0] qq_high_reg;
      reg [REM_W-1:0] rem_reg;
      reg [COEF_W-1:0] out_reg;

      wire [HIGH_W-1:0] sum_high = sum_reg[SUM_W-1:SHIFT_IN];
      // Keep only the quotient bits and the remainder modulo 2^38
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     PROD_W-1:0] prod = {{(PROD_W - PROD_LOW_W) {1'b0}}, prod_low_reg}
          + {prod_high_reg, {CONST_LOW_W{1'b0}}};
      wire [QUOT_W+Q_LOW_W-1:0] qq_low = quot_reg * q2[Q_LOW_W-1:0];
      wire [QUOT_W+COEF_W-Q_LOW_W-1:0] qq_high = quot_reg * q2[COEF_W-1:Q_LOW_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [REM_W-1:0] qq = qq_low_reg + qq_high_reg;
      wire [REM_W-1:0] q_one = {2'b00, q4};
      wire [REM_W-1:0] q_two = {1'b0, q4, 1'b0};

      // Estimate the quotient from the high sum bits
      always @(posedge clk) begin
        sum_reg <= in_sum[lane*SUM_W+:SUM_W];
        prod_low_reg <= sum_high * m1[CONST_LOW_W-1:0];
        prod_high_reg <= sum_high * m1[CONST_W-1:CONST_LOW_W];
        sum_low2_reg <= sum_reg[REM_W-1:0];
        quot_reg <= prod[PROD_W-1:CONST_W];
        sum_low3_reg <= sum_low2_reg;
      end

      // Subtract the quotient times q in the low bits only
      always @(posedge clk) begin
        qq_low_reg <= qq_low[REM_W-1:0];
        qq_high_reg <= {qq_high[REM_W-Q_LOW_W-1:0], {Q_LOW_W{1'b0}}};
        sum_low4_reg <= sum_low3_reg;
        rem_reg <= sum_low4_reg - qq;
      end

      // Correct a remainder below 3q
      always @(posedge clk) begin
        if (rem_reg >= q_two) begin
          out_reg <= rem_reg[COEF_W-1:0] - q_two[COEF_W-1:0];
        end else if (rem_reg >= q_one) begin
          out_reg <= rem_reg[COEF_W-1:0] - q_one[COEF_W-1:0];
        end else begin
          out_reg <= rem_reg[COEF_W-1:0];
        end
      end

      assign out_r[lane*COEF_W+:COEF_W] = out_reg;
    end
  endgenerate

  assign out_valid = valid_reg[STAGES-1];
  assign out_side  = side_reg[STAGES-1];

endmodule
