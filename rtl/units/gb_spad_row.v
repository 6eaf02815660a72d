// Scratchpad slot to row
`include "gb_defs.vh"

module gb_spad_row #(
    parameter integer ROW_W = 13
) (
    input  wire [`GB_SLOT_W-1:0] slot,
    output wire [     ROW_W-1:0] row
);

  // Multiply by ceil(2^19 / 12). The error term 4 stays below 2^(19-16), so
  // the quotient is exact for every 16-bit slot.
  localparam [15:0] Reciprocal = 16'd43691;
  localparam integer Shift = 19;

  // The low bits are the fraction and the high bits are zero for small ROWS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] product = slot * Reciprocal;
  /* verilator lint_on UNUSEDSIGNAL */

  assign row = product[Shift+:ROW_W];

endmodule
