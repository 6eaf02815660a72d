// Parameter unit cover points
`include "gb_defs.vh"

module gb_cov_param (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        load_valid,
    input logic                        load_ready,
    input logic [                 1:0] load_queue,
    input logic [                 2:0] load_slot,
    input logic                        load_done_valid,
    input logic [                 1:0] load_done_queue,
    input logic                        abort_valid,
    input logic [                 1:0] abort_queue,
    input logic                        acq_valid,
    input logic [                 2:0] acq_slot,
    input logic [`GB_NUM_SLOTS*64-1:0] slot_state
);

  localparam integer Queues = `GB_NUM_QUEUES;

  logic [Queues-1:0] pending_reg;
  logic [       2:0] pending_slot_reg[0:Queues-1];
  logic              acq_reg;
  logic [       2:0] acq_slot_reg;
  logic [      31:0] acq_gen_reg;

  // Follow each queue's load from its acceptance to its done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        if (load_valid && load_ready && (load_queue == 2'(q))) begin
          pending_reg[q]      <= 1'b1;
          pending_slot_reg[q] <= load_slot;
        end else if (load_done_valid && (load_done_queue == 2'(q))) begin
          pending_reg[q] <= 1'b0;
        end
      end
    end
  end

  // Remember a launch's slot and generation for the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_reg <= 1'b0;
    end else begin
      acq_reg      <= acq_valid;
      acq_slot_reg <= acq_slot;
      acq_gen_reg  <= slot_state[64*acq_slot+32+:32];
    end
  end

  wire [2:0] abort_slot = pending_slot_reg[abort_queue];
  wire abort_load = abort_valid && pending_reg[abort_queue];
  wire slot_running = slot_state[64*abort_slot+2];
  wire slot_parked = slot_state[64*abort_slot+3];
  wire any_parked = slot_state[64*0+3] || slot_state[64*1+3] || slot_state[64*2+3] ||
                    slot_state[64*3+3] || slot_state[64*4+3] || slot_state[64*5+3] ||
                    slot_state[64*6+3] || slot_state[64*7+3];

  // Abort of a parked and of a loading parameter load
  c_abort_parked_load :
  cover property (@(posedge clk) disable iff (!rst_n) abort_load && slot_parked && !slot_running);
  c_abort_loading_load :
  cover property (@(posedge clk) disable iff (!rst_n) abort_load && slot_running && !slot_parked);

  // A load parked behind references
  c_load_parked :
  cover property (@(posedge clk) disable iff (!rst_n) any_parked);

  // Commit in the cycle of a launch on its slot
  c_commit_race :
  cover property (@(posedge clk) disable iff (!rst_n)
    acq_reg && (slot_state[64*acq_slot_reg+32+:32] != acq_gen_reg));

endmodule

bind gb_param gb_cov_param u_gb_cov_param (
    .clk            (clk),
    .rst_n          (rst_n),
    .load_valid     (load_valid),
    .load_ready     (load_ready),
    .load_queue     (load_queue),
    .load_slot      (load_slot),
    .load_done_valid(load_done_valid),
    .load_done_queue(load_done_queue),
    .abort_valid    (abort_valid),
    .abort_queue    (abort_queue),
    .acq_valid      (acq_valid),
    .acq_slot       (acq_slot),
    .slot_state     (slot_state)
);
