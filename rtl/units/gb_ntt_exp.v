// NTT twiddle exponent
`include "gb_defs.vh"

module gb_ntt_exp (
    input  wire                  phase_b,
    input  wire [           3:0] stage,
    input  wire [           3:0] win,
    input  wire [           3:0] index,
    input  wire [`GB_LOGN_W-1:0] logn,
    output reg  [           3:0] line,
    output wire [          15:0] exp
);

  localparam integer LognW = `GB_LOGN_W;
  localparam [LognW-1:0] LognBlock = 5'd12;

  wire [      3:0] mask;
  wire [      3:0] line_rev;
  wire [      3:0] index_rev;
  wire [      3:0] row_rev;
  wire [LognW-1:0] row_drop;
  wire [LognW-1:0] column_mul;
  wire [      3:0] shift;
  wire [      8:0] inner;

  // The top bits of these differences are zero for every legal ring degree and stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LognW-1:0] top;
  wire [     31:0] wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Visit (l, l + 2^(3-k)) for both halves in pair stages, one whole line otherwise
  always @(*) begin
    line = win;
    if (stage < 4'd4) begin
      case (stage[1:0])
        2'd0: line = {1'b0, win[3:1]};
        2'd1: line = {win[3], 1'b0, win[2:1]};
        2'd2: line = {win[3:2], 1'b0, win[1]};
        default: line = {win[3:1], 1'b0};
      endcase
    end
  end

  // Keep the top min(k, 4) line bits, which select the butterfly group
  assign mask = (stage >= 4'd4) ? 4'hF : ~(4'hF >> stage);
  assign line_rev = {line[0] & mask[0], line[1] & mask[1], line[2] & mask[2], line[3] & mask[3]};
  assign index_rev = {index[0], index[1], index[2], index[3]};

  // Reverse the row index over its n - 12 bits
  assign row_drop = 5'd16 - logn;
  assign row_rev = index_rev >> row_drop;
  assign column_mul = logn - LognBlock;
  assign top = logn - 5'd1;

  // Form 2^shift * (1 + 2 * inner), phase B with the row term and phase A without
  assign inner = phase_b ? (({5'd0, line_rev} << column_mul) + {5'd0, row_rev}) : {5'd0, line_rev};
  assign shift = phase_b ? (4'd11 - stage) : (top[3:0] - stage);
  assign wide = {22'd0, inner, 1'b1} << shift;
  assign exp = wide[15:0];

endmodule
