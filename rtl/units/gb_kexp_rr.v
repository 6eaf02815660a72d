// Round-robin arbiter
module gb_kexp_rr #(
    parameter integer WIDTH = 24
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] request,
    input  wire             advance,
    output wire [WIDTH-1:0] grant
);

  reg  [WIDTH-1:0] mask_reg;

  wire [WIDTH-1:0] upper = request & mask_reg;
  wire [WIDTH-1:0] pool = (upper != {WIDTH{1'b0}}) ? upper : request;

  // Lowest request at or above the pointer, else the lowest request
  assign grant = pool & (~pool + 1'b1);

  // Move the pointer past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {WIDTH{1'b1}};
    end else if (advance && grant != {WIDTH{1'b0}}) begin
      mask_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
