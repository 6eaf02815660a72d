// Single-port RAM wrapper
module gb_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output reg  [WIDTH-1:0]  rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  // Read or write one word, read data one cycle later
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata <= mem_reg[addr];
      end
    end
  end

endmodule
