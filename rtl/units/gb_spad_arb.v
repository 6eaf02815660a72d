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
    input  wire [NUM_REQ*GROUPS-1:0] req_select,
    output wire [       NUM_REQ-1:0] req_ready
);

  localparam integer AgeW = $clog2(AGE_LIMIT + 1);
  localparam [AgeW-1:0] AgeMax = AGE_LIMIT[AgeW-1:0];

  wire [     NUM_REQ-1:0] valid = req_valid & {NUM_REQ{rst_n}};
  reg  [NUM_REQ*AgeW-1:0] age_reg;
  reg  [     NUM_REQ-1:0] aged;
  reg  [     NUM_REQ-1:0] ready;
  reg  [     NUM_REQ-1:0] candidate;
  reg  [     NUM_REQ-1:0] old_candidate;
  reg  [     NUM_REQ-1:0] pick;

  // Pick one requester per group, aged requests first, then lowest number
  always @* begin : arbitrate
    integer g;
    integer r;

    for (r = 0; r < NUM_REQ; r = r + 1) begin
      aged[r] = (age_reg[r*AgeW+:AgeW] == AgeMax);
    end
    ready = {NUM_REQ{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (r = 0; r < NUM_REQ; r = r + 1) begin
        candidate[r] = valid[r] && req_select[r*GROUPS+g];
      end
      old_candidate = candidate & aged;
      if (old_candidate != {NUM_REQ{1'b0}}) begin
        pick = old_candidate & (~old_candidate + 1'b1);
      end else begin
        pick = candidate & (~candidate + 1'b1);
      end
      ready = ready | pick;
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
