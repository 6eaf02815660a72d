// Sequencer key inner product command generator
`include "gb_defs.vh"

module gb_seq_kmac_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   job_start,
    input  wire                   start,
    input  wire                   stop,
    input  wire                   rot,
    input  wire [ `GB_LOGN_W-1:0] logn,
    input  wire [            3:0] shift,
    input  wire [ `GB_SLOT_W-1:0] base,
    input  wire [`GB_BASIS_W-1:0] limbs,
    input  wire [            3:0] specials,
    input  wire [`GB_BASIS_W-1:0] alpha,
    input  wire [            2:0] digits,
    input  wire [`GB_BASIS_W-1:0] alpha_last,
    input  wire [            2:0] ring_mask,
    input  wire [            4:0] kb_mask,
    input  wire [            4:0] ka_mask,
    input  wire [            8:0] off_acc0,
    input  wire [            8:0] off_acc1,
    input  wire [            8:0] off_tr,
    input  wire [            8:0] off_kb,
    input  wire [            8:0] off_ka,
    input  wire [            8:0] off_x,
    input  wire                   const_ready,
    output wire                   lookup_req,
    output wire [`GB_BASIS_W-1:0] lookup_pos,
    input  wire                   lookup_grant,
    input  wire [           72:0] lookup_data,
    input  wire [  `GB_Q_MAX-1:0] in_ok,
    input  wire [            9:0] tr_ntt_done,
    input  wire [            9:0] kmac_done,
    input  wire [           31:0] kb_full,
    input  wire [           31:0] ka_full,
    input  wire [            7:0] x_full,
    output wire                   cmd_valid,
    output wire [  `GB_KMC_W-1:0] cmd_data,
    input  wire                   cmd_issue
);

  // Map a limb offset of the region to a line slot
  function [`GB_SLOT_W-1:0] slot_of;
    input [8:0] off;
    input [3:0] sh;
    input [`GB_SLOT_W-1:0] region;
    reg [`GB_SLOT_W-1:0] lines;
    begin
      lines   = {{(`GB_SLOT_W - 9) {1'b0}}, off} << sh;
      slot_of = region + lines;
    end
  endfunction

  reg  [            9:0] count_reg;
  reg  [            9:0] key_count_reg;
  reg  [            9:0] digit_first_reg;
  reg  [            9:0] tr_reg;

  reg                    s1_valid_reg;
  reg  [  `GB_KMC_W-1:0] s1_cmd_reg;
  reg                    s1_own_reg;
  reg  [`GB_BASIS_W-1:0] s1_pos_reg;
  reg  [            9:0] s1_th_reg;
  reg  [            9:0] s1_digit_reg;
  reg  [            2:0] s1_ring_reg;
  reg  [            4:0] s1_kb_reg;
  reg  [            4:0] s1_ka_reg;

  reg                    have_reg;
  reg                    held_reg;
  reg  [  `GB_KMC_W-1:0] cmd_reg;
  reg                    own_reg;
  reg  [`GB_BASIS_W-1:0] in_index_reg;
  reg  [            9:0] th_reg;
  reg  [            9:0] digit_th_reg;
  reg  [            2:0] ring_slot_reg;
  reg  [            4:0] kb_slot_reg;
  reg  [            4:0] ka_slot_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  wire [            2:0] walk_digit;
  wire                   walk_own;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   walk_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   walk_done;

  // The key b, key a and x rings run in key order across the passes of a job
  wire [            2:0] ring_slot = key_count_reg[2:0] & ring_mask;
  wire [            4:0] kb_slot = key_count_reg[4:0] & kb_mask;
  wire [            4:0] ka_slot = key_count_reg[4:0] & ka_mask;
  wire [            8:0] tr_off = off_tr + {6'd0, tr_reg[2:0] & ring_mask};
  // A rotation job reads sigma_k of the limb from the automorphism ring
  wire [            8:0] x_ring_off = off_x + {6'd0, ring_slot};
  wire [            8:0] x_off = rot ? x_ring_off : (walk_own ? {3'd0, walk_pos} : tr_off);
  wire                   build = const_ready && !have_reg && !s1_valid_reg && !stop && !walk_done;
  wire                   build_fire = build && lookup_grant;
  wire                   ready;

  gb_seq_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .step      (build_fire),
      .with_own  (1'b1),
      .limbs     (limbs),
      .specials  (specials),
      .alpha     (alpha),
      .digits    (digits),
      .alpha_last(alpha_last),
      .pos       (walk_pos),
      .digit     (walk_digit),
      .own       (walk_own),
      .digit_end (walk_end),
      .done      (walk_done)
  );

  assign lookup_req = build;
  assign lookup_pos = walk_pos;

  // Step the job-wide ring cursor
  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      key_count_reg <= 10'd0;
    end else if (build_fire) begin
      key_count_reg <= key_count_reg + 10'd1;
    end
  end

  // Step the cursor and latch the command shape
  always @(posedge clk) begin
    if (!rst_n || start) begin
      count_reg       <= 10'd0;
      digit_first_reg <= 10'd0;
      tr_reg          <= 10'd0;
      s1_valid_reg    <= 1'b0;
    end else begin
      s1_valid_reg <= build_fire;
      if (build_fire) begin
        s1_cmd_reg                    <= {`GB_KMC_W{1'b0}};
        s1_cmd_reg[`GB_KMC_TAG]       <= {CTX, !walk_own && !rot, kb_slot, ka_slot};
        s1_cmd_reg[`GB_KMC_FIRST]     <= (walk_digit == 3'd0);
        s1_cmd_reg[`GB_KMC_LOGN]      <= logn;
        s1_cmd_reg[`GB_KMC_X_SLOT]    <= slot_of(x_off, shift, base);
        s1_cmd_reg[`GB_KMC_KB_SLOT]   <= slot_of(off_kb + {4'd0, kb_slot}, shift, base);
        s1_cmd_reg[`GB_KMC_KA_SLOT]   <= slot_of(off_ka + {4'd0, ka_slot}, shift, base);
        s1_cmd_reg[`GB_KMC_ACC0_SLOT] <= slot_of(off_acc0 + {3'd0, walk_pos}, shift, base);
        s1_cmd_reg[`GB_KMC_ACC1_SLOT] <= slot_of(off_acc1 + {3'd0, walk_pos}, shift, base);
        s1_own_reg                    <= walk_own && !rot;
        s1_pos_reg                    <= walk_pos;
        s1_th_reg                     <= tr_reg + 10'd1;
        s1_ring_reg                   <= ring_slot;
        s1_kb_reg                     <= kb_slot;
        s1_ka_reg                     <= ka_slot;
        s1_digit_reg                  <= digit_first_reg;
        count_reg                     <= count_reg + 10'd1;
        if (walk_end) begin
          digit_first_reg <= count_reg + 10'd1;
        end
        if (!walk_own) begin
          tr_reg <= tr_reg + 10'd1;
        end
      end
    end
  end

  // Assemble the command with its constants
  always @(posedge clk) begin
    if (!rst_n || start) begin
      have_reg <= 1'b0;
      held_reg <= 1'b0;
    end else begin
      held_reg <= cmd_valid && !cmd_issue;
      if (s1_valid_reg) begin
        have_reg            <= 1'b1;
        cmd_reg             <= s1_cmd_reg;
        cmd_reg[`GB_KMC_Q]  <= lookup_data[35:0];
        cmd_reg[`GB_KMC_MU] <= lookup_data[72:36];
        own_reg             <= s1_own_reg;
        in_index_reg        <= s1_pos_reg;
        th_reg              <= s1_th_reg;
        digit_th_reg        <= s1_digit_reg;
        ring_slot_reg       <= s1_ring_reg;
        kb_slot_reg         <= s1_kb_reg;
        ka_slot_reg         <= s1_ka_reg;
      end else if (cmd_issue) begin
        have_reg <= 1'b0;
      end
    end
  end

  // Check the sources
  // Start a digit only after the previous digit's accumulations have completed, so that
  // no accumulator line is read while gb_kmac still writes it
  wire x_ok = rot ? x_full[ring_slot_reg] : own_reg ? in_ok[in_index_reg] : (tr_ntt_done >= th_reg);

  assign ready = x_ok &&
                 (kmac_done >= digit_th_reg) &&
                 kb_full[kb_slot_reg] && ka_full[ka_slot_reg];

  assign cmd_valid = have_reg && (held_reg || (ready && !stop));
  assign cmd_data = cmd_reg;

endmodule
