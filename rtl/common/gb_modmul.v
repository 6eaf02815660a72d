// Barrett modular multiplier
`include "gb_defs.vh"

module gb_modmul (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  en,
    input  wire                  in_valid,
    input  wire [`GB_COEF_W-1:0] in_a,
    input  wire [`GB_COEF_W-1:0] in_b,
    input  wire [`GB_COEF_W-1:0] in_q,
    input  wire [  `GB_MU_W-1:0] in_mu,
    output wire                  out_valid,
    output wire [`GB_COEF_W-1:0] out_r
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer ProdW = `GB_PROD_W;
  localparam integer Lat = `GB_MODMUL_LAT;

  // Operand halves of a x b
  localparam integer HalfW = 18;
  localparam integer HalfProdW = 2 * HalfW;

  // Estimate floor(floor(x / 2^35) * mu / 2^37)
  localparam integer HighShift = CoefW - 1;
  localparam integer HighW = ProdW - HighShift;
  localparam integer EstLowW = 19;
  localparam integer EstHighW = HighW - EstLowW;
  localparam integer EstShift = CoefW + 1;
  localparam integer EstProdW = HighW + MuW;

  // Remainder below 3q, kept modulo 2^38
  localparam integer RemW = CoefW + 2;
  localparam integer QLowW = 18;
  localparam integer QHighW = CoefW - QLowW;
  localparam integer QuotW = HighW;
  localparam integer QuotLowW = 19;
  localparam integer QuotHighW = QuotW - QuotLowW;
  localparam integer CrossAW = RemW - QLowW;
  localparam integer CrossBW = RemW - QuotLowW;

  // Valid pipe
  reg  [              Lat-1:0] valid_reg;

  // Stage 1: partial products of a x b
  reg  [        HalfProdW-1:0] ab_ll_reg;
  reg  [        HalfProdW-1:0] ab_lh_reg;
  reg  [        HalfProdW-1:0] ab_hl_reg;
  reg  [        HalfProdW-1:0] ab_hh_reg;
  reg  [            CoefW-1:0] q1_reg;
  reg  [              MuW-1:0] mu1_reg;

  // Stage 2: full product
  reg  [            ProdW-1:0] x2_reg;
  reg  [            CoefW-1:0] q2_reg;
  reg  [              MuW-1:0] mu2_reg;

  // Stage 3: partial products of the quotient estimate
  reg  [  EstLowW+EstLowW-1:0] est_ll_reg;
  reg  [ EstLowW+EstHighW-1:0] est_lh_reg;
  reg  [ EstHighW+EstLowW-1:0] est_hl_reg;
  reg  [EstHighW+EstHighW-1:0] est_hh_reg;
  reg  [             RemW-1:0] x3_reg;
  reg  [            CoefW-1:0] q3_reg;

  // Stage 4: quotient estimate
  reg  [            QuotW-1:0] quot4_reg;
  reg  [             RemW-1:0] x4_reg;
  reg  [            CoefW-1:0] q4_reg;

  // Stage 5: low partial products of quotient x q
  reg  [   QuotLowW+QLowW-1:0] qq_ll_reg;
  reg  [          CrossAW-1:0] qq_lh_reg;
  reg  [          CrossBW-1:0] qq_hl_reg;
  reg                          qq_hh_reg;
  reg  [             RemW-1:0] x5_reg;
  reg  [            CoefW-1:0] q5_reg;

  // Stage 6: remainder below 3q
  reg  [             RemW-1:0] rem6_reg;
  reg  [            CoefW-1:0] q6_reg;

  // Stage 7: remainder below 2q
  reg  [             RemW-1:0] rem7_reg;
  reg  [            CoefW-1:0] q7_reg;

  // Stage 8: result
  reg  [            CoefW-1:0] rem8_reg;

  wire [            HalfW-1:0] a_low = in_a[HalfW-1:0];
  wire [            HalfW-1:0] a_high = in_a[CoefW-1:HalfW];
  wire [            HalfW-1:0] b_low = in_b[HalfW-1:0];
  wire [            HalfW-1:0] b_high = in_b[CoefW-1:HalfW];

  wire [            ProdW-1:0] ab_sum;
  wire [            HighW-1:0] x_high;
  wire [          EstLowW-1:0] xh_low;
  wire [         EstHighW-1:0] xh_high;
  wire [          EstLowW-1:0] mu_low;
  wire [         EstHighW-1:0] mu_high;
  // The low half of the estimate sum is truncated away by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         EstProdW-1:0] est_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         QuotLowW-1:0] quot_low;
  wire [        QuotHighW-1:0] quot_high;
  wire [            QLowW-1:0] q_low;
  wire [           QHighW-1:0] q_high;
  wire [             RemW-1:0] qq_sum;
  wire [             RemW-1:0] rem_less_2q;
  wire [             RemW-1:0] rem_less_q;

  // Shift the valid bit on enabled cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Lat{1'b0}};
    end else if (en) begin
      valid_reg <= {valid_reg[Lat-2:0], in_valid};
    end
  end

  // Sum the partial products of a x b
  assign ab_sum = {ab_hh_reg, ab_ll_reg}
                + {{HalfW{1'b0}}, ab_lh_reg, {HalfW{1'b0}}}
                + {{HalfW{1'b0}}, ab_hl_reg, {HalfW{1'b0}}};

  // Split the high part of x and mu for the estimate
  assign x_high = x2_reg[ProdW-1:HighShift];
  assign xh_low = x_high[EstLowW-1:0];
  assign xh_high = x_high[HighW-1:EstLowW];
  assign mu_low = mu2_reg[EstLowW-1:0];
  assign mu_high = mu2_reg[MuW-1:EstLowW];

  // Sum the estimate partial products
  assign est_sum = {{(EstProdW - 2 * EstLowW) {1'b0}}, est_ll_reg}
                 + {{(EstProdW - 2 * EstLowW - EstHighW) {1'b0}}, est_lh_reg, {EstLowW{1'b0}}}
                 + {{(EstProdW - 2 * EstLowW - EstHighW) {1'b0}}, est_hl_reg, {EstLowW{1'b0}}}
                 + {est_hh_reg, {(2 * EstLowW) {1'b0}}};

  // Split quotient and modulus for the low product
  assign quot_low = quot4_reg[QuotLowW-1:0];
  assign quot_high = quot4_reg[QuotW-1:QuotLowW];
  assign q_low = q4_reg[QLowW-1:0];
  assign q_high = q4_reg[CoefW-1:QLowW];

  // Sum quotient x q modulo 2^38
  assign qq_sum = {{(RemW - QuotLowW - QLowW) {1'b0}}, qq_ll_reg}
                + {qq_lh_reg, {QLowW{1'b0}}}
                + {qq_hl_reg, {QuotLowW{1'b0}}}
                + {qq_hh_reg, {(RemW - 1) {1'b0}}};

  // Subtract 2q, then q, when the remainder allows
  assign rem_less_2q = rem6_reg - {1'b0, q6_reg, 1'b0};
  assign rem_less_q = rem7_reg - {2'b0, q7_reg};

  // Advance the datapath on enabled cycles
  always @(posedge clk) begin
    if (en) begin
      ab_ll_reg <= {{HalfW{1'b0}}, a_low} * {{HalfW{1'b0}}, b_low};
      ab_lh_reg <= {{HalfW{1'b0}}, a_low} * {{HalfW{1'b0}}, b_high};
      ab_hl_reg <= {{HalfW{1'b0}}, a_high} * {{HalfW{1'b0}}, b_low};
      ab_hh_reg <= {{HalfW{1'b0}}, a_high} * {{HalfW{1'b0}}, b_high};
      q1_reg <= in_q;
      mu1_reg <= in_mu;

      x2_reg <= ab_sum;
      q2_reg <= q1_reg;
      mu2_reg <= mu1_reg;

      est_ll_reg <= {{EstLowW{1'b0}}, xh_low} * {{EstLowW{1'b0}}, mu_low};
      est_lh_reg <= {{EstHighW{1'b0}}, xh_low} * {{EstLowW{1'b0}}, mu_high};
      est_hl_reg <= {{EstLowW{1'b0}}, xh_high} * {{EstHighW{1'b0}}, mu_low};
      est_hh_reg <= {{EstHighW{1'b0}}, xh_high} * {{EstHighW{1'b0}}, mu_high};
      x3_reg <= x2_reg[RemW-1:0];
      q3_reg <= q2_reg;

      quot4_reg <= est_sum[EstProdW-1:EstShift];
      x4_reg <= x3_reg;
      q4_reg <= q3_reg;

      qq_ll_reg <= {{(QLowW) {1'b0}}, quot_low} * {{(QuotLowW) {1'b0}}, q_low};
      qq_lh_reg <= {{(CrossAW - QuotLowW) {1'b0}}, quot_low} * {{(CrossAW - QHighW) {1'b0}}, q_high};
      qq_hl_reg <= {{(CrossBW - QuotHighW) {1'b0}}, quot_high} * {{(CrossBW - QLowW) {1'b0}}, q_low};
      qq_hh_reg <= quot_high[0] & q_high[0];
      x5_reg <= x4_reg;
      q5_reg <= q4_reg;

      rem6_reg <= x5_reg - qq_sum;
      q6_reg <= q5_reg;

      rem7_reg <= rem_less_2q[RemW-1] ? rem6_reg : rem_less_2q;
      q7_reg <= q6_reg;

      rem8_reg <= rem_less_q[RemW-1] ? rem7_reg[CoefW-1:0] : rem_less_q[CoefW-1:0];
    end
  end

  assign out_valid = valid_reg[Lat-1];
  assign out_r = rem8_reg;

endmodule
