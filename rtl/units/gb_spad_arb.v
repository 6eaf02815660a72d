// Scratchpad group arbiter
`include "gb_defs.vh"

module gb_spad_arb #(
    parameter integer NUM_REQ   = `GB_SPAD_NUM_REQ,
    parameter integer GROUPS    = `GB_SPAD_GROUPS,
    parameter integer AGE_LIMIT = `GB_SPAD_AGE_LIMIT
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [       NUM_REQ-1:0] req_valid,
    input  wire [     NUM_REQ*4-1:0] req_group,
    output wire [       NUM_REQ-1:0] req_ready,
    output reg  [GROUPS*NUM_REQ-1:0] grant
);

  localparam integer AgeW = $clog2(AGE_LIMIT + 1);
  localparam [AgeW-1:0] AgeMax = AGE_LIMIT[AgeW-1:0];

  wire [     NUM_REQ-1:0] valid = req_valid & {NUM_REQ{rst_n}};
  reg  [NUM_REQ*AgeW-1:0] age_reg;
  reg  [     NUM_REQ-1:0] aged;
  reg  [     NUM_REQ-1:0] blocked;
  reg  [     NUM_REQ-1:0] ready;

  reg                     beats;

  // Grant a request unless a request for the same group beats it: an aged
  // request beats one that is not aged, and otherwise the lower number wins.
  // Comparing requests in pairs keeps the slot decode to ready path short.
  always @* begin : arbitrate
    integer g;
    integer r;
    integer j;

    for (r = 0; r < NUM_REQ; r = r + 1) begin
      aged[r] = (age_reg[r*AgeW+:AgeW] == AgeMax);
    end
    for (r = 0; r < NUM_REQ; r = r + 1) begin
      blocked[r] = 1'b0;
      for (j = 0; j < NUM_REQ; j = j + 1) begin
        if (j < r) begin
          beats = aged[j] || !aged[r];
        end else begin
          beats = aged[j] && !aged[r];
        end
        blocked[r] = blocked[r] || (beats && valid[j] && (req_group[j*4+:4] == req_group[r*4+:4]));
      end
      ready[r] = valid[r] && !blocked[r];
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (r = 0; r < NUM_REQ; r = r + 1) begin
        grant[g*NUM_REQ+r] = ready[r] && (req_group[r*4+:4] == g[3:0]);
      end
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
