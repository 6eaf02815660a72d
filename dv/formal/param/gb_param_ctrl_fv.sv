// Parameter slot control proof harness
`include "gb_defs.vh"

module gb_param_ctrl_fv (
    input logic                clk,
    input logic                rst_n,
    input logic                load_valid,
    input logic                load_queue,
    input logic                load_slot,
    input logic                abort_valid,
    input logic                abort_queue,
    input logic                drain_end,
    input logic                run_idle,
    input logic                fin_valid,
    input logic [`GB_ST_W-1:0] fin_status,
    input logic [        31:0] fin_detail,
    input logic                acq_valid,
    input logic                acq_ctx,
    input logic                acq_slot,
    input logic                rel_valid,
    input logic                rel_ctx
);

  localparam integer Queues = 2;
  localparam integer Slots = 2;
  localparam integer RefW = 2;
  localparam integer GenW = 4;
  localparam integer Contexts = 2;

  localparam logic [1:0] CtxFree = 2'd0;
  localparam logic [1:0] CtxAcquiring = 2'd1;
  localparam logic [1:0] CtxHolding = 2'd2;

  logic                load_ready;
  logic                start_valid;
  logic                start_queue;
  logic                start_slot;
  logic                start_image;
  logic                start_ready;
  logic                busy;
  logic                cancel_valid;
  logic                load_done_valid;
  logic                load_done_queue;
  logic [`GB_ST_W-1:0] load_done_status;
  logic [        31:0] load_done_detail;
  logic                load_done_slot;
  logic [    GenW-1:0] load_done_gen;
  logic                acq_ok;
  logic                acq_image;
  logic [    GenW-1:0] acq_gen;
  logic [Slots*64-1:0] slot_state;

  // Job contexts that hold references
  logic [         1:0] ctx_state_reg    [0:Contexts-1];
  logic                ctx_slot_reg     [0:Contexts-1];
  logic                ctx_image_reg    [0:Contexts-1];
  logic [    GenW-1:0] ctx_gen_reg      [0:Contexts-1];

  gb_param_ctrl #(
      .QUEUES (Queues),
      .QUEUE_W(1),
      .SLOTS  (Slots),
      .SLOT_W (1),
      .REF_W  (RefW),
      .GEN_W  (GenW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_queue(load_queue),
      .load_slot(load_slot),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .start_valid(start_valid),
      .start_queue(start_queue),
      .start_slot(start_slot),
      .start_image(start_image),
      .start_ready(start_ready),
      .busy(busy),
      .cancel_valid(cancel_valid),
      .fin_valid(fin_valid),
      .fin_status(fin_status),
      .fin_detail(fin_detail),
      .load_done_valid(load_done_valid),
      .load_done_queue(load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(load_done_detail),
      .load_done_slot(load_done_slot),
      .load_done_gen(load_done_gen),
      .acq_valid(acq_valid),
      .acq_slot(acq_slot),
      .acq_ok(acq_ok),
      .acq_image(acq_image),
      .acq_gen(acq_gen),
      .rel_valid(rel_valid),
      .rel_slot(ctx_slot_reg[rel_ctx]),
      .rel_image(ctx_image_reg[rel_ctx]),
      .slot_state(slot_state)
  );

  // Loader: runs one load, finishes only while running, drains after a cancel. While it runs it
  // may look idle for a cycle, as between the read and the checks.
  logic loader_run_reg;
  logic loader_drain_reg;
  assign start_ready = loader_run_reg ? run_idle : !loader_drain_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loader_run_reg   <= 1'b0;
      loader_drain_reg <= 1'b0;
    end else begin
      if (start_valid) loader_run_reg <= 1'b1;
      if (fin_valid) loader_run_reg <= 1'b0;
      if (cancel_valid) begin
        loader_run_reg   <= 1'b0;
        loader_drain_reg <= 1'b1;
      end
      if (loader_drain_reg && drain_end) loader_drain_reg <= 1'b0;
    end
  end

  // Start in reset
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (!rst_n);


  // Image contents: generation written and whether a load is writing it
  logic [  GenW-1:0] img_gen_reg   [0:2*Slots-1];
  logic              img_dirty_reg [0:2*Slots-1];

  // Loads accepted and not yet done, aborted ones, and the running one
  logic [Queues-1:0] pend_reg;
  logic [Queues-1:0] hit_reg;
  logic [Queues-1:0] hit_old_reg;
  logic [       2:0] hit_age_reg   [ 0:Queues-1];
  logic [Queues-1:0] committed_reg;
  logic              pend_slot_reg [ 0:Queues-1];
  logic              fin_seen_reg;
  logic              fin_queue_reg;
  logic              run_queue_reg;
  logic              run_slot_reg;
  logic              run_image_reg;

  // Cancelled running loads, and those whose loader has not been seen idle since the cancel
  logic [Queues-1:0] run_cancelled_reg;
  logic [Queues-1:0] stop_wait_reg;

  // Slot state fields
  logic [ Slots-1:0] slot_valid;
  logic [ Slots-1:0] slot_active;
  logic [  GenW-1:0] slot_gen      [  0:Slots-1];
  logic [  RefW-1:0] slot_ref      [0:2*Slots-1];
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_valid[s] = slot_state[64*s+0];
      slot_active[s] = slot_state[64*s+1];
      slot_gen[s] = slot_state[64*s+32+:GenW];
      slot_ref[2*s] = slot_state[64*s+8+:RefW];
      slot_ref[2*s+1] = slot_state[64*s+12+:RefW];
    end
  end

  // Environment: acquire from a free context, release what a context holds
  always_comb begin
    if (rst_n && acq_valid) assume (ctx_state_reg[acq_ctx] == CtxFree);
    if (rst_n && rel_valid) assume (ctx_state_reg[rel_ctx] == CtxHolding);
    if (rst_n && fin_valid) assume (loader_run_reg);
    if (rst_n && fin_valid) assume (fin_status != `GB_ST_ABORTED);
    if (!rst_n) assume (!acq_valid && !rel_valid && !fin_valid && !load_valid && !abort_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        ctx_state_reg[c] <= CtxFree;
        ctx_slot_reg[c]  <= 1'b0;
        ctx_image_reg[c] <= 1'b0;
        ctx_gen_reg[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (ctx_state_reg[c] == CtxAcquiring) begin
          ctx_state_reg[c] <= acq_ok ? CtxHolding : CtxFree;
          ctx_image_reg[c] <= acq_image;
          ctx_gen_reg[c]   <= acq_gen;
        end
      end
      if (rel_valid) ctx_state_reg[rel_ctx] <= CtxFree;
      if (acq_valid) begin
        ctx_state_reg[acq_ctx] <= CtxAcquiring;
        ctx_slot_reg[acq_ctx]  <= acq_slot;
      end
    end
  end

  // Shadow the images, the pending loads and the running load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 * Slots; i++) begin
        img_gen_reg[i]   <= '0;
        img_dirty_reg[i] <= 1'b0;
      end
      pend_reg      <= '0;
      hit_reg       <= '0;
      hit_old_reg   <= '0;
      committed_reg <= '0;
      for (int q = 0; q < Queues; q++) hit_age_reg[q] <= '0;
      fin_seen_reg  <= 1'b0;
      fin_queue_reg <= 1'b0;
      for (int q = 0; q < Queues; q++) pend_slot_reg[q] <= 1'b0;
      run_queue_reg <= 1'b0;
      run_slot_reg  <= 1'b0;
      run_image_reg <= 1'b0;
      run_cancelled_reg <= '0;
      stop_wait_reg <= '0;
    end else begin
      fin_seen_reg  <= fin_valid;
      fin_queue_reg <= run_queue_reg;
      // Age an abort, except while its cancelled running load waits for the loader
      for (int q = 0; q < Queues; q++) begin
        hit_old_reg[q] <= hit_reg[q];
        if (hit_reg[q] && !stop_wait_reg[q]) hit_age_reg[q] <= hit_age_reg[q] + 1'b1;
      end
      if (start_ready) stop_wait_reg <= '0;
      if (cancel_valid) begin
        run_cancelled_reg[run_queue_reg] <= 1'b1;
        stop_wait_reg[run_queue_reg] <= 1'b1;
      end
      if (fin_valid && (fin_status == `GB_ST_OK)) committed_reg[run_queue_reg] <= 1'b1;

      if (load_done_valid) begin
        pend_reg[load_done_queue] <= 1'b0;
        hit_reg[load_done_queue] <= 1'b0;
        hit_old_reg[load_done_queue] <= 1'b0;
        hit_age_reg[load_done_queue] <= '0;
        committed_reg[load_done_queue] <= 1'b0;
        run_cancelled_reg[load_done_queue] <= 1'b0;
      end

      // An abort hits the queue's load unless that load finishes in the same cycle
      if (abort_valid && ((pend_reg[abort_queue] && !(fin_valid && (run_queue_reg == abort_queue))
                           && !(load_done_valid && (load_done_queue == abort_queue)))
                          || (load_valid && load_ready && (load_queue == abort_queue))))
        hit_reg[abort_queue] <= 1'b1;
      if (load_valid && load_ready) begin
        pend_reg[load_queue] <= 1'b1;
        pend_slot_reg[load_queue] <= load_slot;
      end
      if (start_valid) begin
        run_queue_reg <= start_queue;
        run_slot_reg <= start_slot;
        run_image_reg <= start_image;
        img_dirty_reg[{start_slot, start_image}] <= 1'b1;
      end
      if (fin_valid && (fin_status == `GB_ST_OK)) begin
        img_gen_reg[{run_slot_reg, run_image_reg}]   <= slot_gen[run_slot_reg] + 1'b1;
        img_dirty_reg[{run_slot_reg, run_image_reg}] <= 1'b0;
      end
    end
  end

  // Count the references that the contexts hold
  logic [RefW-1:0] held[0:2*Slots-1];
  always_comb begin
    for (int i = 0; i < 2 * Slots; i++) begin
      held[i] = '0;
      for (int c = 0; c < Contexts; c++) begin
        if (((ctx_state_reg[c] == CtxHolding) && ({ctx_slot_reg[c], ctx_image_reg[c]} == i)) ||
            ((ctx_state_reg[c] == CtxAcquiring) && acq_ok && ({ctx_slot_reg[c], acq_image} == i)))
          held[i] = held[i] + 1'b1;
      end
    end
  end

  logic past_rst_n_reg = 1'b0;
  always_ff @(posedge clk) past_rst_n_reg <= rst_n;

  always_comb begin
    if (rst_n && past_rst_n_reg) begin
      // Count every reference exactly, so a release never underflows
      for (int i = 0; i < 2 * Slots; i++) assert (slot_ref[i] == held[i]);
      if (rel_valid)
        a_no_underflow : assert (slot_ref[{ctx_slot_reg[rel_ctx], ctx_image_reg[rel_ctx]}] != '0);

      // Never write an image with references
      if (busy) begin
        a_target_unreferenced : assert (slot_ref[{run_slot_reg, run_image_reg}] == '0);
        a_target_inactive :
        assert (!slot_valid[run_slot_reg] || (slot_active[run_slot_reg] != run_image_reg));
      end

      // Keep what a holder sees: one generation, never rewritten
      for (int c = 0; c < Contexts; c++) begin
        if (ctx_state_reg[c] == CtxHolding) begin
          assert (!img_dirty_reg[{ctx_slot_reg[c], ctx_image_reg[c]}]);
          assert (img_gen_reg[{ctx_slot_reg[c], ctx_image_reg[c]}] == ctx_gen_reg[c]);
        end
      end

      // The active image is clean and carries the slot generation
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid[s]) begin
          assert (!img_dirty_reg[{s[0], slot_active[s]}]);
          assert (img_gen_reg[{s[0], slot_active[s]}] == slot_gen[s]);
        end
      end

      // Finish every accepted load exactly once, committed loads as active
      if (fin_valid) a_fin_pending : assert (pend_reg[run_queue_reg] && busy);
      if (start_valid) a_start_ready : assert (start_ready);
      if (load_done_valid) a_done_pending : assert (pend_reg[load_done_queue]);
      if (fin_seen_reg) a_done_fin : assert (load_done_valid && (load_done_queue == fin_queue_reg));
      if (load_done_valid && !fin_seen_reg)
        a_done_aborted : assert (load_done_status == `GB_ST_ABORTED);

      // Cancel an aborted load within a few cycles; it never commits
      for (int q = 0; q < Queues; q++) begin
        assert (hit_age_reg[q] < 3'd4);
        if (hit_reg[q]) assert (pend_reg[q]);
      end
      if (load_done_valid && (load_done_status == `GB_ST_ABORTED)) begin
        a_aborted_hit : assert (hit_reg[load_done_queue]);
        // Report a cancelled running load only after its loader was idle in a cycle after the cancel
        if (run_cancelled_reg[load_done_queue])
          a_aborted_after_stop : assert (!stop_wait_reg[load_done_queue]);
        a_aborted_uncommitted : assert (!committed_reg[load_done_queue]);
        a_aborted_gen : assert (load_done_gen == slot_gen[load_done_slot]);
      end
      if (fin_valid && (fin_status == `GB_ST_OK))
        a_cancelled_no_commit : assert (!hit_old_reg[run_queue_reg]);
      if (start_valid) a_aborted_no_start : assert (!hit_reg[start_queue]);
      if (cancel_valid) a_cancel_aborted : assert (hit_reg[run_queue_reg] && busy);
      if (load_done_valid && (load_done_status == `GB_ST_OK)) begin
        a_commit_active :
        assert (slot_valid[load_done_slot] && (slot_active[load_done_slot] == run_image_reg));
        a_commit_gen : assert (slot_gen[load_done_slot] == load_done_gen);
      end
      if (busy) a_running_pending : assert (pend_reg[run_queue_reg]);
      for (int q = 0; q < Queues; q++) begin
        if ((load_queue == q) && !(load_done_valid && (load_done_queue == q)))
          assert (load_ready == !pend_reg[q]);
      end

      // Start a free load whenever the loader is idle
      if (!busy && start_ready) begin
        for (int q = 0; q < Queues; q++) begin
          if (pend_reg[q] && !hit_reg[q] && !(load_done_valid && (load_done_queue == q))) begin
            assert (start_valid || (slot_ref[{pend_slot_reg[q], ~slot_active[pend_slot_reg[q]]}] != '0));
          end
        end
      end
    end
  end

endmodule
