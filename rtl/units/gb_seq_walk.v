// Extended-digit walker
`include "gb_defs.vh"

module gb_seq_walk (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   step,
    input  wire                   with_own,
    input  wire [`GB_BASIS_W-1:0] limbs,
    input  wire [            3:0] specials,
    input  wire [`GB_BASIS_W-1:0] alpha,
    input  wire [            2:0] digits,
    input  wire [`GB_BASIS_W-1:0] alpha_last,
    output reg  [`GB_BASIS_W-1:0] pos,
    output wire [            2:0] digit,
    output wire                   own,
    output wire                   digit_end,
    output wire                   done
);

  localparam integer IW = `GB_BASIS_W + 1;

  reg  [            2:0] digit_reg;
  reg  [`GB_BASIS_W-1:0] base_reg;
  reg  [         IW-1:0] index_reg;
  reg                    done_reg;

  wire                   last_digit = (digit_reg == digits - 3'd1);
  wire [         IW-1:0] count = {1'b0, last_digit ? alpha_last : alpha};
  wire [         IW-1:0] limbs_w = {1'b0, limbs};
  wire [         IW-1:0] specials_w = {3'b000, specials};
  wire [         IW-1:0] base_w = {1'b0, base_reg};
  wire [         IW-1:0] q_targets = limbs_w - count;
  wire [         IW-1:0] size = with_own ? (limbs_w + specials_w) : (q_targets + specials_w);
  wire                   own_entry = with_own && (index_reg < count);
  wire [         IW-1:0] target = with_own ? (index_reg - count) : index_reg;
  // The top bit only carries the sum; positions stay below 64
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         IW-1:0] pos_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Map the entry to a basis position
  always @(*) begin
    if (own_entry) begin
      pos_wide = base_w + index_reg;
    end else if (last_digit) begin
      pos_wide = (target < specials_w) ? (limbs_w + target) : (target - specials_w);
    end else if (target < q_targets) begin
      pos_wide = (target < base_w) ? target : (target + count);
    end else begin
      pos_wide = limbs_w + (target - q_targets);
    end
    pos = pos_wide[`GB_BASIS_W-1:0];
  end

  assign digit = digit_reg;
  assign own = own_entry;
  assign digit_end = (index_reg == size - 1'b1);
  assign done = done_reg;

  // Advance through the digit list
  always @(posedge clk) begin
    if (!rst_n || start) begin
      digit_reg <= 3'd0;
      base_reg  <= {`GB_BASIS_W{1'b0}};
      index_reg <= {IW{1'b0}};
      done_reg  <= 1'b0;
    end else if (step && !done_reg) begin
      if (digit_end) begin
        digit_reg <= digit_reg + 3'd1;
        base_reg  <= base_reg + alpha;
        index_reg <= {IW{1'b0}};
        done_reg  <= last_digit;
      end else begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

endmodule
