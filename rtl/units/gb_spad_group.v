// Scratchpad slot to group
`include "gb_defs.vh"

module gb_spad_group (
    input  wire [`GB_SLOT_W-1:0] slot,
    output reg  [           3:0] group
);

  localparam integer Digits = `GB_SLOT_W / 2;

  // Add two residues mod 3
  function automatic [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  reg     [2*Digits-1:0] residue;
  reg     [         7:0] level1;
  reg     [         3:0] level2;
  reg     [         1:0] mod3;
  integer                i;

  always @* begin
    // Reduce each base-4 digit, since 4 is 1 mod 3
    for (i = 0; i < Digits; i = i + 1) begin
      residue[2*i+:2] = (slot[2*i+:2] == 2'd3) ? 2'd0 : slot[2*i+:2];
    end

    // Sum the residues in a tree
    for (i = 0; i < 4; i = i + 1) begin
      level1[2*i+:2] = mod3_add(residue[4*i+:2], residue[4*i+2+:2]);
    end
    for (i = 0; i < 2; i = i + 1) begin
      level2[2*i+:2] = mod3_add(level1[4*i+:2], level1[4*i+2+:2]);
    end
    mod3 = mod3_add(level2[1:0], level2[3:2]);

    // Combine the residues mod 3 and mod 4
    case ({
      mod3, slot[1:0]
    })
      4'b00_00: group = 4'd0;
      4'b01_01: group = 4'd1;
      4'b10_10: group = 4'd2;
      4'b00_11: group = 4'd3;
      4'b01_00: group = 4'd4;
      4'b10_01: group = 4'd5;
      4'b00_10: group = 4'd6;
      4'b01_11: group = 4'd7;
      4'b10_00: group = 4'd8;
      4'b00_01: group = 4'd9;
      4'b01_10: group = 4'd10;
      4'b10_11: group = 4'd11;
      default:  group = 4'd0;
    endcase
  end

endmodule
