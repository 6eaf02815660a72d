// Two-context port arbiter, older first
module gb_seq_pick (
    input  wire clk,
    input  wire rst_n,
    input  wire older,
    input  wire valid0,
    input  wire valid1,
    input  wire ready,
    output wire valid,
    output wire select,
    output wire fire0,
    output wire fire1
);

  reg  lock_reg;
  reg  lock_sel_reg;

  wire valid_old = older ? valid1 : valid0;
  wire choice = lock_reg ? lock_sel_reg : (valid_old ? older : !older);

  assign select = choice;
  assign valid  = choice ? valid1 : valid0;
  assign fire0  = valid && ready && !choice;
  assign fire1  = valid && ready && choice;

  // Hold an offer until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg     <= 1'b0;
      lock_sel_reg <= 1'b0;
    end else begin
      lock_reg     <= valid && !ready;
      lock_sel_reg <= choice;
    end
  end

endmodule
