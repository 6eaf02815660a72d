// Scratchpad checker
`include "gb_defs.vh"

module gb_spad_chk #(
    parameter integer NUM_REQ   = `GB_SPAD_NUM_REQ,
    parameter integer GROUPS    = `GB_SPAD_GROUPS,
    parameter integer AGE_LIMIT = `GB_SPAD_AGE_LIMIT
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                    NUM_REQ-1:0] req_valid,
    input logic [                    NUM_REQ-1:0] req_ready,
    input logic [                    NUM_REQ-1:0] req_write,
    input logic [         NUM_REQ*`GB_SLOT_W-1:0] req_slot,
    input logic [         NUM_REQ*`GB_LINE_W-1:0] req_wdata,
    input logic [                    NUM_REQ-1:0] rsp_valid,
    input logic [             GROUPS*NUM_REQ-1:0] grant,
    input logic [NUM_REQ*$clog2(AGE_LIMIT+1)-1:0] arb_age
);

  // An aged request waits for at most every other requester once
  localparam integer GrantBound = AGE_LIMIT + NUM_REQ - 2;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer LineW = `GB_LINE_W;
  localparam integer RdLat = `GB_SPAD_RD_LAT;
  localparam integer AgeW = $clog2(AGE_LIMIT + 1);
  localparam integer WaitW = $clog2(GrantBound + 2);
  localparam integer CountW = $clog2(NUM_REQ + 1);
  localparam integer Depths = NUM_REQ - 1;

  logic [ WaitW-1:0] wait_reg    [NUM_REQ];
  logic [Depths-1:0] overdue;
  logic [CountW-1:0] behind_count[ Depths];

  // Count the cycles each request has waited
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n || !req_valid[r] || req_ready[r]) begin
        wait_reg[r] <= '0;
      end else begin
        wait_reg[r] <= wait_reg[r] + 1'b1;
      end
    end
  end

  // Count the requests waiting past each depth
  always_comb begin
    for (int e = 0; e < Depths; e++) begin
      overdue[e] = 1'b0;
      behind_count[e] = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        if (int'(wait_reg[r]) >= AGE_LIMIT + e) begin
          overdue[e] = 1'b1;
        end
        if (int'(wait_reg[r]) > e) begin
          behind_count[e] = behind_count[e] + 1'b1;
        end
      end
    end
  end

  // Bound the requests still waiting behind an aged one
  // These are the induction invariants of the grant-bound proof. After a
  // request has waited AGE_LIMIT + e cycles, the last e + 1 grants in its
  // group went to e + 1 distinct other requesters.
  for (genvar e = 0; e < Depths; e++) begin : g_depth
    waiting_behind_aged :
    assert property (@(posedge clk) disable iff (!rst_n)
      overdue[e] |-> int'(behind_count[e]) <= NUM_REQ - 1 - e);
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    wire read_grant = req_valid[r] && req_ready[r] && !req_write[r];

    // Requests hold until granted
    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[r] && !req_ready[r] |=> req_valid[r] && $stable(
        req_write[r]
    ) && $stable(
        req_slot[r*SlotW+:SlotW]
    ) && $stable(
        req_wdata[r*LineW+:LineW]
    ));

    // Grants answer requests
    ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[r] |-> req_valid[r]);

    // Every request is granted within the bound
    grant_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[r] |-> ##[0:GrantBound] req_ready[r]);

    // The age is the wait, saturated at the limit
    age_tracks_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(arb_age[r*AgeW+:AgeW]) == (int'(wait_reg[r]) >= AGE_LIMIT ? AGE_LIMIT : int'(wait_reg[r])));

    // Reads return after the fixed latency
    read_returns :
    assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> ##RdLat rsp_valid[r]);
    return_has_read :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[r] |-> $past(
        req_valid[r] && req_ready[r] && !req_write[r], RdLat
    ));

    // Cover a wait of exactly the bound
    grant_at_bound :
    cover property (@(posedge clk) disable iff (!rst_n)
      req_valid[r] && !req_ready[r] [* GrantBound] ##1 req_ready[r]);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    // One requester per group and cycle
    group_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[g*NUM_REQ+:NUM_REQ]));

    for (genvar r = 0; r < NUM_REQ; r++) begin : g_owner
      // Slot s lies in group s mod 12
      grant_matches_group :
      assert property (@(posedge clk) disable iff (!rst_n)
        grant[g*NUM_REQ+r] |-> (int'(req_slot[r*SlotW+:SlotW]) % GROUPS) == g);

      // A grant is the requester's ready
      grant_is_ready :
      assert property (@(posedge clk) disable iff (!rst_n) grant[g*NUM_REQ+r] |-> req_ready[r]);
    end
  end

endmodule

bind gb_spad gb_spad_chk u_gb_spad_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_write(req_write),
    .req_slot (req_slot),
    .req_wdata(req_wdata),
    .rsp_valid(rsp_valid),
    .grant    (grant),
    .arb_age  (u_arb.age_reg)
);
