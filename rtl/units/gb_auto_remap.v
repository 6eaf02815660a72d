// Automorphism line address remap
`include "gb_defs.vh"

module gb_auto_remap (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [           7:0] in_line,
    input  wire [`GB_LOGN_W-1:0] in_logn,
    input  wire [          16:0] in_galois,
    input  wire [`GB_SLOT_W-1:0] in_src_base,
    input  wire [`GB_SLOT_W-1:0] in_dst_base,
    input  wire                  in_last,
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`GB_SLOT_W-1:0] out_src_slot,
    output wire [`GB_SLOT_W-1:0] out_dst_slot,
    output wire [           7:0] out_shift,
    output wire [           6:0] out_factor,
    output wire                  out_last
);

  localparam integer SLOT_W = `GB_SLOT_W;
  localparam integer LOGN_W = `GB_LOGN_W;
  localparam integer GALOIS_W = 17;
  localparam integer LINE_BITS = 8;
  localparam [LOGN_W-1:0] LINE_LOGN = 5'd8;
  localparam [LOGN_W-1:0] MAX_LINE_LOGN = 5'd16;

  function [LINE_BITS-1:0] reverse_line;
    input [LINE_BITS-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < LINE_BITS; bit_index = bit_index + 1) begin
        reverse_line[LINE_BITS-1-bit_index] = value[bit_index];
      end
    end
  endfunction

  reg                  a_valid_reg;
  reg  [          8:0] a_odd_reg;
  reg  [ GALOIS_W-1:0] a_galois_reg;
  reg  [   LOGN_W-1:0] a_span_reg;
  reg  [   SLOT_W-1:0] a_src_reg;
  reg  [   SLOT_W-1:0] a_dst_reg;
  reg                  a_last_reg;
  reg                  b_valid_reg;
  // Bit 0 of the product is always set, since both factors are odd
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ GALOIS_W-1:0] b_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          6:0] b_factor_reg;
  reg  [   LOGN_W-1:0] b_span_reg;
  reg  [   SLOT_W-1:0] b_src_reg;
  reg  [   SLOT_W-1:0] b_dst_reg;
  reg                  b_last_reg;
  reg                  c_valid_reg;
  reg  [   SLOT_W-1:0] c_src_reg;
  reg  [   SLOT_W-1:0] c_dst_reg;
  reg  [          7:0] c_shift_reg;
  reg  [          6:0] c_factor_reg;
  reg                  c_last_reg;

  wire                 c_ready = !c_valid_reg || out_ready;
  wire                 b_ready = !b_valid_reg || c_ready;
  wire                 a_ready = !a_valid_reg || b_ready;
  wire                 a_take = in_valid && a_ready;
  wire                 b_take = a_valid_reg && b_ready;
  wire                 c_take = b_valid_reg && c_ready;

  // Form the odd exponent 2*bitrev_m(L)+1 of the destination line
  wire [   LOGN_W-1:0] in_span = in_logn - LINE_LOGN;
  wire [   LOGN_W-1:0] in_pad = MAX_LINE_LOGN - in_logn;
  wire [LINE_BITS-1:0] in_reversed = reverse_line(in_line) >> in_pad;

  // Extract the source line and lane shift from the product
  wire [   LOGN_W-1:0] b_pad = LINE_LOGN - b_span_reg;
  wire [LINE_BITS-1:0] b_mask = ~(8'hff << b_span_reg);
  wire [LINE_BITS-1:0] b_index = b_product_reg[LINE_BITS:1] & b_mask;
  wire [LINE_BITS-1:0] b_source = reverse_line(b_index) >> b_pad;
  reg  [          7:0] b_shift;

  // Take the eight product bits above the line index
  always @(*) begin
    case (b_span_reg)
      5'd4: b_shift = b_product_reg[12:5];
      5'd5: b_shift = b_product_reg[13:6];
      5'd6: b_shift = b_product_reg[14:7];
      5'd7: b_shift = b_product_reg[15:8];
      default: b_shift = b_product_reg[16:9];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      if (a_ready) begin
        a_valid_reg <= in_valid;
      end
      if (b_ready) begin
        b_valid_reg <= a_valid_reg;
      end
      if (c_ready) begin
        c_valid_reg <= b_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (a_take) begin
      a_odd_reg    <= {in_reversed, 1'b1};
      a_galois_reg <= in_galois;
      a_span_reg   <= in_span;
      a_src_reg    <= in_src_base;
      a_dst_reg    <= in_dst_base + {{(SLOT_W - LINE_BITS) {1'b0}}, in_line};
      a_last_reg   <= in_last;
    end
  end

  // Multiply the exponent by k modulo 2^17
  always @(posedge clk) begin
    if (b_take) begin
      b_product_reg <= a_galois_reg * {{(GALOIS_W - 9) {1'b0}}, a_odd_reg};
      b_factor_reg  <= a_galois_reg[7:1];
      b_span_reg    <= a_span_reg;
      b_src_reg     <= a_src_reg;
      b_dst_reg     <= a_dst_reg;
      b_last_reg    <= a_last_reg;
    end
  end

  always @(posedge clk) begin
    if (c_take) begin
      c_src_reg    <= b_src_reg + {{(SLOT_W - LINE_BITS) {1'b0}}, b_source};
      c_dst_reg    <= b_dst_reg;
      c_shift_reg  <= b_shift;
      c_factor_reg <= b_factor_reg;
      c_last_reg   <= b_last_reg;
    end
  end

  assign in_ready     = a_ready;
  assign out_valid    = c_valid_reg;
  assign out_src_slot = c_src_reg;
  assign out_dst_slot = c_dst_reg;
  assign out_shift    = c_shift_reg;
  assign out_factor   = c_factor_reg;
  assign out_last     = c_last_reg;

endmodule
