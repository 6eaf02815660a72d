// Scratchpad bank group
`include "gb_defs.vh"

module gb_spad_bank_group #(
    parameter integer ROWS = `GB_SPAD_ROWS_FULL,
    parameter integer ROW_W = 13,
    parameter integer BANK_COEFS = `GB_BANK_COEFS
) (
    input  wire                                                  clk,
    input  wire                                                  en,
    input  wire                                                  write,
    input  wire [                                     ROW_W-1:0] row,
    input  wire [`GB_SPAD_GROUP_BANKS*BANK_COEFS*`GB_COEF_W-1:0] wdata,
    input  wire                                                  capture,
    output reg  [`GB_SPAD_GROUP_BANKS*BANK_COEFS*`GB_COEF_W-1:0] rdata
);

  localparam integer Banks = `GB_SPAD_GROUP_BANKS;
  localparam integer BankW = BANK_COEFS * `GB_COEF_W;

  wire [Banks*BankW-1:0] bank_rdata;

  // Banks of one group share the row
  genvar b;
  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank
      gb_ram_sp #(
          .WIDTH (BankW),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (write),
          .addr (row),
          .wdata(wdata[b*BankW+:BankW]),
          .rdata(bank_rdata[b*BankW+:BankW])
      );
    end
  endgenerate

  // Register the RAM output
  always @(posedge clk) begin
    if (capture) begin
      rdata <= bank_rdata;
    end
  end

endmodule
