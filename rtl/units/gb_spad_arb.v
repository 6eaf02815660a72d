// Scratchpad group arbiter
`include "gb_defs.vh"

module gb_spad_arb #(
    parameter integer NUM_REQ   = `GB_SPAD_NUM_REQ,
    parameter integer AGE_LIMIT = `GB_SPAD_AGE_LIMIT
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [  NUM_REQ-1:0] req_valid,
    input  wire [NUM_REQ*4-1:0] req_group,
    output wire [  NUM_REQ-1:0] req_ready
);

  localparam integer AgeW = $clog2(AGE_LIMIT + 1);
  localparam [AgeW-1:0] AgeMax = AGE_LIMIT[AgeW-1:0];

  wire [     NUM_REQ-1:0] valid = req_valid & {NUM_REQ{rst_n}};
  reg  [NUM_REQ*AgeW-1:0] age_reg;
  reg  [     NUM_REQ-1:0] aged;
  reg                     shared;
  reg                     beats;
  reg  [     NUM_REQ-1:0] blocked;
  reg  [     NUM_REQ-1:0] ready;

  // Block every request that another request for its group beats
  // Requests are compared in pairs on their group codes, with no pick per
  // group, to keep the path from a request slot to req_ready short.
  always @* begin : arbitrate
    integer r;
    integer q;

    for (r = 0; r < NUM_REQ; r = r + 1) begin
      aged[r] = (age_reg[r*AgeW+:AgeW] == AgeMax);
    end
    for (r = 0; r < NUM_REQ; r = r + 1) begin
      blocked[r] = 1'b0;
      for (q = 0; q < NUM_REQ; q = q + 1) begin
        shared = (req_group[q*4+:4] == req_group[r*4+:4]);
        beats  = (aged[q] && !aged[r]) || (aged[q] == aged[r] && q < r);
        if (valid[q] && shared && beats) begin
          blocked[r] = 1'b1;
        end
      end
      ready[r] = valid[r] && !blocked[r];
    end
  end

  assign req_ready = ready;

  // Count the cycles each request has waited
  always @(posedge clk) begin : count
    integer r;

    for (r = 0; r < NUM_REQ; r = r + 1) begin
      if (!rst_n || !valid[r] || ready[r]) begin
        age_reg[r*AgeW+:AgeW] <= {AgeW{1'b0}};
      end else if (!aged[r]) begin
        age_reg[r*AgeW+:AgeW] <= age_reg[r*AgeW+:AgeW] + 1'b1;
      end
    end
  end

endmodule
