// Scratchpad slot to group
`include "gb_defs.vh"

module gb_spad_group (
    input  wire [     `GB_SLOT_W-1:0] slot,
    output reg  [                3:0] group,
    output reg  [`GB_SPAD_GROUPS-1:0] select
);

  localparam integer Digits = `GB_SLOT_W / 2;
  localparam integer Groups = `GB_SPAD_GROUPS;

  // Add two one-hot residues mod 3
  function automatic [2:0] mod3_add;
    input [2:0] a;
    input [2:0] b;
    begin
      mod3_add[0] = (a[0] && b[0]) || (a[1] && b[2]) || (a[2] && b[1]);
      mod3_add[1] = (a[0] && b[1]) || (a[1] && b[0]) || (a[2] && b[2]);
      mod3_add[2] = (a[0] && b[2]) || (a[2] && b[0]) || (a[1] && b[1]);
    end
  endfunction

  reg     [3*Digits-1:0] residue;
  reg     [        11:0] level1;
  reg     [         5:0] level2;
  reg     [         2:0] mod3_select;
  reg     [         1:0] mod3;
  reg     [         3:0] mod4_select;
  integer                i;

  // Keep the residues mod 3 one-hot, so each tree level is one AND-OR gate
  always @* begin
    // Reduce each base-4 digit, since 4 is 1 mod 3
    for (i = 0; i < Digits; i = i + 1) begin
      residue[3*i+0] = (slot[2*i+:2] == 2'd0) || (slot[2*i+:2] == 2'd3);
      residue[3*i+1] = (slot[2*i+:2] == 2'd1);
      residue[3*i+2] = (slot[2*i+:2] == 2'd2);
    end

    // Sum the residues in a tree
    for (i = 0; i < 4; i = i + 1) begin
      level1[3*i+:3] = mod3_add(residue[6*i+:3], residue[6*i+3+:3]);
    end
    for (i = 0; i < 2; i = i + 1) begin
      level2[3*i+:3] = mod3_add(level1[6*i+:3], level1[6*i+3+:3]);
    end
    mod3_select = mod3_add(level2[2:0], level2[5:3]);
    mod3 = {mod3_select[2], mod3_select[1]};

    // Code the group as its residues mod 3 and mod 4
    group = {mod3, slot[1:0]};

    // Select the group that has both residues
    for (i = 0; i < 4; i = i + 1) begin
      mod4_select[i] = (slot[1:0] == i[1:0]);
    end
    for (i = 0; i < Groups; i = i + 1) begin
      select[i] = mod3_select[i%3] && mod4_select[i%4];
    end
  end

endmodule
