// fakeram7_256x256 simulation model
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  reg [255:0] mem_reg[0:255];
  reg [255:0] rd_out_reg;

  // Read or write one word, and hold the output on a write or an idle cycle
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
