// Automorphism lane network
`include "gb_defs.vh"

module gb_auto_lanes #(
    // Narrow the coefficients only to lay the network out at a reduced size. Every lane and
    // every stage stays, because the network moves whole coefficients.
    parameter integer COEF_W = `GB_COEF_W,
    parameter integer META_W = 17
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    output wire                             in_ready,
    input  wire [`GB_LINE_COEFS*COEF_W-1:0] in_data,
    input  wire [                      7:0] in_shift,
    input  wire [                      6:0] in_factor,
    input  wire [               META_W-1:0] in_meta,
    output wire                             out_valid,
    input  wire                             out_ready,
    output wire [`GB_LINE_COEFS*COEF_W-1:0] out_data,
    output wire [               META_W-1:0] out_meta
);

  localparam integer LANES = `GB_LINE_COEFS;
  localparam integer LANE_BITS = 8;
  localparam integer LINE_W = LANES * COEF_W;
  localparam integer PRODUCTS = LANES / 2;

  // Swap controls of butterfly stage i (1 to 7) sit at 2^i - 2 + pair low bits
  localparam integer SWAP_W = LANES - 2;

  function integer reverse_lane;
    input integer lane;
    integer bit_index;
    begin
      reverse_lane = 0;
      for (bit_index = 0; bit_index < LANE_BITS; bit_index = bit_index + 1) begin
        reverse_lane = reverse_lane | (((lane >> bit_index) & 1) << (LANE_BITS - 1 - bit_index));
      end
    end
  endfunction

  reg               s1_valid_reg;
  reg  [LINE_W-1:0] s1_data_reg;
  reg  [SWAP_W-1:0] s1_swap_reg;
  reg  [META_W-1:0] s1_meta_reg;
  reg               s2_valid_reg;
  reg  [LINE_W-1:0] s2_data_reg;
  reg  [META_W-1:0] s2_meta_reg;

  wire [LINE_W-1:0] rotate_level                         [  0:LANE_BITS];
  wire [LINE_W-1:0] swap_level                           [0:LANE_BITS-1];
  wire [       7:0] product                              [ 0:PRODUCTS-1];
  wire [SWAP_W-1:0] swap_next;
  wire [       7:0] factor = {in_factor, 1'b1};
  wire [LINE_W-1:0] swap_out;

  // Stall from the write port back to the line buffer
  wire              s2_open = !s2_valid_reg || out_ready;
  wire              s1_open = !s1_valid_reg || s2_open;
  wire              s1_load = in_valid && s1_open;
  wire              s2_load = s1_valid_reg && s2_open;

  genvar level;
  genvar lane;

  // Advance the two stages
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      if (s1_open) begin
        s1_valid_reg <= in_valid;
      end
      if (s2_open) begin
        s2_valid_reg <= s1_valid_reg;
      end
    end
  end

  // Rotate the bit-reversed lanes down by the line's shift
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_reverse_in
      localparam integer SOURCE = reverse_lane(lane);
      assign rotate_level[0][lane*COEF_W+:COEF_W] = in_data[SOURCE*COEF_W+:COEF_W];
    end

    for (level = 0; level < LANE_BITS; level = level + 1) begin : g_rotate
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer FROM = (lane + (1 << level)) % LANES;
        assign rotate_level[level+1][lane*COEF_W+:COEF_W] = in_shift[level]
            ? rotate_level[level][FROM*COEF_W+:COEF_W]
            : rotate_level[level][lane*COEF_W+:COEF_W];
      end
    end
  endgenerate

  // Form k*z mod 256 for every pair index z by doubling
  assign product[0] = 8'd0;

  generate
    for (level = 0; level < LANE_BITS - 1; level = level + 1) begin : g_double
      for (lane = 0; lane < (1 << level); lane = lane + 1) begin : g_entry
        assign product[(1<<level)+lane] = product[lane] + (factor << level);
      end
    end

    for (level = 1; level < LANE_BITS; level = level + 1) begin : g_control
      for (lane = 0; lane < (1 << level); lane = lane + 1) begin : g_pair
        assign swap_next[(1<<level)-2+lane] = product[lane][level];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s1_load) begin
      s1_data_reg <= rotate_level[LANE_BITS];
      s1_swap_reg <= swap_next;
      s1_meta_reg <= in_meta;
    end
  end

  // Multiply lane indices by k, least significant bit first
  assign swap_level[0] = s1_data_reg;

  generate
    for (level = 1; level < LANE_BITS; level = level + 1) begin : g_butterfly
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (((lane >> level) & 1) == 0) begin : g_pair
          localparam integer HIGH = lane + (1 << level);
          localparam integer SWAP = (1 << level) - 2 + (lane % (1 << level));
          assign swap_level[level][lane*COEF_W+:COEF_W] = s1_swap_reg[SWAP]
              ? swap_level[level-1][HIGH*COEF_W+:COEF_W]
              : swap_level[level-1][lane*COEF_W+:COEF_W];
          assign swap_level[level][HIGH*COEF_W+:COEF_W] = s1_swap_reg[SWAP]
              ? swap_level[level-1][lane*COEF_W+:COEF_W]
              : swap_level[level-1][HIGH*COEF_W+:COEF_W];
        end
      end
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_reverse_out
      localparam integer SOURCE = reverse_lane(lane);
      assign swap_out[lane*COEF_W+:COEF_W] = swap_level[LANE_BITS-1][SOURCE*COEF_W+:COEF_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (s2_load) begin
      s2_data_reg <= swap_out;
      s2_meta_reg <= s1_meta_reg;
    end
  end

  assign in_ready  = s1_open;
  assign out_valid = s2_valid_reg;
  assign out_data  = s2_data_reg;
  assign out_meta  = s2_meta_reg;

endmodule
