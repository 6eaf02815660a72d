// Parameter slot control
`include "gb_defs.vh"

module gb_param_ctrl #(
    parameter integer QUEUES  = `GB_NUM_QUEUES,
    parameter integer QUEUE_W = 2,
    parameter integer SLOTS   = `GB_NUM_SLOTS,
    parameter integer SLOT_W  = 3,
    parameter integer REF_W   = `GB_REF_W,
    parameter integer GEN_W   = `GB_GEN_W
) (
    input  wire                clk,
    input  wire                rst_n,
    // Load requests, one per queue
    input  wire                load_valid,
    output wire                load_ready,
    input  wire [ QUEUE_W-1:0] load_queue,
    input  wire [  SLOT_W-1:0] load_slot,
    // Queue aborts
    input  wire                abort_valid,
    input  wire [ QUEUE_W-1:0] abort_queue,
    // Loader start and finish
    output wire                start_valid,
    output wire [ QUEUE_W-1:0] start_queue,
    output wire [  SLOT_W-1:0] start_slot,
    output wire                start_image,
    input  wire                start_ready,
    output wire                busy,
    output wire                cancel_valid,
    input  wire                fin_valid,
    input  wire [`GB_ST_W-1:0] fin_status,
    input  wire [        31:0] fin_detail,
    // Load completion
    output reg                 load_done_valid,
    output reg  [ QUEUE_W-1:0] load_done_queue,
    output reg  [`GB_ST_W-1:0] load_done_status,
    output reg  [        31:0] load_done_detail,
    output reg  [  SLOT_W-1:0] load_done_slot,
    output reg  [   GEN_W-1:0] load_done_gen,
    // References
    input  wire                acq_valid,
    input  wire [  SLOT_W-1:0] acq_slot,
    output reg                 acq_ok,
    output reg                 acq_image,
    output reg  [   GEN_W-1:0] acq_gen,
    input  wire                rel_valid,
    input  wire [  SLOT_W-1:0] rel_slot,
    input  wire                rel_image,
    // Slot state, 64 bits per slot
    output reg  [SLOTS*64-1:0] slot_state
);

  localparam integer StateW = 64;

  // Pending loads, one per queue
  reg [QUEUES-1:0] pend_valid_reg;
  reg [SLOT_W-1:0] pend_slot_reg[0:QUEUES-1];

  // Aborts seen, and cancelled loads waiting for their record
  reg [QUEUES-1:0] abort_hit_reg;
  reg [QUEUES-1:0] cancel_reg;

  // Running load, and a cancelled one whose loader has not yet stopped
  reg busy_reg;
  reg drain_reg;
  reg [QUEUE_W-1:0] run_queue_reg;
  reg [SLOT_W-1:0] run_slot_reg;
  reg run_image_reg;
  reg [QUEUE_W-1:0] rr_reg;

  // Slots
  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] active_reg;
  reg [GEN_W-1:0] gen_reg[0:SLOTS-1];
  reg [REF_W-1:0] ref0_reg[0:SLOTS-1];
  reg [REF_W-1:0] ref1_reg[0:SLOTS-1];

  wire fin_done = busy_reg && fin_valid;
  wire commit = fin_done && (fin_status == `GB_ST_OK);
  wire [GEN_W-1:0] run_gen = gen_reg[run_slot_reg];

  // Cancel the running load unless it finishes in this cycle
  wire run_cancel = busy_reg && abort_hit_reg[run_queue_reg] && !fin_valid;
  assign cancel_valid = run_cancel;

  // Pick the cancelled load to report next
  // A cancelled running load waits until its image read and checks have stopped.
  reg                   report_found;
  reg     [QUEUE_W-1:0] report_queue;
  integer               ci;
  always @(*) begin
    report_found = 1'b0;
    report_queue = {QUEUE_W{1'b0}};
    for (ci = QUEUES - 1; ci >= 0; ci = ci - 1) begin
      if (cancel_reg[ci] && !(drain_reg && (run_queue_reg == ci[QUEUE_W-1:0]))) begin
        report_found = 1'b1;
        report_queue = ci[QUEUE_W-1:0];
      end
    end
  end
  wire                 report_cancel = report_found && !fin_done;

  // Find loads whose target image is free
  reg     [QUEUES-1:0] startable;
  integer              qi;
  always @(*) begin
    for (qi = 0; qi < QUEUES; qi = qi + 1) begin
      startable[qi] = pend_valid_reg[qi] && !cancel_reg[qi] && !abort_hit_reg[qi] &&
          ((active_reg[pend_slot_reg[qi]] ? ref0_reg[pend_slot_reg[qi]] :
            ref1_reg[pend_slot_reg[qi]]) == {REF_W{1'b0}});
    end
  end

  // Pick one round robin
  reg                   pick_found;
  reg     [QUEUE_W-1:0] pick_queue;
  reg     [QUEUE_W-1:0] pick_index;
  integer               oi;
  always @(*) begin
    pick_found = 1'b0;
    pick_queue = rr_reg;
    for (oi = 0; oi < QUEUES; oi = oi + 1) begin
      pick_index = rr_reg + oi[QUEUE_W-1:0];
      if (!pick_found && startable[pick_index]) begin
        pick_found = 1'b1;
        pick_queue = pick_index;
      end
    end
  end

  assign start_valid = rst_n && !busy_reg && start_ready && pick_found;
  assign start_queue = pick_queue;
  assign start_slot = pend_slot_reg[pick_queue];
  assign start_image = !active_reg[pend_slot_reg[pick_queue]];
  assign busy = busy_reg;
  assign load_ready = rst_n && !pend_valid_reg[load_queue];

  // Track pending and running loads
  integer pi;
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {QUEUES{1'b0}};
      abort_hit_reg <= {QUEUES{1'b0}};
      cancel_reg <= {QUEUES{1'b0}};
      busy_reg <= 1'b0;
      drain_reg <= 1'b0;
      run_queue_reg <= {QUEUE_W{1'b0}};
      run_slot_reg <= {SLOT_W{1'b0}};
      run_image_reg <= 1'b0;
      rr_reg <= {QUEUE_W{1'b0}};
      for (pi = 0; pi < QUEUES; pi = pi + 1) begin
        pend_slot_reg[pi] <= {SLOT_W{1'b0}};
      end
    end else begin
      for (pi = 0; pi < QUEUES; pi = pi + 1) begin
        abort_hit_reg[pi] <= abort_valid && (abort_queue == pi[QUEUE_W-1:0]);
      end
      if (load_valid && load_ready) begin
        pend_valid_reg[load_queue] <= 1'b1;
        pend_slot_reg[load_queue]  <= load_slot;
      end

      // Mark aborted loads, parked or running, that have not finished
      for (pi = 0; pi < QUEUES; pi = pi + 1) begin
        if (abort_hit_reg[pi] && pend_valid_reg[pi]
            && !(fin_done && (run_queue_reg == pi[QUEUE_W-1:0]))) begin
          cancel_reg[pi] <= 1'b1;
        end
      end
      if (report_cancel) begin
        pend_valid_reg[report_queue] <= 1'b0;
        cancel_reg[report_queue] <= 1'b0;
      end
      if (run_cancel) busy_reg <= 1'b0;

      // Wait for the loader and checker to go idle in a cycle after the cancel
      if (run_cancel) drain_reg <= 1'b1;
      else if (start_ready) drain_reg <= 1'b0;

      if (start_valid) begin
        busy_reg <= 1'b1;
        run_queue_reg <= start_queue;
        run_slot_reg <= start_slot;
        run_image_reg <= start_image;
        rr_reg <= start_queue + 1'b1;
      end
      if (fin_done) begin
        busy_reg <= 1'b0;
        pend_valid_reg[run_queue_reg] <= 1'b0;
      end
    end
  end

  // Commit and count references
  integer si;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {SLOTS{1'b0}};
      active_reg <= {SLOTS{1'b0}};
      for (si = 0; si < SLOTS; si = si + 1) begin
        gen_reg[si]  <= {GEN_W{1'b0}};
        ref0_reg[si] <= {REF_W{1'b0}};
        ref1_reg[si] <= {REF_W{1'b0}};
      end
    end else begin
      for (si = 0; si < SLOTS; si = si + 1) begin
        ref0_reg[si] <= ref0_reg[si]
            + {{(REF_W - 1) {1'b0}}, acq_valid && (acq_slot == si[SLOT_W-1:0]) && valid_reg[si]
               && !active_reg[si]}
            - {{(REF_W - 1) {1'b0}}, rel_valid && (rel_slot == si[SLOT_W-1:0]) && !rel_image};
        ref1_reg[si] <= ref1_reg[si]
            + {{(REF_W - 1) {1'b0}}, acq_valid && (acq_slot == si[SLOT_W-1:0]) && valid_reg[si]
               && active_reg[si]}
            - {{(REF_W - 1) {1'b0}}, rel_valid && (rel_slot == si[SLOT_W-1:0]) && rel_image};
      end
      if (commit) begin
        valid_reg[run_slot_reg] <= 1'b1;
        active_reg[run_slot_reg] <= run_image_reg;
        gen_reg[run_slot_reg] <= run_gen + 1'b1;
      end
    end
  end

  // Answer acquires from the state before this cycle's commit
  always @(posedge clk) begin
    if (!rst_n) begin
      acq_ok <= 1'b0;
      acq_image <= 1'b0;
      acq_gen <= {GEN_W{1'b0}};
    end else begin
      acq_ok <= acq_valid && valid_reg[acq_slot];
      acq_image <= active_reg[acq_slot];
      acq_gen <= gen_reg[acq_slot];
    end
  end

  // Report load completion, a finish ahead of a cancel
  always @(posedge clk) begin
    if (!rst_n) begin
      load_done_valid <= 1'b0;
      load_done_queue <= {QUEUE_W{1'b0}};
      load_done_status <= {`GB_ST_W{1'b0}};
      load_done_detail <= 32'd0;
      load_done_slot <= {SLOT_W{1'b0}};
      load_done_gen <= {GEN_W{1'b0}};
    end else begin
      load_done_valid <= fin_done || report_cancel;
      if (fin_done) begin
        load_done_queue <= run_queue_reg;
        load_done_status <= fin_status;
        load_done_detail <= fin_detail;
        load_done_slot <= run_slot_reg;
        load_done_gen <= commit ? run_gen + 1'b1 : run_gen;
      end else begin
        load_done_queue <= report_queue;
        load_done_status <= `GB_ST_ABORTED;
        load_done_detail <= 32'd0;
        load_done_slot <= pend_slot_reg[report_queue];
        load_done_gen <= gen_reg[pend_slot_reg[report_queue]];
      end
    end
  end

  // Publish slot state
  reg [SLOTS-1:0] parked;
  integer ki, kq;
  always @(*) begin
    for (ki = 0; ki < SLOTS; ki = ki + 1) begin
      parked[ki] = 1'b0;
      for (kq = 0; kq < QUEUES; kq = kq + 1) begin
        if (pend_valid_reg[kq] && !cancel_reg[kq] && (pend_slot_reg[kq] == ki[SLOT_W-1:0])
            && !(busy_reg && (run_queue_reg == kq[QUEUE_W-1:0]))) begin
          parked[ki] = 1'b1;
        end
      end
    end
  end

  integer ti;
  always @(*) begin
    slot_state = {SLOTS * StateW{1'b0}};
    for (ti = 0; ti < SLOTS; ti = ti + 1) begin
      slot_state[ti*StateW+0] = valid_reg[ti];
      slot_state[ti*StateW+1] = active_reg[ti];
      slot_state[ti*StateW+2] = busy_reg && (run_slot_reg == ti[SLOT_W-1:0]);
      slot_state[ti*StateW+3] = parked[ti];
      slot_state[ti*StateW+8+:REF_W] = ref0_reg[ti];
      slot_state[ti*StateW+12+:REF_W] = ref1_reg[ti];
      slot_state[ti*StateW+32+:GEN_W] = gen_reg[ti];
    end
  end

endmodule
