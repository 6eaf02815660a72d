// Scratchpad arbiter proof harness
`include "gb_defs.vh"

module gb_spad_arb_fv #(
    parameter integer NUM_REQ   = `GB_SPAD_NUM_REQ,
    parameter integer GROUPS    = `GB_SPAD_GROUPS,
    parameter integer AGE_LIMIT = `GB_SPAD_AGE_LIMIT,
    localparam integer IndexW = GROUPS > 1 ? $clog2(GROUPS) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       NUM_REQ-1:0] req_valid,
    input logic [NUM_REQ*IndexW-1:0] req_index
);

  localparam integer NumReq = NUM_REQ;
  localparam integer Groups = GROUPS;
  localparam integer AgeLimit = AGE_LIMIT;
  localparam integer GrantBound = AgeLimit + NumReq - 2;
  localparam integer WaitW = $clog2(GrantBound + 2);
  localparam integer AgeW = $clog2(AgeLimit + 1);
  localparam integer CountW = $clog2(NumReq + 1);
  localparam integer Depths = NumReq - 1;

  logic [     NumReq*4-1:0] req_group;
  logic [       NumReq-1:0] req_ready;
  logic [Groups*NumReq-1:0] grant;

  logic                     started = 1'b0;
  logic [       NumReq-1:0] held_reg;
  logic [NumReq*IndexW-1:0] held_index_reg;
  logic [ NumReq*WaitW-1:0] wait_reg;
  logic [       Depths-1:0] overdue;
  logic [Depths*CountW-1:0] behind_count;

  gb_spad_arb #(
      .NUM_REQ  (NumReq),
      .AGE_LIMIT(AgeLimit)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_group(req_group),
      .req_ready(req_ready)
  );

  // Widen each group index to a group code
  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      req_group[r*4+:4] = 4'(req_index[r*IndexW+:IndexW]);
    end
  end

  // Split the grants by group
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      for (int r = 0; r < NumReq; r++) begin
        grant[g*NumReq+r] = req_ready[r] && req_group[r*4+:4] == g[3:0];
      end
    end
  end

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Track held requests and their waits
  always_ff @(posedge clk) begin
    for (int r = 0; r < NumReq; r++) begin
      if (!rst_n || !req_valid[r] || req_ready[r]) begin
        held_reg[r] <= 1'b0;
        wait_reg[r*WaitW+:WaitW] <= '0;
      end else begin
        held_reg[r] <= 1'b1;
        wait_reg[r*WaitW+:WaitW] <= wait_reg[r*WaitW+:WaitW] + 1'b1;
      end
      held_index_reg[r*IndexW+:IndexW] <= req_index[r*IndexW+:IndexW];
    end
  end

  // Count the requests waiting past each depth
  always_comb begin
    for (int e = 0; e < Depths; e++) begin
      overdue[e] = 1'b0;
      behind_count[e*CountW+:CountW] = '0;
      for (int r = 0; r < NumReq; r++) begin
        if (wait_reg[r*WaitW+:WaitW] >= AgeLimit + e) begin
          overdue[e] = 1'b1;
        end
        if (wait_reg[r*WaitW+:WaitW] > e) begin
          behind_count[e*CountW+:CountW] = behind_count[e*CountW+:CountW] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      // Group codes come from the slot decoder, proved on its own. Any code
      // that is equal exactly for equal groups will do, so the index is used.
      assume (req_index[r*IndexW+:IndexW] < Groups);

      // Requests stay valid and unchanged until granted
      if (rst_n && held_reg[r]) begin
        assume (req_valid[r]);
        assume (req_index[r*IndexW+:IndexW] == held_index_reg[r*IndexW+:IndexW]);
      end

      // Every request is granted within the bound
      if (started) begin
        assert (wait_reg[r*WaitW+:WaitW] <= GrantBound);
        assert (!(rst_n && req_valid[r] && wait_reg[r*WaitW+:WaitW] == GrantBound) || req_ready[r]);
        assert (!req_ready[r] || (rst_n && req_valid[r]));

        // Helper invariants: the age is the wait, saturated
        assert (held_reg[r] == (wait_reg[r*WaitW+:WaitW] != '0));
        assert (dut.age_reg[r*AgeW+:AgeW] == ((wait_reg[r*WaitW+:WaitW] >= AgeLimit) ? AgeLimit : wait_reg[r*WaitW+:WaitW]));
      end
    end

    // Bound the requests that are still waiting behind an aged one
    // While a request is aged, each grant in its group goes to another aged
    // request, which cannot age again within the limit. So once a request
    // has waited AgeLimit + e cycles, e + 1 distinct others were granted in
    // the last e + 1 cycles and none of them has waited more than e cycles.
    if (started) begin
      for (int e = 0; e < Depths; e++) begin
        assert (!overdue[e] || behind_count[e*CountW+:CountW] <= NumReq - 1 - e);
      end
    end

    // One requester per group and cycle
    for (int g = 0; g < Groups; g++) begin
      assert ((grant[g*NumReq+:NumReq] & (grant[g*NumReq+:NumReq] - 1'b1)) == '0);
    end
  end

  // Show that the bound is reached
  always_comb begin
    cover (rst_n && req_valid[NumReq-1] && req_ready[NumReq-1] && wait_reg[(NumReq-1)*WaitW+:WaitW] == GrantBound);
  end

endmodule
