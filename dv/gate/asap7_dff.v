// ASAP7 flip-flop model for Verilator
module DFFHQx4_ASAP7_75t_R (
    input  wire CLK,
    input  wire D,
    output wire Q
);

  reg q_reg;

  // Update with a nonblocking assignment, because Verilator runs the library's
  // table primitive with blocking updates and lets some flops see their
  // neighbours' new values on the same edge
  always @(posedge CLK) begin
    q_reg <= D;
  end

  assign Q = q_reg;

endmodule
