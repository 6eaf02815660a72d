// Scratchpad testbench top
`include "gb_defs.vh"

module tb_spad #(
    parameter integer ROWS = `GB_SPAD_ROWS_FULL
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [           `GB_SPAD_NUM_REQ-1:0] req_valid,
    output logic [           `GB_SPAD_NUM_REQ-1:0] req_ready,
    input  logic [           `GB_SPAD_NUM_REQ-1:0] req_write,
    input  logic [`GB_SPAD_NUM_REQ*`GB_SLOT_W-1:0] req_slot,
    input  logic [`GB_SPAD_NUM_REQ*`GB_LINE_W-1:0] req_wdata,
    output logic [           `GB_SPAD_NUM_REQ-1:0] rsp_valid,
    output logic [`GB_SPAD_NUM_REQ*`GB_LINE_W-1:0] rsp_data,
    input  logic [                 `GB_SLOT_W-1:0] map_slot,
    output logic [                            3:0] map_group,
    output logic [            `GB_SPAD_GROUPS-1:0] map_select,
    output logic [                 `GB_SLOT_W-1:0] map_row
);

  localparam integer RowW = $clog2(ROWS);

  logic [RowW-1:0] row;

  gb_spad #(
      .ROWS(ROWS)
  ) u_spad (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_write(req_write),
      .req_slot (req_slot),
      .req_wdata(req_wdata),
      .rsp_valid(rsp_valid),
      .rsp_data (rsp_data)
  );

  // Slot decoders, driven on their own for the exhaustive check
  gb_spad_group u_group (
      .slot  (map_slot),
      .group (map_group),
      .select(map_select)
  );

  gb_spad_row #(
      .ROW_W(RowW)
  ) u_row (
      .slot(map_slot),
      .row (row)
  );

  assign map_row = `GB_SLOT_W'(row);

endmodule
