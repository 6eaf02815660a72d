// Scratchpad slot decoder proof harness
`include "gb_defs.vh"

module gb_spad_decode_fv (
    input logic [`GB_SLOT_W-1:0] slot
);

  localparam integer RowW = 13;

  logic [                3:0] group;
  logic [`GB_SPAD_GROUPS-1:0] select;
  logic [           RowW-1:0] row;

  gb_spad_group u_group (
      .slot  (slot),
      .group (group),
      .select(select)
  );

  gb_spad_row #(
      .ROW_W(RowW)
  ) u_row (
      .slot(slot),
      .row (row)
  );

  // Every 16-bit slot decodes to s mod 12 and s div 12
  always_comb begin
    assert (32'(group) == (32'(slot) % 3) * 4 + 32'(slot) % 4);
    assert (32'(select) == 32'd1 << (32'(slot) % `GB_SPAD_GROUPS));
    assert (32'(row) == 32'(slot) / `GB_SPAD_GROUPS);
  end

endmodule
