// Key expansion checker
`include "gb_defs.vh"

module gb_kexp_chk #(
    parameter integer LANES = 24
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic [ `GB_KXC_W-1:0] cmd_data,
    input logic                  done_valid,
    input logic [ `GB_TAG_W-1:0] done_tag,
    input logic                  spad_wr_req_valid,
    input logic                  spad_wr_req_ready,
    input logic [`GB_SLOT_W-1:0] spad_wr_req_slot,
    input logic [`GB_LINE_W-1:0] spad_wr_req_wdata,
    input logic [     LANES-1:0] start_select,
    input logic [     LANES-1:0] line_sent,
    input logic                  out_last_reg,
    input logic [     LANES-1:0] first_grant,
    input logic [     LANES-1:0] second_grant,
    input logic [           1:0] bus_valid_reg,
    input logic [           2:0] bus0_bank_reg,
    input logic [           2:0] bus1_bank_reg
);

  localparam integer SlotW = `GB_SLOT_W;
  localparam integer TagW = `GB_TAG_W;

  wire                    cmd_fire = cmd_valid && cmd_ready;
  wire  [            4:0] cmd_logn = cmd_data[`GB_KXC_LOGN];
  wire  [      SlotW-1:0] cmd_slot = cmd_data[`GB_KXC_DST_SLOT];
  wire  [            8:0] cmd_lines = 9'd1 << (cmd_logn - 5'd8);

  // Commands open per lane, oldest first, with the slot each one writes
  // next; a lane holds a second command while its first one drains
  logic [      LANES-1:0] head_valid_reg;
  logic [LANES*SlotW-1:0] head_slot_reg;
  logic [LANES*SlotW-1:0] head_last_reg;
  logic [ LANES*TagW-1:0] head_tag_reg;
  logic [      LANES-1:0] tail_valid_reg;
  logic [LANES*SlotW-1:0] tail_slot_reg;
  logic [LANES*SlotW-1:0] tail_last_reg;
  logic [ LANES*TagW-1:0] tail_tag_reg;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic push;
      logic pop;
      logic head_valid;
      logic tail_valid;
      logic [SlotW-1:0] head_slot;
      logic [SlotW-1:0] head_last;
      logic [TagW-1:0] head_tag;
      push = cmd_fire && start_select[l];
      pop = line_sent[l] && out_last_reg;
      head_valid = head_valid_reg[l];
      tail_valid = tail_valid_reg[l];
      head_slot = head_slot_reg[l*SlotW+:SlotW] + SlotW'(line_sent[l]);
      head_last = head_last_reg[l*SlotW+:SlotW];
      head_tag = head_tag_reg[l*TagW+:TagW];
      if (pop) begin
        head_valid = tail_valid;
        head_slot  = tail_slot_reg[l*SlotW+:SlotW];
        head_last  = tail_last_reg[l*SlotW+:SlotW];
        head_tag   = tail_tag_reg[l*TagW+:TagW];
        tail_valid = 1'b0;
      end
      if (push && !head_valid) begin
        head_valid = 1'b1;
        head_slot  = cmd_slot;
        head_last  = cmd_slot + SlotW'(cmd_lines) - 1'b1;
        head_tag   = cmd_data[`GB_KXC_TAG];
      end else if (push) begin
        tail_valid = 1'b1;
        tail_slot_reg[l*SlotW+:SlotW] <= cmd_slot;
        tail_last_reg[l*SlotW+:SlotW] <= cmd_slot + SlotW'(cmd_lines) - 1'b1;
        tail_tag_reg[l*TagW+:TagW] <= cmd_data[`GB_KXC_TAG];
      end
      if (!rst_n) begin
        head_valid_reg[l] <= 1'b0;
        tail_valid_reg[l] <= 1'b0;
      end else begin
        head_valid_reg[l] <= head_valid;
        tail_valid_reg[l] <= tail_valid;
      end
      head_slot_reg[l*SlotW+:SlotW] <= head_slot;
      head_last_reg[l*SlotW+:SlotW] <= head_last;
      head_tag_reg[l*TagW+:TagW] <= head_tag;
    end
  end

  // Command port
  cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_data
  ));
  cmd_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd_logn >= `GB_LOGN_MIN && cmd_logn <= `GB_LOGN_MAX);
  start_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> $onehot(start_select));

  // Scratchpad write port
  write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    spad_wr_req_valid && !spad_wr_req_ready |=> spad_wr_req_valid
      && $stable(
      spad_wr_req_slot
  ) && $stable(
      spad_wr_req_wdata
  ));
  one_line_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_sent));

  // Segment buses
  segment_grants_apart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      first_grant
  ) && $onehot0(
      second_grant
  ) && (first_grant & second_grant) == '0);
  segment_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_valid_reg == 2'b11 |-> bus0_bank_reg != bus1_bank_reg);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // A lane holds at most two commands
    start_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && start_select[l] |-> !tail_valid_reg[l]);

    // Lines go out once each, in order, inside the limb
    line_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_sent[l] |-> head_valid_reg[l] && spad_wr_req_slot == head_slot_reg[l*SlotW+:SlotW]);
    last_line_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_sent[l] |-> out_last_reg == (spad_wr_req_slot == head_last_reg[l*SlotW+:SlotW]));

    // One completion per command, carrying its tag
    completion_follows_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_sent[l] && out_last_reg |=> done_valid && done_tag == $past(
        head_tag_reg[l*TagW+:TagW]
    ));
  end

  completion_needs_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      spad_wr_req_valid && spad_wr_req_ready && out_last_reg
  ));

endmodule

bind gb_kexp gb_kexp_chk #(.LANES(LANES)) u_gb_kexp_chk (.*);
