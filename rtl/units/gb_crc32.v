// CRC-32 over a block of bytes, one step
module gb_crc32 #(
    parameter integer BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [BYTES*8-1:0] data,
    output reg  [       31:0] crc_out
);

  localparam [31:0] Poly = 32'hEDB8_8320;

  // Shift bytes in from byte 0, least significant bit first
  integer bi;
  reg feedback;
  always @(*) begin
    crc_out = crc_in;
    for (bi = 0; bi < BYTES * 8; bi = bi + 1) begin
      feedback = crc_out[0] ^ data[bi];
      crc_out  = {1'b0, crc_out[31:1]} ^ (feedback ? Poly : 32'd0);
    end
  end

endmodule
