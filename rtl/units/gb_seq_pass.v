// Sequencer rotation pass control
`include "gb_defs.vh"

module gb_seq_pass (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        grant,
    input  wire                        start,
    input  wire                        running,
    input  wire                        tail_step,
    input  wire                        prior_written,
    input  wire                        restart,
    input  wire                        two,
    input  wire                        keep,
    input  wire [                 3:0] rots,
    input  wire                        job_abort,
    input  wire                        any_error,
    input  wire [                 2:0] fail_pass,
    input  wire [                 9:0] kmac_done,
    input  wire [                 9:0] kmac_total,
    input  wire [                 9:0] comb_done,
    input  wire [     `GB_BASIS_W-1:0] md_targets,
    input  wire                        kb_pass_done,
    input  wire                        ka_pass_done,
    input  wire [`GB_BBASE_PAGE_W-1:0] key_info,
    input  wire [    `GB_GALOIS_W-1:0] galois_info,
    input  wire [  `GB_AXI_ADDR_W-1:0] dest,
    input  wire [  `GB_AXI_ADDR_W-1:0] stride,
    input  wire [                 8:0] off_acc0,
    input  wire [                 8:0] off_acc1,
    input  wire [                 8:0] off_pair,
    output reg  [                 2:0] kb_pass,
    output reg  [                 2:0] ka_pass,
    output reg  [                 2:0] front_pass,
    output reg  [                 2:0] back_pass,
    output reg  [                 2:0] tail_pass,
    output wire                        kb_start,
    output wire                        ka_start,
    output wire                        front_start,
    output wire                        back_start,
    output wire                        tail_start,
    output wire                        gen_start,
    output wire                        stop_kb,
    output wire                        stop_ka,
    output wire                        stop_front,
    output wire                        stop_back,
    output wire                        stop_tail,
    output wire                        stop_load,
    output wire                        front_ahead,
    output wire                        back_ahead,
    output wire                        tail_fail,
    output wire                        tail_open,
    output wire                        skip_up,
    output wire                        skip_up_front,
    output wire [                 9:0] kmac_done_back,
    output wire [                 9:0] comb_done_tail,
    output wire [                 8:0] off_front0,
    output wire [                 8:0] off_front1,
    output wire [                 8:0] off_back0,
    output wire [                 8:0] off_back1,
    output wire [                 8:0] off_tail0,
    output wire [                 8:0] off_tail1,
    output reg  [  `GB_AXI_ADDR_W-1:0] dest_pass,
    output reg  [  `GB_AXI_ADDR_W-1:0] bbase_pass,
    output reg  [    `GB_GALOIS_W-1:0] galois_front,
    output reg  [    `GB_GALOIS_W-1:0] galois_back
);

  reg kb_pulse_reg;
  reg ka_pulse_reg;
  reg front_pulse_reg;
  reg back_pulse_reg;
  reg tail_pulse_reg;

  assign kb_start = start || kb_pulse_reg;
  assign ka_start = start || ka_pulse_reg;
  assign front_start = start || front_pulse_reg;
  assign back_start = start || back_pulse_reg;
  assign tail_start = start || tail_pulse_reg;
  assign gen_start = front_start || back_start || tail_start;
  assign front_ahead = (front_pass != back_pass);
  assign back_ahead = (back_pass != tail_pass);

  // Stop the parts at or past the earliest failed pass
  wire kb_fail = any_error && (kb_pass >= fail_pass);
  wire ka_fail = any_error && (ka_pass >= fail_pass);
  wire front_fail = any_error && (front_pass >= fail_pass);
  wire back_fail = any_error && (back_pass >= fail_pass);
  assign tail_fail = any_error && (tail_pass >= fail_pass);

  assign stop_kb = !running || kb_start || job_abort || kb_fail;
  assign stop_ka = !running || ka_start || job_abort || ka_fail;
  assign stop_front = !running || front_start || job_abort || front_fail;
  assign stop_back = !running || back_start || job_abort || back_fail;
  assign stop_tail = !running || tail_start || job_abort || tail_fail;
  assign stop_load = !running || gen_start || job_abort || (any_error && (fail_pass == 3'd0));

  // Enter a pass only while no error has stopped it
  wire [3:0] fail_wide = {1'b0, fail_pass};
  wire kb_open = !any_error || (({1'b0, kb_pass} + 4'd1) < fail_wide);
  wire ka_open = !any_error || (({1'b0, ka_pass} + 4'd1) < fail_wide);
  wire front_open = !any_error || (({1'b0, front_pass} + 4'd1) < fail_wide);
  wire back_open = !any_error || (({1'b0, back_pass} + 4'd1) < fail_wide);
  assign tail_open = !any_error || (({1'b0, tail_pass} + 4'd1) < fail_wide);

  // Advance the parts of a job with two accumulator pairs
  wire [9:0] comb_total = {3'd0, md_targets, 1'b0};
  wire front_done = (kmac_done == kmac_total) && !front_start;
  wire back_done = (comb_done == comb_total) && !back_start;
  wire front_last = ({1'b0, front_pass} == rots - 4'd1);
  // The front reuses the pair of the pass before the tail's, so that pass must be written
  wire front_next = two && running && front_done && !front_ahead && (front_pass == tail_pass) &&
                    prior_written && !front_last && !job_abort && front_open;
  wire back_next = two && running && back_done && front_ahead && !back_ahead && !front_start &&
                   !job_abort && back_open;

  // The key streams move on once the last command of their pass has left
  wire kb_next = two && running && kb_pass_done && !kb_start &&
                 ({1'b0, kb_pass} != rots - 4'd1) && !job_abort && kb_open;
  wire ka_next = two && running && ka_pass_done && !ka_start &&
                 ({1'b0, ka_pass} != rots - 4'd1) && !job_abort && ka_open;

  assign kmac_done_back = front_ahead ? kmac_total : kmac_done;
  assign comb_done_tail = back_ahead ? comb_total : comb_done;
  assign skip_up = keep && (back_pass != 3'd0);
  assign skip_up_front = keep && (front_pass != 3'd0);

  // Select the accumulator pair of each part
  wire [8:0] off_pair1 = off_pair + off_acc1 - off_acc0;
  assign off_front0 = (two && front_pass[0]) ? off_pair : off_acc0;
  assign off_front1 = (two && front_pass[0]) ? off_pair1 : off_acc1;
  assign off_back0  = (two && back_pass[0]) ? off_pair : off_acc0;
  assign off_back1  = (two && back_pass[0]) ? off_pair1 : off_acc1;
  assign off_tail0  = (two && tail_pass[0]) ? off_pair : off_acc0;
  assign off_tail1  = (two && tail_pass[0]) ? off_pair1 : off_acc1;

  // Step the pass numbers
  // The key directory copy is read at the key b pass plus one and the Galois copy at the front
  // pass plus one, so both hold the next pass's entry when the part advances.
  always @(posedge clk) begin
    if (!rst_n) begin
      kb_pass         <= 3'd0;
      ka_pass         <= 3'd0;
      front_pass      <= 3'd0;
      back_pass       <= 3'd0;
      tail_pass       <= 3'd0;
      kb_pulse_reg    <= 1'b0;
      ka_pulse_reg    <= 1'b0;
      front_pulse_reg <= 1'b0;
      back_pulse_reg  <= 1'b0;
      tail_pulse_reg  <= 1'b0;
    end else begin
      kb_pulse_reg    <= 1'b0;
      ka_pulse_reg    <= 1'b0;
      front_pulse_reg <= 1'b0;
      back_pulse_reg  <= 1'b0;
      tail_pulse_reg  <= 1'b0;
      if (grant) begin
        kb_pass      <= 3'd0;
        ka_pass      <= 3'd0;
        front_pass   <= 3'd0;
        back_pass    <= 3'd0;
        tail_pass    <= 3'd0;
        dest_pass    <= dest;
        bbase_pass   <= {key_info, 12'h000};
        galois_front <= galois_info;
        galois_back  <= galois_info;
      end else if (restart) begin
        // One pair: every part restarts together once the units are idle
        kb_pass         <= kb_pass + 3'd1;
        ka_pass         <= ka_pass + 3'd1;
        front_pass      <= front_pass + 3'd1;
        back_pass       <= back_pass + 3'd1;
        tail_pass       <= tail_pass + 3'd1;
        dest_pass       <= dest_pass + stride;
        bbase_pass      <= {key_info, 12'h000};
        galois_front    <= galois_info;
        galois_back     <= galois_info;
        kb_pulse_reg    <= 1'b1;
        ka_pulse_reg    <= 1'b1;
        front_pulse_reg <= 1'b1;
        back_pulse_reg  <= 1'b1;
        tail_pulse_reg  <= 1'b1;
      end else begin
        if (kb_next) begin
          kb_pass      <= kb_pass + 3'd1;
          bbase_pass   <= {key_info, 12'h000};
          kb_pulse_reg <= 1'b1;
        end
        if (ka_next) begin
          ka_pass      <= ka_pass + 3'd1;
          ka_pulse_reg <= 1'b1;
        end
        if (front_next) begin
          front_pass      <= front_pass + 3'd1;
          galois_front    <= galois_info;
          front_pulse_reg <= 1'b1;
        end
        if (back_next) begin
          back_pass      <= back_pass + 3'd1;
          galois_back    <= galois_front;
          back_pulse_reg <= 1'b1;
        end
        if (tail_step) begin
          tail_pass      <= tail_pass + 3'd1;
          dest_pass      <= dest_pass + stride;
          tail_pulse_reg <= 1'b1;
        end
      end
    end
  end

endmodule
