// DMA round-robin arbiter
module gb_dma_rr #(
    parameter integer WIDTH   = 3,
    parameter integer INDEX_W = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [  WIDTH-1:0] request,
    input  wire               advance,
    output reg  [  WIDTH-1:0] grant,
    output reg  [INDEX_W-1:0] grant_index
);

  reg     [INDEX_W-1:0] last_reg;
  integer               index;

  // Prefer the first requester after the last one served, then wrap around
  always @(*) begin
    grant = {WIDTH{1'b0}};
    grant_index = {INDEX_W{1'b0}};
    for (index = WIDTH - 1; index >= 0; index = index - 1) begin
      if (request[index] && (index > last_reg)) begin
        grant = {WIDTH{1'b0}};
        grant[index] = 1'b1;
        grant_index = index[INDEX_W-1:0];
      end
    end
    if (grant == {WIDTH{1'b0}}) begin
      for (index = WIDTH - 1; index >= 0; index = index - 1) begin
        if (request[index]) begin
          grant = {WIDTH{1'b0}};
          grant[index] = 1'b1;
          grant_index = index[INDEX_W-1:0];
        end
      end
    end
  end

  // Remember the requester served
  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= {INDEX_W{1'b0}};
    end else if (advance && (request != {WIDTH{1'b0}})) begin
      last_reg <= grant_index;
    end
  end

endmodule
