// Scratchpad line slice
`include "gb_defs.vh"

module gb_spad_slice #(
    parameter integer SLICE_W = `GB_SPAD_GROUP_BANKS * `GB_COEF_W
) (
    input  wire                                clk,
    input  wire [         `GB_SPAD_GROUPS-1:0] write_en,
    input  wire [       `GB_SPAD_GROUPS*4-1:0] grant_index,
    input  wire [`GB_SPAD_NUM_REQ*SLICE_W-1:0] req_wdata,
    output reg  [ `GB_SPAD_GROUPS*SLICE_W-1:0] access_wdata,
    input  wire [        `GB_SPAD_NUM_REQ-1:0] rsp_hit,
    input  wire [      `GB_SPAD_NUM_REQ*4-1:0] rsp_group,
    input  wire [ `GB_SPAD_GROUPS*SLICE_W-1:0] return_data,
    output reg  [`GB_SPAD_NUM_REQ*SLICE_W-1:0] rsp_data
);

  localparam integer NumReq = `GB_SPAD_NUM_REQ;
  localparam integer Groups = `GB_SPAD_GROUPS;

  // Steer each granted write to its group
  genvar gi;
  generate
    for (gi = 0; gi < Groups; gi = gi + 1) begin : g_steer
      wire [3:0] index = grant_index[gi*4+:4];

      always @(posedge clk) begin
        if (write_en[gi]) begin
          access_wdata[gi*SLICE_W+:SLICE_W] <= req_wdata[index*SLICE_W+:SLICE_W];
        end
      end
    end
  endgenerate

  // Return each read from the group that holds it
  genvar ri;
  generate
    for (ri = 0; ri < NumReq; ri = ri + 1) begin : g_return
      wire [3:0] index = rsp_group[ri*4+:4];

      always @(posedge clk) begin
        if (rsp_hit[ri]) begin
          rsp_data[ri*SLICE_W+:SLICE_W] <= return_data[index*SLICE_W+:SLICE_W];
        end
      end
    end
  endgenerate

endmodule
