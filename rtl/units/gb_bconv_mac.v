// Basis conversion MAC lanes
`include "gb_defs.vh"

module gb_bconv_mac #(
    parameter integer LANES = `GB_LINE_COEFS,
    parameter integer CTX_W = 106,
    parameter integer SUM_W = 76
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire [   `GB_LINE_W-1:0] in_data,
    input  wire [   `GB_COEF_W-1:0] in_const,
    input  wire                     in_first,
    input  wire                     in_final,
    input  wire [        CTX_W-1:0] in_ctx,
    output wire                     out_valid,
    output wire [              1:0] out_quarter,
    output wire [LANES/4*SUM_W-1:0] out_sum,
    output wire [        CTX_W-1:0] out_ctx
);

  localparam integer COEF_W = `GB_COEF_W;
  localparam integer HALF_W = COEF_W / 2;
  localparam integer PART_W = COEF_W + HALF_W;
  localparam integer ACC_W = `GB_ACC_W;
  localparam integer QUARTER_LANES = LANES / 4;
  localparam integer LINE_QUARTER_LANES = `GB_LINE_COEFS / 4;
  localparam integer GROUP_OUT_LANES = 2;
  localparam integer GROUPS = (QUARTER_LANES + GROUP_OUT_LANES - 1) / GROUP_OUT_LANES;

  // Control stages
  reg              s1_valid_reg;
  reg              s1_first_reg;
  reg              s1_final_reg;
  reg  [CTX_W-1:0] s1_ctx_reg;
  reg              s2_valid_reg;
  // The lanes keep their own copy, and the checker counts products with this one
  /* verilator lint_off UNUSEDSIGNAL */
  reg              s2_first_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg              s2_final_reg;
  reg  [CTX_W-1:0] s2_ctx_reg;

  // Hold line drain
  reg  [CTX_W-1:0] hold_ctx_reg;
  reg              hold_valid_reg;
  reg  [      1:0] drain_reg;

  wire             hold_load = s2_valid_reg && s2_final_reg;

  // Advance the control stages
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_first_reg <= in_first;
      s1_final_reg <= in_final;
      s1_ctx_reg   <= in_ctx;
    end
    if (s1_valid_reg) begin
      s2_first_reg <= s1_first_reg;
      s2_final_reg <= s1_final_reg;
      s2_ctx_reg   <= s1_ctx_reg;
    end
  end

  // Register the constant once per group of eight lanes, because one copy
  // cannot drive the multipliers of all 256 lanes within the cycle
  wire [GROUPS*COEF_W-1:0] group_const;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [COEF_W-1:0] const_reg;

      always @(posedge clk) begin
        if (in_valid) begin
          const_reg <= in_const;
        end
      end

      assign group_const[group*COEF_W+:COEF_W] = const_reg;
    end
  endgenerate

  // Lane j of every quarter shares one output mux
  genvar out_lane;
  genvar quarter;
  generate
    for (out_lane = 0; out_lane < QUARTER_LANES; out_lane = out_lane + 1) begin : g_out
      wire [SUM_W-1:0] quarter_sum[0:3];
      wire [COEF_W-1:0] lane_const = group_const[(out_lane/GROUP_OUT_LANES)*COEF_W+:COEF_W];

      for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
        localparam integer LANE = quarter * LINE_QUARTER_LANES + out_lane;

        reg [COEF_W-1:0] operand_reg;
        reg [PART_W-1:0] low_reg;
        reg [PART_W-1:0] high_reg;
        reg [ACC_W-1:0] acc_reg;
        reg [SUM_W-1:0] hold_reg;
        reg lane_valid_reg;
        reg lane_first_reg;
        reg lane_final_reg;

        wire [PART_W-1:0] part_low = operand_reg * lane_const[HALF_W-1:0];
        wire [PART_W-1:0] part_high = operand_reg * lane_const[COEF_W-1:HALF_W];
        wire [ACC_W-1:0] base = lane_first_reg ? {ACC_W{1'b0}} : acc_reg;
        wire [ ACC_W-1:0] sum = base
            + {{(ACC_W - PART_W) {1'b0}}, low_reg}
            + {{(ACC_W - PART_W - HALF_W) {1'b0}}, high_reg, {HALF_W{1'b0}}};

        // Register the coefficient and split its product
        always @(posedge clk) begin
          if (in_valid) begin
            operand_reg <= in_data[LANE*COEF_W+:COEF_W];
          end
          if (s1_valid_reg) begin
            low_reg  <= part_low;
            high_reg <= part_high;
          end
        end

        // Copy the stage-2 controls into every lane, because one register
        // cannot drive the accumulators of all 256 lanes within the cycle
        always @(posedge clk) begin
          if (!rst_n) begin
            lane_valid_reg <= 1'b0;
          end else begin
            lane_valid_reg <= s1_valid_reg;
          end
        end

        always @(posedge clk) begin
          if (s1_valid_reg) begin
            lane_first_reg <= s1_first_reg;
            lane_final_reg <= s1_final_reg;
          end
        end

        // Accumulate, or move the finished sum to the hold line
        always @(posedge clk) begin
          if (lane_valid_reg) begin
            if (lane_final_reg) begin
              hold_reg <= sum[SUM_W-1:0];
            end else begin
              acc_reg <= sum;
            end
          end
        end

        assign quarter_sum[quarter] = hold_reg;
      end

      assign out_sum[out_lane*SUM_W+:SUM_W] = quarter_sum[drain_reg];
    end
  endgenerate

  // Drain the hold line one quarter per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      drain_reg <= 2'd0;
    end else if (hold_load) begin
      hold_valid_reg <= 1'b1;
      drain_reg <= 2'd0;
    end else if (hold_valid_reg) begin
      drain_reg <= drain_reg + 2'd1;
      if (drain_reg == 2'd3) begin
        hold_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_load) begin
      hold_ctx_reg <= s2_ctx_reg;
    end
  end

  assign out_valid = hold_valid_reg;
  assign out_quarter = drain_reg;
  assign out_ctx = hold_ctx_reg;

endmodule
