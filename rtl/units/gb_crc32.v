// CRC-32 over a block of bytes, one step
module gb_crc32 #(
    parameter integer BYTES = 64
) (
    input  wire [       31:0] crc_in,
    input  wire [BYTES*8-1:0] data,
    output wire [       31:0] crc_out
);

  localparam [31:0] Poly = 32'hEDB8_8320;
  localparam integer DataW = BYTES * 8;
  localparam integer TermW = DataW + 32;

  // Find which data and CRC bits feed each output bit. Shifting bytes in from
  // byte 0, least significant bit first, is run on bit masks at elaboration,
  // so every output bit becomes one balanced XOR tree instead of a chain.
  function automatic [32*TermW-1:0] crc_masks(input integer data_bits);
    reg [32*TermW-1:0] state;
    reg [TermW-1:0] feedback;
    integer bi;
    integer si;
    begin
      for (si = 0; si < 32; si = si + 1) begin
        state[si*TermW+:TermW] = {TermW{1'b0}};
        state[si*TermW+data_bits+si] = 1'b1;
      end
      for (bi = 0; bi < data_bits; bi = bi + 1) begin
        feedback = state[0+:TermW];
        feedback[bi] = ~feedback[bi];
        for (si = 0; si < 31; si = si + 1) begin
          state[si*TermW+:TermW] = state[(si+1)*TermW+:TermW] ^ (Poly[si] ? feedback : {TermW{1'b0}});
        end
        state[31*TermW+:TermW] = Poly[31] ? feedback : {TermW{1'b0}};
      end
      crc_masks = state;
    end
  endfunction

  localparam [32*TermW-1:0] Masks = crc_masks(DataW);

  wire [TermW-1:0] terms = {crc_in, data};

  // Reduce each output bit
  genvar oi;
  generate
    for (oi = 0; oi < 32; oi = oi + 1) begin : g_out
      assign crc_out[oi] = ^(terms & Masks[oi*TermW+:TermW]);
    end
  endgenerate

endmodule
