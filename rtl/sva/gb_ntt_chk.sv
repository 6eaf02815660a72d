// NTT engine checker
`include "gb_defs.vh"

module gb_ntt_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic [`GB_NTTC_W-1:0] cmd_data,
    input logic                  done_valid,
    input logic [ `GB_TAG_W-1:0] done_tag,
    input logic                  spad_rd_req_valid,
    input logic                  spad_rd_req_ready,
    input logic [`GB_SLOT_W-1:0] spad_rd_req_slot,
    input logic                  spad_rd_rsp_valid,
    input logic                  spad_wr_req_valid,
    input logic                  spad_wr_req_ready,
    input logic [`GB_SLOT_W-1:0] spad_wr_req_slot,
    input logic [`GB_LINE_W-1:0] spad_wr_req_wdata,
    // Internal view
    input logic                  fill_write,
    input logic [           1:0] fill_ctx,
    input logic                  fill_phase_b,
    input logic [           1:0] fill_write_buf,
    input logic [           1:0] drain_ctx,
    input logic                  drain_phase_b,
    input logic                  drain_read,
    input logic [           1:0] drain_read_buf,
    input logic [           7:0] bank_read,
    input logic [           7:0] bank_write,
    // Loss attribution
    input logic                  issue_valid,
    input logic [           1:0] slot_busy,
    input logic                  win_slot,
    input logic [           3:0] ctx_valid,
    input logic                  ready_valid,
    input logic                  ready_seeds,
    input logic                  ready_powers,
    input logic                  seed_prep,
    input logic [           1:0] seed_prep_ctx,
    input logic                  seed_write,
    input logic [           1:0] seed_write_ctx,
    input logic                  lane_valid,
    input logic [           1:0] lane_ctx,
    input logic [           2:0] lane_shift,
    input logic                  fill_active,
    input logic                  free_found,
    input logic                  pick_found,
    input logic [           3:0] ctx_barrier
);

  import gb_chk_pkg::*;

  localparam int Contexts = 4;
  localparam int Lines = 256;

  // Read grants waiting for their data
  logic [`GB_SPAD_RD_LAT-1:0] rd_grant_pipe_reg;

  // Outstanding commands and their tags in order
  logic [                2:0] outstanding_reg;
  logic [      `GB_TAG_W-1:0] tag_fifo_reg      [Contexts];
  logic [                1:0] tag_head_reg;
  logic [                1:0] tag_tail_reg;

  // Each command's constants and the lines read in each phase
  logic [                1:0] ctx_tail_reg;
  logic [     `GB_SLOT_W-1:0] ctx_src_reg       [Contexts];
  logic [     `GB_SLOT_W-1:0] ctx_dst_reg       [Contexts];
  logic [     `GB_LOGN_W-1:0] ctx_logn_reg      [Contexts];
  logic                       ctx_inverse_reg   [Contexts];
  logic [          Lines-1:0] read_a_reg        [Contexts];
  logic [          Lines-1:0] read_b_reg        [Contexts];

  logic                       cmd_fire;
  logic [      `GB_TAG_W-1:0] head_tag;
  logic                       rd_fire;
  logic                       wr_fire;
  logic [     `GB_SLOT_W-1:0] rd_base;
  // Only the line index within the limb is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     `GB_SLOT_W-1:0] rd_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     `GB_SLOT_W-1:0] wr_base;
  logic [     `GB_SLOT_W-1:0] wr_offset;
  logic [     `GB_SLOT_W-1:0] limb_lines;
  logic                       wr_first_phase;
  logic                       rd_first_phase;
  logic                       wr_in_source;
  logic                       wr_line_read;

  assign cmd_fire = cmd_valid && cmd_ready;
  assign rd_fire  = spad_rd_req_valid && spad_rd_req_ready;
  assign wr_fire  = spad_wr_req_valid && spad_wr_req_ready;

  // Age the read grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_grant_pipe_reg <= '0;
    end else begin
      rd_grant_pipe_reg <= {rd_grant_pipe_reg[`GB_SPAD_RD_LAT-2:0], rd_fire};
    end
  end

  // Keep commands and requests stable until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, cmd_valid, cmd_ready, cmd_data
  ));

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_rd_req_valid, spad_rd_req_ready, spad_rd_req_slot
  ));

  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_wr_req_valid, spad_wr_req_ready, {spad_wr_req_slot, spad_wr_req_wdata}
  ));

  // Expect read data exactly the read latency after each grant
  a_rd_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_rd_rsp_valid == rd_grant_pipe_reg[`GB_SPAD_RD_LAT-1]);

  a_fill_matches_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write == spad_rd_rsp_valid);

  // Count commands and match completions in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 3'd0;
      tag_head_reg <= 2'd0;
      tag_tail_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {2'd0, cmd_fire} - {2'd0, done_valid};
      if (cmd_fire) begin
        tag_tail_reg <= tag_tail_reg + 2'd1;
      end
      if (done_valid) begin
        tag_head_reg <= tag_head_reg + 2'd1;
      end
    end
    if (cmd_fire) begin
      tag_fifo_reg[tag_tail_reg] <= cmd_data[`GB_NTTC_TAG];
    end
  end

  assign head_tag = tag_fifo_reg[tag_head_reg];

  a_done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (outstanding_reg != 3'd0));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= 3'd4);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_tag == head_tag));

  // Record each command's source, destination and reads per phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_tail_reg <= 2'd0;
    end else if (cmd_fire) begin
      ctx_tail_reg <= ctx_tail_reg + 2'd1;
    end
    if (cmd_fire) begin
      ctx_src_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_SRC];
      ctx_dst_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_DST];
      ctx_logn_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_LOGN];
      ctx_inverse_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_DIR];
      read_a_reg[ctx_tail_reg] <= '0;
      read_b_reg[ctx_tail_reg] <= '0;
    end
    if (rd_fire) begin
      if (fill_phase_b) begin
        read_b_reg[fill_ctx][rd_offset[7:0]] <= 1'b1;
      end else begin
        read_a_reg[fill_ctx][rd_offset[7:0]] <= 1'b1;
      end
    end
  end

  // A limb of one or two blocks is read from its source and written to its destination once
  assign rd_first_phase = (ctx_logn_reg[fill_ctx] <= 5'd13) ||
                          (fill_phase_b == ctx_inverse_reg[fill_ctx]);
  assign rd_base = rd_first_phase ? ctx_src_reg[fill_ctx] : ctx_dst_reg[fill_ctx];
  assign rd_offset = spad_rd_req_slot - rd_base;

  assign limb_lines = 16'd1 << (ctx_logn_reg[drain_ctx] - 5'd8);
  assign wr_first_phase = (ctx_logn_reg[drain_ctx] <= 5'd13) ||
                          (drain_phase_b == ctx_inverse_reg[drain_ctx]);
  assign wr_base = wr_first_phase ? ctx_src_reg[drain_ctx] : ctx_dst_reg[drain_ctx];
  assign wr_offset = spad_wr_req_slot - wr_base;
  assign wr_in_source = (spad_wr_req_slot >= wr_base) && (wr_offset < limb_lines);
  assign wr_line_read = drain_phase_b ? read_b_reg[drain_ctx][wr_offset[7:0]] :
                                        read_a_reg[drain_ctx][wr_offset[7:0]];

  // Read every line of a phase's source before that phase writes it
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_fire && wr_in_source) || wr_line_read);

  // Give each bank of a block buffer at most one user per cycle
  a_buffer_fill_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fill_write || ((bank_read | bank_write) & (8'b11 << (2 * fill_write_buf))) == 8'd0 &&
                     !(drain_read && (drain_read_buf == fill_write_buf)));

  a_buffer_compute_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == 8'd0);

  a_buffer_drain_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !drain_read || ((bank_read | bank_write) & (8'b11 << (2 * drain_read_buf))) == 8'd0);

  // Count the lane seeds written for each context, two per write
  logic [7:0] seeds_written_reg[Contexts];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Contexts; i++) begin
        seeds_written_reg[i] <= 8'd0;
      end
    end else begin
      if (seed_write) begin
        seeds_written_reg[seed_write_ctx] <= seeds_written_reg[seed_write_ctx] + 8'd2;
      end
      if (seed_prep) begin
        seeds_written_reg[seed_prep_ctx] <= 8'd0;
      end
    end
  end

  // Read only lane seeds that are already written, lane b taking seed b >> shift
  a_lane_seed_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lane_valid || ({1'b0, 7'h7F >> lane_shift} < seeds_written_reg[lane_ctx]));

  // Attribute every cycle without butterfly work to one cause, first match wins
  typedef enum logic [3:0] {
    LossNoCommand,
    LossSeeds,
    LossPowers,
    LossWindow,
    LossFillGrant,
    LossFill,
    LossNoBuffer,
    LossDrainGrant,
    LossBarrier,
    LossLone,
    LossTail,
    Losses
  } loss_e;

  longint unsigned loss_count     [    Losses];
  longint unsigned busy_count;
  longint unsigned cycle_count;
  longint unsigned command_count;
  longint unsigned inverse_count;
  longint unsigned blocked_count;
  longint unsigned latency_sum;
  longint unsigned occupancy_count[Contexts+1];
  longint unsigned accept_cycle   [  Contexts];
  loss_e           loss;

  always_comb begin
    if (ctx_valid == 4'd0) begin
      loss = LossNoCommand;
    end else if (ready_valid && !ready_seeds) begin
      loss = LossSeeds;
    end else if (ready_valid && !ready_powers) begin
      loss = LossPowers;
    end else if (ready_valid) begin
      loss = LossWindow;
    end else if (fill_active && !spad_rd_req_ready) begin
      loss = LossFillGrant;
    end else if (fill_active) begin
      loss = LossFill;
    end else if (pick_found && !free_found) begin
      loss = LossNoBuffer;
    end else if ((ctx_barrier != 4'd0) && spad_wr_req_valid && !spad_wr_req_ready) begin
      loss = LossDrainGrant;
    end else if (ctx_barrier != 4'd0) begin
      loss = LossBarrier;
    end else if (slot_busy[!win_slot]) begin
      loss = LossLone;
    end else begin
      loss = LossTail;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Losses; i++) begin
        loss_count[i] <= 0;
      end
      busy_count <= 0;
      cycle_count <= 0;
      command_count <= 0;
      inverse_count <= 0;
      blocked_count <= 0;
      latency_sum <= 0;
      for (int i = 0; i <= Contexts; i++) begin
        occupancy_count[i] <= 0;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      occupancy_count[outstanding_reg] <= occupancy_count[outstanding_reg] + 1;
      if (cmd_valid && !cmd_ready) begin
        blocked_count <= blocked_count + 1;
      end
      if (cmd_fire) begin
        accept_cycle[tag_tail_reg] <= cycle_count;
      end
      if (done_valid) begin
        latency_sum <= latency_sum + cycle_count - accept_cycle[tag_head_reg];
      end
      if (issue_valid) begin
        busy_count <= busy_count + 1;
      end else begin
        loss_count[loss] <= loss_count[loss] + 1;
      end
      if (cmd_fire) begin
        command_count <= command_count + 1;
        inverse_count <= inverse_count + longint'(cmd_data[`GB_NTTC_DIR]);
      end
    end
  end

  // Print the loss table once the simulation ends
  final begin
    string names[Losses];
    names[LossNoCommand] = "no command queued";
    names[LossSeeds] = "ready block waits for twiddle seeds";
    names[LossPowers] = "ready block waits for first-window powers";
    names[LossWindow] = "ready block waits for its window";
    names[LossFillGrant] = "fill waits for scratchpad grants";
    names[LossFill] = "fill in progress";
    names[LossNoBuffer] = "fill waits for a free buffer";
    names[LossDrainGrant] = "barrier, drain waits for grants";
    names[LossBarrier] = "barrier between phase A and phase B";
    names[LossLone] = "lone block, other slot busy";
    names[LossTail] = "blocks of queued commands finishing";
    if (cycle_count != 0) begin
      $display("gb_ntt: %0d commands (%0d inverse), %0d busy of %0d cycles (%.1f %%)",
               command_count, inverse_count, busy_count, cycle_count,
               100.0 * real'(busy_count) / real'(cycle_count));
      $display("gb_ntt: command waits for a free context in %0d cycles, mean latency %0d cycles",
               blocked_count, latency_sum / ((command_count == 0) ? 1 : command_count));
      for (int i = 0; i <= Contexts; i++) begin
        $display("gb_ntt: %0d commands in flight in %0d cycles", i, occupancy_count[i]);
      end
      for (int i = 0; i < Losses; i++) begin
        $display("gb_ntt   lost %10d cycles (%5.1f %%): %s", loss_count[i],
                 100.0 * real'(loss_count[i]) / real'(cycle_count), names[i]);
      end
    end
  end

endmodule

bind gb_ntt gb_ntt_chk u_gb_ntt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .done_valid(done_valid),
    .done_tag(done_tag),
    .spad_rd_req_valid(spad_rd_req_valid),
    .spad_rd_req_ready(spad_rd_req_ready),
    .spad_rd_req_slot(spad_rd_req_slot),
    .spad_rd_rsp_valid(spad_rd_rsp_valid),
    .spad_wr_req_valid(spad_wr_req_valid),
    .spad_wr_req_ready(spad_wr_req_ready),
    .spad_wr_req_slot(spad_wr_req_slot),
    .spad_wr_req_wdata(spad_wr_req_wdata),
    .fill_write(fill_write),
    .fill_ctx(buf_ctx_reg[fill_buf_reg]),
    .fill_phase_b(fill_phase_b_reg),
    .fill_write_buf(fill_write_buf),
    .drain_ctx(drain_ctx),
    .drain_phase_b(buf_phase_b_reg[drain_buf_reg]),
    .drain_read(drain_read),
    .drain_read_buf(drain_read_buf),
    .bank_read(u_xpose.bank_read),
    .bank_write(u_xpose.bank_write),
    .issue_valid(tok_next[0]),
    .slot_busy(u_sched.slot_busy_reg),
    .win_slot(u_sched.win_slot_reg),
    .ctx_valid(u_ctx.ctx_valid_reg),
    .ready_valid(ready_pop_valid),
    .ready_seeds(ready_seeds),
    .seed_prep(u_twid.prep_valid && u_twid.prep_ready),
    .seed_prep_ctx(u_twid.prep_ctx),
    .seed_write(u_twid.seed_valid),
    .seed_write_ctx(u_twid.fill_ctx_reg),
    .lane_valid(tok_scalar[0]),
    .lane_ctx(tok_scalar[4:3]),
    .lane_shift(tok_scalar[18:16]),
    .ready_powers(lead_ready),
    .fill_active(fill_active_reg),
    .free_found(free_found),
    .pick_found(pick_found),
    .ctx_barrier({
      u_ctx.ctx_valid_reg[3] && (u_ctx.ctx_fill_stage_reg[3] == 2'd1) &&
          (u_ctx.ctx_drained_reg[3] < (6'd1 << (u_ctx.ctx_logn_reg[3] - 5'd12))),
      u_ctx.ctx_valid_reg[2] && (u_ctx.ctx_fill_stage_reg[2] == 2'd1) &&
          (u_ctx.ctx_drained_reg[2] < (6'd1 << (u_ctx.ctx_logn_reg[2] - 5'd12))),
      u_ctx.ctx_valid_reg[1] && (u_ctx.ctx_fill_stage_reg[1] == 2'd1) &&
          (u_ctx.ctx_drained_reg[1] < (6'd1 << (u_ctx.ctx_logn_reg[1] - 5'd12))),
      u_ctx.ctx_valid_reg[0] && (u_ctx.ctx_fill_stage_reg[0] == 2'd1) &&
          (u_ctx.ctx_drained_reg[0] < (6'd1 << (u_ctx.ctx_logn_reg[0] - 5'd12)))
    })
);
