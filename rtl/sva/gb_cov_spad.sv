// Scratchpad cover points
`include "gb_defs.vh"

module gb_cov_spad #(
    parameter integer NUM_REQ   = `GB_SPAD_NUM_REQ,
    parameter integer AGE_LIMIT = `GB_SPAD_AGE_LIMIT
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_REQ-1:0] req_valid,
    input logic [NUM_REQ-1:0] req_ready
);

  logic [5:0] wait_reg   [0:NUM_REQ-1];
  logic       grant_aged;

  // Count the cycles each request has waited
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !req_valid[r] || req_ready[r]) begin
        wait_reg[r] <= 6'd0;
      end else if (wait_reg[r] != 6'h3F) begin
        wait_reg[r] <= wait_reg[r] + 6'd1;
      end
    end
  end

  always_comb begin
    grant_aged = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_valid[r] && req_ready[r] && (wait_reg[r] >= 6'(AGE_LIMIT))) grant_aged = 1'b1;
    end
  end

  // Grant after the age limit
  c_grant_aged :
  cover property (@(posedge clk) disable iff (!rst_n) grant_aged);

endmodule

bind gb_spad gb_cov_spad u_gb_cov_spad (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready)
);
