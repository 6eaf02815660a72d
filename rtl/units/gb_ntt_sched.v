// NTT compute windows
`include "gb_defs.vh"

module gb_ntt_sched #(
    parameter integer TOK_W = 28,
    parameter integer TOK_VALID = 0,
    parameter integer TOK_BUF = 1,
    parameter integer TOK_CTX = 3,
    parameter integer TOK_INVERSE = 5,
    parameter integer TOK_PAIR = 6,
    parameter integer TOK_LINE = 7,
    parameter integer TOK_LINE2 = 11,
    parameter integer TOK_HALF = 15,
    parameter integer TOK_SHIFT = 16,
    parameter integer TOK_LAST = 19,
    parameter integer TOK_FIRST = 20,
    parameter integer TOK_WIN = 21,
    parameter integer TOK_CROSS = 25,
    parameter integer TOK_PARTNER = 26
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Head of the ready queue
    input  wire                    ready_valid,
    input  wire [             1:0] ready_buf,
    input  wire                    ready_ok,
    input  wire                    ready_pair,
    input  wire [             1:0] ready_partner,
    output wire                    slot_bind,
    // Buffers and contexts
    input  wire [             7:0] buf_ctx,
    input  wire [             3:0] buf_phase_b,
    input  wire [            15:0] buf_index,
    input  wire [             3:0] ctx_inverse,
    input  wire [4*`GB_LOGN_W-1:0] ctx_logn,
    // Scalar powers for the slot's next stage
    output reg                     stream_valid,
    output reg  [             1:0] stream_ctx,
    output reg  [            15:0] stream_exp,
    // Butterfly work of this cycle
    output wire [       TOK_W-1:0] tok_next
);

  localparam integer LognW = `GB_LOGN_W;
  localparam [LognW-1:0] LognBlock = 5'd12;
  localparam [3:0] PairLeaderWindows = 4'd14;
  localparam [3:0] PairPartnerWindows = 4'd13;

  reg  [      3:0] win_count_reg;
  reg              win_slot_reg;
  reg              win_run_reg;
  reg  [      1:0] slot_busy_reg;
  reg  [      1:0] slot_first_reg;
  reg  [      1:0] slot_buf_reg     [0:1];
  reg  [      3:0] slot_stage_reg   [0:1];
  reg  [      3:0] slot_left_reg    [0:1];
  reg  [      1:0] slot_pair_reg;
  reg  [      1:0] slot_upper_reg;
  reg  [      3:0] slot_step_reg    [0:1];
  reg  [      1:0] slot_partner_reg [0:1];

  wire             win_end;
  wire             next_slot;
  wire             cur_ending;
  wire             single_bind;
  wire             pair_bind;
  wire             cur_pair_slot;
  wire             cur_active;
  wire             cur_cross;
  wire             cur_cross_top;
  wire [      3:0] cur_pair_stage;
  wire             next_active;
  wire             next_cross;
  wire [      3:0] next_pair_stage;
  wire [      3:0] cur_step_next;
  wire [      3:0] cur_exp_stage;
  wire             cur_exp_phase_b;
  wire [      3:0] next_exp_stage;
  wire             next_exp_phase_b;
  wire [      3:0] cross_line;
  wire             cur_cross_op;
  wire [      3:0] stage_line;
  wire             cur_release;
  // A plan's cross half only matters for the current window
  /* verilator lint_off UNUSEDSIGNAL */
  wire             next_cross_top;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      1:0] ready_ctx;
  wire             ready_inverse;
  wire [LognW-1:0] ready_logn;
  wire [      1:0] cur_buf;
  wire [      1:0] cur_ctx;
  wire             cur_phase_b;
  wire             cur_inverse;
  wire [      3:0] cur_stage;
  wire [      3:0] cur_index;
  wire [LognW-1:0] cur_logn;
  wire             cur_pair;
  wire [      3:0] cur_line;
  wire [      3:0] cur_line2;
  wire [      2:0] cur_shift;
  wire [      3:0] next_stage;
  wire [     15:0] next_exp;

  // These differences fit in their low bits for every legal ring degree and stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LognW-1:0] column_stages;
  wire [LognW-1:0] column_last;
  wire [      3:0] line_shift;
  wire [     15:0] cur_exp;
  wire [      3:0] next_line;
  /* verilator lint_on UNUSEDSIGNAL */

  // Alternate the two slots every 16 cycles, binding a ready block to an empty slot
  // A resident limb takes both slots at once: its leader the coming window, its partner the one after.
  assign win_end = (win_count_reg == 4'd15);
  assign next_slot = !win_slot_reg;
  assign cur_ending = win_run_reg && (slot_left_reg[win_slot_reg] == 4'd1);
  assign single_bind = !ready_pair && !slot_busy_reg[next_slot];
  assign pair_bind = ready_pair && !slot_busy_reg[next_slot] &&
                     (!slot_busy_reg[win_slot_reg] || cur_ending);
  assign slot_bind = win_end && ready_valid && ready_ok && (single_bind || pair_bind);

  always @(posedge clk) begin
    if (!rst_n) begin
      win_count_reg <= 4'd0;
      win_slot_reg <= 1'b0;
      win_run_reg <= 1'b0;
      slot_busy_reg <= 2'b00;
      slot_first_reg <= 2'b00;
    end else begin
      win_count_reg <= win_count_reg + 4'd1;
      if (win_end) begin
        win_slot_reg <= next_slot;
        win_run_reg <= slot_busy_reg[next_slot] || slot_bind;
        slot_first_reg[win_slot_reg] <= 1'b0;
        if (cur_ending) begin
          slot_busy_reg[win_slot_reg] <= 1'b0;
        end
        if (slot_bind) begin
          slot_busy_reg[next_slot]  <= 1'b1;
          slot_first_reg[next_slot] <= 1'b1;
          if (ready_pair) begin
            slot_busy_reg[win_slot_reg]  <= 1'b1;
            slot_first_reg[win_slot_reg] <= 1'b1;
          end
        end
      end
    end
  end

  // Start forward blocks at stage 0 and inverse ones at their last stage
  assign ready_ctx = buf_ctx[2*ready_buf+:2];
  assign ready_inverse = ctx_inverse[ready_ctx];
  assign ready_logn = ctx_logn[LognW*ready_ctx+:LognW];
  assign column_stages = ready_logn - LognBlock;
  assign column_last = ready_logn - 5'd13;

  // Step the slot through its stages, forward up and inverse down
  always @(posedge clk) begin
    if (win_end) begin
      if (win_run_reg) begin
        slot_left_reg[win_slot_reg]  <= slot_left_reg[win_slot_reg] - 4'd1;
        slot_stage_reg[win_slot_reg] <= next_stage;
        slot_step_reg[win_slot_reg]  <= cur_step_next;
      end
      if (slot_bind) begin
        slot_buf_reg[next_slot] <= ready_buf;
        slot_pair_reg[next_slot] <= ready_pair;
        slot_upper_reg[next_slot] <= 1'b0;
        slot_step_reg[next_slot] <= 4'd0;
        slot_partner_reg[next_slot] <= ready_partner;
        if (ready_pair) begin
          slot_left_reg[next_slot] <= PairLeaderWindows;
        end else if (buf_phase_b[ready_buf]) begin
          slot_left_reg[next_slot]  <= 4'd12;
          slot_stage_reg[next_slot] <= ready_inverse ? 4'd11 : 4'd0;
        end else begin
          slot_left_reg[next_slot]  <= column_stages[3:0];
          slot_stage_reg[next_slot] <= ready_inverse ? column_last[3:0] : 4'd0;
        end
        if (ready_pair) begin
          slot_buf_reg[win_slot_reg] <= ready_partner;
          slot_pair_reg[win_slot_reg] <= 1'b1;
          slot_upper_reg[win_slot_reg] <= 1'b1;
          slot_step_reg[win_slot_reg] <= 4'd0;
          slot_partner_reg[win_slot_reg] <= ready_buf;
          slot_left_reg[win_slot_reg] <= PairPartnerWindows;
        end
      end
    end
  end

  // Window plan of a resident limb, by slot step
  //   forward leader:  cross 0, idle, stages 0 to 11
  //   forward partner: cross 1, stages 0 to 11
  //   inverse leader:  stages 11 to 0, idle, cross 1
  //   inverse partner: stages 11 to 0, cross 0
  // The idle window lets the last cross or row writes land before the next stage reads them.
  function [6:0] pair_op;
    input inverse;
    input upper;
    input [3:0] step;
    reg op_active;
    reg op_cross;
    reg op_cross_top;
    reg [3:0] op_stage;
    begin
      op_active = 1'b1;
      op_cross = 1'b0;
      op_cross_top = 1'b0;
      op_stage = 4'd0;
      if (!inverse) begin
        if (step == 4'd0) begin
          op_cross = 1'b1;
          op_cross_top = upper;
        end else if (!upper && (step == 4'd1)) begin
          op_active = 1'b0;
        end else begin
          op_stage = upper ? step - 4'd1 : step - 4'd2;
        end
      end else begin
        if (step < 4'd12) begin
          op_stage = 4'd11 - step;
        end else if (!upper && (step == 4'd12)) begin
          op_active = 1'b0;
        end else begin
          op_cross = 1'b1;
          op_cross_top = !upper;
        end
      end
      pair_op = {op_active, op_cross, op_cross_top, op_stage};
    end
  endfunction

  // Form this cycle's butterfly lines
  assign cur_buf = slot_buf_reg[win_slot_reg];
  assign cur_ctx = buf_ctx[2*cur_buf+:2];
  assign cur_phase_b = buf_phase_b[cur_buf];
  assign cur_inverse = ctx_inverse[cur_ctx];
  assign cur_index = buf_index[4*cur_buf+:4];
  assign cur_logn = ctx_logn[LognW*cur_ctx+:LognW];
  assign cur_pair_slot = slot_pair_reg[win_slot_reg];
  assign {cur_active, cur_cross, cur_cross_top, cur_pair_stage} = pair_op(
      cur_inverse, slot_upper_reg[win_slot_reg], slot_step_reg[win_slot_reg]
  );
  assign cur_step_next = slot_step_reg[win_slot_reg] + 4'd1;
  assign {next_active, next_cross, next_cross_top, next_pair_stage} = pair_op(
      cur_inverse, slot_upper_reg[win_slot_reg], cur_step_next
  );
  assign cur_stage = cur_pair_slot ? cur_pair_stage : slot_stage_reg[win_slot_reg];
  assign cur_cross_op = cur_pair_slot && cur_cross;
  assign cur_pair = cur_cross_op || (cur_stage < 4'd4);
  assign line_shift = 4'd11 - cur_stage;
  assign cross_line = {cur_cross_top, win_count_reg[3:1]};
  assign cur_line = cur_cross_op ? cross_line : stage_line;
  assign cur_line2 = cur_cross_op ? cross_line :
                     (cur_pair ? (stage_line | (4'd8 >> cur_stage[1:0])) : stage_line);
  assign cur_shift = cur_pair ? 3'd7 : line_shift[2:0];

  // A cross window runs the column stage of the limb, whose twiddle is that of phase A
  assign cur_exp_phase_b = cur_phase_b && !cur_cross_op;
  assign cur_exp_stage = cur_cross_op ? 4'd0 : cur_stage;

  gb_ntt_exp u_cur_exp (
      .phase_b(cur_exp_phase_b),
      .stage(cur_exp_stage),
      .win(win_count_reg),
      .index(cur_index),
      .logn(cur_logn),
      .line(stage_line),
      .exp(cur_exp)
  );

  // Request the same slot's next stage, whose window starts two windows later
  assign next_stage = cur_inverse ? cur_stage - 4'd1 : cur_stage + 4'd1;
  assign next_exp_phase_b = cur_pair_slot ? !next_cross : cur_phase_b;
  assign next_exp_stage = !cur_pair_slot ? next_stage : (next_cross ? 4'd0 : next_pair_stage);

  gb_ntt_exp u_next_exp (
      .phase_b(next_exp_phase_b),
      .stage(next_exp_stage),
      .win(win_count_reg),
      .index(cur_index),
      .logn(cur_logn),
      .line(next_line),
      .exp(next_exp)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_valid <= 1'b0;
    end else begin
      stream_valid <= win_run_reg && (slot_left_reg[win_slot_reg] != 4'd1) &&
                      (!cur_pair_slot || next_active);
    end
  end

  always @(posedge clk) begin
    stream_ctx <= cur_ctx;
    stream_exp <= next_exp;
  end

  // The inverse partner's buffer is released with the leader's, after the last cross window
  assign cur_release = !(cur_pair_slot && cur_inverse && slot_upper_reg[win_slot_reg]);

  assign tok_next[TOK_VALID] = win_run_reg && (!cur_pair_slot || cur_active);
  assign tok_next[TOK_BUF+:2] = cur_buf;
  assign tok_next[TOK_CTX+:2] = cur_ctx;
  assign tok_next[TOK_INVERSE] = cur_inverse;
  assign tok_next[TOK_PAIR] = cur_pair;
  assign tok_next[TOK_LINE+:4] = cur_line;
  assign tok_next[TOK_LINE2+:4] = cur_line2;
  assign tok_next[TOK_HALF] = cur_pair && win_count_reg[0];
  assign tok_next[TOK_SHIFT+:3] = cur_shift;
  assign tok_next[TOK_LAST] = win_end && (slot_left_reg[win_slot_reg] == 4'd1) && cur_release;
  assign tok_next[TOK_FIRST] = slot_first_reg[win_slot_reg];
  assign tok_next[TOK_WIN+:4] = win_count_reg;
  assign tok_next[TOK_CROSS] = cur_cross_op;
  assign tok_next[TOK_PARTNER+:2] = slot_partner_reg[win_slot_reg];

endmodule
