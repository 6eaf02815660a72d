// Parameter slot control checker
`include "gb_defs.vh"

module gb_param_chk #(
    parameter integer QUEUES  = `GB_NUM_QUEUES,
    parameter integer QUEUE_W = 2,
    parameter integer SLOTS   = `GB_NUM_SLOTS,
    parameter integer SLOT_W  = 3,
    parameter integer REF_W   = `GB_REF_W,
    parameter integer GEN_W   = `GB_GEN_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic                load_valid,
    input logic                load_ready,
    input logic [ QUEUE_W-1:0] load_queue,
    input logic                abort_valid,
    input logic [ QUEUE_W-1:0] abort_queue,
    input logic                start_valid,
    input logic                start_ready,
    input logic [ QUEUE_W-1:0] start_queue,
    input logic                busy_reg,
    input logic                cancel_valid,
    input logic                fin_valid,
    input logic [`GB_ST_W-1:0] fin_status,
    input logic [ QUEUE_W-1:0] run_queue_reg,
    input logic [  SLOT_W-1:0] run_slot_reg,
    input logic                run_image_reg,
    input logic [  QUEUES-1:0] pend_valid_reg,
    input logic [   SLOTS-1:0] valid_reg,
    input logic [   SLOTS-1:0] active_reg,
    input logic                acq_valid,
    input logic [  SLOT_W-1:0] acq_slot,
    input logic                rel_valid,
    input logic [  SLOT_W-1:0] rel_slot,
    input logic                rel_image,
    input logic                load_done_valid,
    input logic [ QUEUE_W-1:0] load_done_queue,
    input logic [  SLOT_W-1:0] load_done_slot,
    input logic [`GB_ST_W-1:0] load_done_status,
    input logic [   GEN_W-1:0] load_done_gen,
    input logic [SLOTS*64-1:0] slot_state,
    input logic                load_idle,
    input logic                check_idle,
    input logic                img_req_valid,
    input logic                img_busy
);

  function automatic logic [REF_W-1:0] refs(input logic [SLOT_W-1:0] slot, input logic image);
    refs = slot_state[64*slot+(image?12 : 8)+:REF_W];
  endfunction

  function automatic logic [GEN_W-1:0] gen(input logic [SLOT_W-1:0] slot);
    gen = slot_state[64*slot+32+:GEN_W];
  endfunction

  wire               commit = busy_reg && fin_valid && (fin_status == `GB_ST_OK);

  // Follow every accepted load to its record, and the aborts that hit it
  logic [QUEUES-1:0] open_reg;
  logic [QUEUES-1:0] hit_reg;
  logic [QUEUES-1:0] hit_old_reg;
  logic [QUEUES-1:0] committed_reg;
  logic [       2:0] hit_age_reg                                                 [QUEUES];
  logic [QUEUES-1:0] run_cancelled_reg;
  logic [QUEUES-1:0] drain_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      hit_reg <= '0;
      hit_old_reg <= '0;
      committed_reg <= '0;
      run_cancelled_reg <= '0;
      drain_reg <= '0;
      for (int q = 0; q < QUEUES; q++) hit_age_reg[q] <= '0;
    end else begin
      hit_old_reg <= hit_reg;
      // Age an abort, except while its cancelled running load waits for the loader to stop
      for (int q = 0; q < QUEUES; q++) begin
        if (hit_reg[q] && !drain_reg[q]) hit_age_reg[q] <= hit_age_reg[q] + 1'b1;
      end
      // Follow a cancelled running load until the loader and checker are idle and its read has ended
      if (load_idle && check_idle && !img_busy) drain_reg <= '0;
      if (cancel_valid) begin
        run_cancelled_reg[run_queue_reg] <= 1'b1;
        drain_reg[run_queue_reg] <= 1'b1;
      end
      if (commit) committed_reg[run_queue_reg] <= 1'b1;
      if (load_done_valid) begin
        open_reg[load_done_queue] <= 1'b0;
        hit_reg[load_done_queue] <= 1'b0;
        hit_old_reg[load_done_queue] <= 1'b0;
        committed_reg[load_done_queue] <= 1'b0;
        run_cancelled_reg[load_done_queue] <= 1'b0;
        hit_age_reg[load_done_queue] <= '0;
      end
      if (abort_valid && ((open_reg[abort_queue]
                           && !(busy_reg && fin_valid && (run_queue_reg == abort_queue))
                           && !(load_done_valid && (load_done_queue == abort_queue)))
                          || (load_valid && load_ready && (load_queue == abort_queue)))) begin
        hit_reg[abort_queue] <= 1'b1;
      end
      if (load_valid && load_ready) open_reg[load_queue] <= 1'b1;
    end
  end

  // Check the loader handshake
  a_fin_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !fin_valid || busy_reg);

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !start_valid || !busy_reg);

  a_running_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_reg || pend_valid_reg[run_queue_reg]);

  a_one_load_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_valid && load_ready) || !pend_valid_reg[load_queue]);

  // Never write an image that has references or is active
  a_target_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_reg || (refs(
      run_slot_reg, run_image_reg
  ) == '0));

  a_target_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy_reg || !valid_reg[run_slot_reg] || (active_reg[run_slot_reg] != run_image_reg));

  // Never release a reference that is not counted
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_valid || (refs(
      rel_slot, rel_image
  ) != '0));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(acq_valid && valid_reg[acq_slot]) || (refs(
      acq_slot, active_reg[acq_slot]
  ) != '1));

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !start_valid || start_ready);

  // Finish every accepted load exactly once, from the loader or by an abort
  a_done_follows_fin :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || ($past(
      busy_reg && fin_valid
  ) ? (load_done_valid && (load_done_status == $past(
      fin_status
  ))) : (!load_done_valid || (load_done_status == `GB_ST_ABORTED))));

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) !load_done_valid || open_reg[load_done_queue]);

  a_running_open :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_reg || open_reg[run_queue_reg]);

  // Report an aborted load within four cycles, not counting the wait for a cancelled
  // running load to stop, and ABORTED only after an abort
  for (genvar gq = 0; gq < QUEUES; gq++) begin : g_abort
    a_abort_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) hit_age_reg[gq] < 3'd4);
  end

  a_aborted_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_ABORTED)) || hit_reg[load_done_queue]);

  // Never commit a cancelled load, nor start an aborted one
  a_aborted_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_ABORTED)) || !committed_reg[load_done_queue]);

  a_cancelled_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit || !hit_old_reg[run_queue_reg]);

  a_aborted_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) !start_valid || !hit_reg[start_queue]);

  a_cancel_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cancel_valid || (busy_reg && !fin_valid && hit_reg[run_queue_reg]));

  // Leave the loader idle after a cancel until the next start
  a_cancel_frees :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |=> !busy_reg);

  // Withdraw the image request at a cancel
  a_cancel_withdraws :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |=> !img_req_valid);

  // Keep the loader busy while its image read is in progress
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !img_busy || !load_idle);

  // Report a cancelled running load only after the loader and checker have stopped and its read has ended
  a_aborted_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_ABORTED) && run_cancelled_reg[load_done_queue])
      || !drain_reg[load_done_queue]);

  // Cancel a load during its image read and in the cycle of its request
  c_cancel_reading :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid && img_busy);

  c_cancel_request :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid && img_req_valid);

  // Keep the active image and generation of an aborted load's slot
  logic [SLOTS-1:0] past_valid_reg;
  logic [SLOTS-1:0] past_active_reg;
  logic [SLOTS*64-1:0] past_slot_state_reg;
  always_ff @(posedge clk) begin
    past_valid_reg <= valid_reg;
    past_active_reg <= active_reg;
    past_slot_state_reg <= slot_state;
  end

  function automatic logic [GEN_W-1:0] past_gen(input logic [SLOT_W-1:0] slot);
    past_gen = past_slot_state_reg[64*slot+32+:GEN_W];
  endfunction

  a_aborted_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_ABORTED))
      || ((gen(
      load_done_slot
  ) == load_done_gen) && (valid_reg[load_done_slot] == past_valid_reg[load_done_slot]) &&
      (active_reg[load_done_slot] == past_active_reg[load_done_slot])));

  // Launch on the slot of the commit, in the same cycle
  c_acquire_at_commit :
  cover property (@(posedge clk) disable iff (!rst_n) acq_valid && commit && (acq_slot == run_slot_reg));

  // Make a committed load the active image with the next generation
  a_commit_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_OK))
      || (valid_reg[load_done_slot] && (active_reg[load_done_slot] == $past(
      run_image_reg
  ))));

  a_commit_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status == `GB_ST_OK))
      || ((gen(
      load_done_slot
  ) == load_done_gen) && (load_done_gen == $past(
      gen(run_slot_reg)
  ) + 1'b1)));

  // Compare against the same slot one cycle earlier, since load_done_slot itself moves with the record
  a_failed_keeps_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_done_valid && (load_done_status != `GB_ST_OK))
      || (gen(
      load_done_slot
  ) == past_gen(
      load_done_slot
  )));

endmodule

bind gb_param gb_param_chk u_gb_param_chk (
    .clk(clk),
    .rst_n(rst_n),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_queue(load_queue),
    .abort_valid(abort_valid),
    .abort_queue(abort_queue),
    .start_valid(start_valid),
    .start_ready(u_ctrl.start_ready),
    .start_queue(start_queue),
    .busy_reg(u_ctrl.busy_reg),
    .cancel_valid(cancel),
    .fin_valid(fin_valid),
    .fin_status(fin_status),
    .run_queue_reg(u_ctrl.run_queue_reg),
    .run_slot_reg(u_ctrl.run_slot_reg),
    .run_image_reg(u_ctrl.run_image_reg),
    .pend_valid_reg(u_ctrl.pend_valid_reg),
    .valid_reg(u_ctrl.valid_reg),
    .active_reg(u_ctrl.active_reg),
    .acq_valid(acq_valid),
    .acq_slot(acq_slot),
    .rel_valid(rel_valid),
    .rel_slot(rel_slot),
    .rel_image(rel_image),
    .load_done_valid(load_done_valid),
    .load_done_queue(load_done_queue),
    .load_done_slot(load_done_slot),
    .load_done_status(load_done_status),
    .load_done_gen(load_done_gen),
    .slot_state(slot_state),
    .load_idle(load_idle),
    .check_idle(check_idle),
    .img_req_valid(img_req_valid),
    .img_busy(img_busy)
);
