// Keccak-f[1600] round
module gb_keccak_round (
    input  wire [1599:0] state_in,
    input  wire [  63:0] round_constant,
    output reg  [1599:0] state_out
);

  // Rotation offsets of lane x + 5y, one row of five lanes per y
  localparam [29:0] RhoRow0 = {6'd27, 6'd28, 6'd62, 6'd1, 6'd0};
  localparam [29:0] RhoRow1 = {6'd20, 6'd55, 6'd6, 6'd44, 6'd36};
  localparam [29:0] RhoRow2 = {6'd39, 6'd25, 6'd43, 6'd10, 6'd3};
  localparam [29:0] RhoRow3 = {6'd8, 6'd21, 6'd15, 6'd45, 6'd41};
  localparam [29:0] RhoRow4 = {6'd14, 6'd56, 6'd61, 6'd2, 6'd18};
  localparam [149:0] RhoOffsets = {RhoRow4, RhoRow3, RhoRow2, RhoRow1, RhoRow0};

  reg     [ 319:0] parity;
  reg     [ 319:0] mix;
  reg     [1599:0] theta;
  reg     [1599:0] permuted;
  reg     [  63:0] lane;
  reg     [   5:0] offset;
  integer          x;
  integer          y;

  always @* begin
    // Theta
    for (x = 0; x < 5; x = x + 1) begin
      parity[64*x+:64] = state_in[64*x+:64] ^ state_in[64*(x+5)+:64] ^ state_in[64*(x+10)+:64]
          ^ state_in[64*(x+15)+:64] ^ state_in[64*(x+20)+:64];
    end
    for (x = 0; x < 5; x = x + 1) begin
      lane = parity[64*((x+1)%5)+:64];
      mix[64*x+:64] = parity[64*((x+4)%5)+:64] ^ {lane[62:0], lane[63]};
    end
    for (y = 0; y < 5; y = y + 1) begin
      for (x = 0; x < 5; x = x + 1) begin
        theta[64*(x+5*y)+:64] = state_in[64*(x+5*y)+:64] ^ mix[64*x+:64];
      end
    end

    // Rho and pi, lane (x, y) to (y, 2x + 3y)
    for (y = 0; y < 5; y = y + 1) begin
      for (x = 0; x < 5; x = x + 1) begin
        lane = theta[64*(x+5*y)+:64];
        offset = RhoOffsets[6*(x+5*y)+:6];
        permuted[64*(y+5*((2*x+3*y)%5))+:64] = (lane << offset) | (lane >> (7'd64 - {1'b0, offset}));
      end
    end

    // Chi and iota
    for (y = 0; y < 5; y = y + 1) begin
      for (x = 0; x < 5; x = x + 1) begin
        state_out[64*(x+5*y)+:64] = permuted[64*(x+5*y)+:64]
            ^ (~permuted[64*((x+1)%5+5*y)+:64] & permuted[64*((x+2)%5+5*y)+:64]);
      end
    end
    state_out[63:0] = state_out[63:0] ^ round_constant;
  end

endmodule
