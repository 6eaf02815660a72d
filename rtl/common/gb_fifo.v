// Synchronous FIFO
module gb_fifo #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output wire [ ADDR_W:0] count
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  assign push_ready = (count_reg != DEPTH[ADDR_W:0]);
  assign pop_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
  assign pop_data = mem_reg[rd_ptr_reg];
  assign count = count_reg;

  // Advance pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push_fire) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push_fire && !pop_fire) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_fire && !push_fire) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Store data
  always @(posedge clk) begin
    if (push_fire) begin
      mem_reg[wr_ptr_reg] <= push_data;
    end
  end

endmodule
