// NTT butterfly lane
`include "gb_defs.vh"

module gb_ntt_bfly (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire                  in_inverse,
    input  wire [`GB_COEF_W-1:0] in_u,
    input  wire [`GB_COEF_W-1:0] in_v,
    input  wire [`GB_COEF_W-1:0] in_w,
    input  wire [`GB_COEF_W-1:0] in_q,
    input  wire [  `GB_MU_W-1:0] in_mu,
    output wire                  out_valid,
    output wire [`GB_COEF_W-1:0] out_u,
    output wire [`GB_COEF_W-1:0] out_v
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer MulLat = `GB_MODMUL_LAT;

  // Register stages around the multiplier: input, add, halve, combine, output
  localparam integer Lat = MulLat + 5;

  reg     [   Lat-1:0] valid_reg;

  // Input stage
  reg     [ CoefW-1:0] u0_reg;
  reg     [ CoefW-1:0] v0_reg;
  reg     [ CoefW-1:0] w0_reg;
  reg     [ CoefW-1:0] q0_reg;
  reg     [   MuW-1:0] mu0_reg;
  reg                  inverse0_reg;

  // Sum and difference stage
  reg     [ CoefW-1:0] sum1_reg;
  reg     [ CoefW-1:0] diff1_reg;
  reg     [ CoefW-1:0] w1_reg;
  reg     [ CoefW-1:0] q1_reg;
  reg     [   MuW-1:0] mu1_reg;
  reg                  inverse1_reg;

  // Halving stage, multiplier operands
  reg     [ CoefW-1:0] even2_reg;
  reg     [ CoefW-1:0] odd2_reg;
  reg     [ CoefW-1:0] w2_reg;
  reg     [ CoefW-1:0] q2_reg;
  reg     [   MuW-1:0] mu2_reg;
  reg                  inverse2_reg;

  // Delay of the unmultiplied operand across the multiplier
  reg     [ CoefW-1:0] even_pipe_reg    [0:MulLat-1];
  reg     [ CoefW-1:0] q_pipe_reg       [0:MulLat-1];
  reg     [MulLat-1:0] inverse_pipe_reg;

  // Combine and output stages
  reg     [ CoefW-1:0] top3_reg;
  reg     [ CoefW-1:0] bottom3_reg;
  reg     [ CoefW-1:0] top4_reg;
  reg     [ CoefW-1:0] bottom4_reg;

  wire    [   CoefW:0] add_uv;
  wire    [   CoefW:0] add_uv_less_q;
  wire    [   CoefW:0] sub_uv;
  wire    [ CoefW-1:0] q_half_up;
  wire    [ CoefW-1:0] product;
  // The multiplier's valid repeats the local valid pipe, so it is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 product_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ CoefW-1:0] even_late;
  wire    [ CoefW-1:0] q_late;
  wire                 inverse_late;
  wire    [   CoefW:0] add_ep;
  wire    [   CoefW:0] add_ep_less_q;
  wire    [   CoefW:0] sub_ep;

  integer              i;

  // Shift the valid bit
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Lat{1'b0}};
    end else begin
      valid_reg <= {valid_reg[Lat-2:0], in_valid};
    end
  end

  // Form u + v and u - v modulo q
  assign add_uv = {1'b0, u0_reg} + {1'b0, v0_reg};
  assign add_uv_less_q = add_uv - {1'b0, q0_reg};
  assign sub_uv = {1'b0, u0_reg} - {1'b0, v0_reg};

  // Halve modulo q by adding (q + 1) / 2 to the shifted odd values
  assign q_half_up = {1'b0, q1_reg[CoefW-1:1]} + 1'b1;

  // Add or subtract the product modulo q
  assign even_late = even_pipe_reg[MulLat-1];
  assign q_late = q_pipe_reg[MulLat-1];
  assign inverse_late = inverse_pipe_reg[MulLat-1];
  assign add_ep = {1'b0, even_late} + {1'b0, product};
  assign add_ep_less_q = add_ep - {1'b0, q_late};
  assign sub_ep = {1'b0, even_late} - {1'b0, product};

  always @(posedge clk) begin
    u0_reg <= in_u;
    v0_reg <= in_v;
    w0_reg <= in_w;
    q0_reg <= in_q;
    mu0_reg <= in_mu;
    inverse0_reg <= in_inverse;

    // Gentleman-Sande takes the sum and difference before the multiply
    if (inverse0_reg) begin
      sum1_reg  <= add_uv_less_q[CoefW] ? add_uv[CoefW-1:0] : add_uv_less_q[CoefW-1:0];
      diff1_reg <= sub_uv[CoefW] ? sub_uv[CoefW-1:0] + q0_reg : sub_uv[CoefW-1:0];
    end else begin
      sum1_reg  <= u0_reg;
      diff1_reg <= v0_reg;
    end
    w1_reg <= w0_reg;
    q1_reg <= q0_reg;
    mu1_reg <= mu0_reg;
    inverse1_reg <= inverse0_reg;

    if (inverse1_reg) begin
      even2_reg <= sum1_reg[0] ? {1'b0, sum1_reg[CoefW-1:1]} + q_half_up
                               : {1'b0, sum1_reg[CoefW-1:1]};
      odd2_reg <= diff1_reg[0] ? {1'b0, diff1_reg[CoefW-1:1]} + q_half_up
                               : {1'b0, diff1_reg[CoefW-1:1]};
    end else begin
      even2_reg <= sum1_reg;
      odd2_reg  <= diff1_reg;
    end
    w2_reg <= w1_reg;
    q2_reg <= q1_reg;
    mu2_reg <= mu1_reg;
    inverse2_reg <= inverse1_reg;

    even_pipe_reg[0] <= even2_reg;
    q_pipe_reg[0] <= q2_reg;
    for (i = 1; i < MulLat; i = i + 1) begin
      even_pipe_reg[i] <= even_pipe_reg[i-1];
      q_pipe_reg[i] <= q_pipe_reg[i-1];
    end
    inverse_pipe_reg <= {inverse_pipe_reg[MulLat-2:0], inverse2_reg};

    // Cooley-Tukey adds and subtracts the product afterwards
    if (inverse_late) begin
      top3_reg <= even_late;
      bottom3_reg <= product;
    end else begin
      top3_reg <= add_ep_less_q[CoefW] ? add_ep[CoefW-1:0] : add_ep_less_q[CoefW-1:0];
      bottom3_reg <= sub_ep[CoefW] ? sub_ep[CoefW-1:0] + q_late : sub_ep[CoefW-1:0];
    end

    top4_reg <= top3_reg;
    bottom4_reg <= bottom3_reg;
  end

  // Multiply the odd operand by the twiddle
  gb_modmul u_modmul (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(valid_reg[2]),
      .in_a(odd2_reg),
      .in_b(w2_reg),
      .in_q(q2_reg),
      .in_mu(mu2_reg),
      .out_valid(product_valid),
      .out_r(product)
  );

  assign out_valid = valid_reg[Lat-1];
  assign out_u = top4_reg;
  assign out_v = bottom4_reg;

endmodule
