// Sequencer key expansion command generator
`include "gb_defs.vh"

module gb_seq_kexp_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   job_start,
    input  wire                   start,
    input  wire                   stop,
    input  wire [ `GB_LOGN_W-1:0] logn,
    input  wire [            3:0] shift,
    input  wire [ `GB_SLOT_W-1:0] base,
    input  wire [            3:0] keyset,
    input  wire [`GB_BASIS_W-1:0] limbs,
    input  wire [            3:0] specials,
    input  wire [`GB_BASIS_W-1:0] alpha,
    input  wire [            2:0] digits,
    input  wire [`GB_BASIS_W-1:0] alpha_last,
    input  wire [            4:0] ka_mask,
    input  wire [            5:0] ka_depth,
    input  wire [            8:0] off_ka,
    input  wire                   const_ready,
    output wire                   lookup_req,
    output wire [`GB_BASIS_W-1:0] lookup_pos,
    input  wire                   lookup_grant,
    input  wire [           35:0] lookup_q,
    input  wire [          255:0] lookup_seed,
    input  wire [            9:0] kmac_all,
    output wire                   pass_done,
    output wire                   cmd_valid,
    output wire [  `GB_KXC_W-1:0] cmd_data,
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

  reg                    s1_valid_reg;
  reg  [  `GB_KXC_W-1:0] s1_cmd_reg;
  reg  [            9:0] s1_th_reg;

  reg                    have_reg;
  reg                    held_reg;
  reg  [  `GB_KXC_W-1:0] cmd_reg;
  reg  [            9:0] th_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  wire [            2:0] walk_digit;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   walk_own;
  wire                   walk_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   walk_done;

  wire [            4:0] ring_slot = count_reg[4:0] & ka_mask;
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

  // Count limbs across the passes of the job, because the ring is shared by them
  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      count_reg <= 10'd0;
    end else if (build_fire) begin
      count_reg <= count_reg + 10'd1;
    end
  end

  // Step the walker and latch the command shape
  always @(posedge clk) begin
    if (!rst_n || start) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= build_fire;
      if (build_fire) begin
        s1_cmd_reg                   <= {`GB_KXC_W{1'b0}};
        s1_cmd_reg[`GB_KXC_TAG]      <= {CTX, 6'd0, ring_slot};
        s1_cmd_reg[`GB_KXC_LOGN]     <= logn;
        s1_cmd_reg[`GB_KXC_KEYSET]   <= {4'd0, keyset};
        s1_cmd_reg[`GB_KXC_DIGIT]    <= {5'd0, walk_digit};
        s1_cmd_reg[`GB_KXC_DST_SLOT] <= slot_of(off_ka + {4'd0, ring_slot}, shift, base);
        s1_th_reg                    <= count_reg;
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
        have_reg              <= 1'b1;
        cmd_reg               <= s1_cmd_reg;
        cmd_reg[`GB_KXC_Q]    <= lookup_q;
        cmd_reg[`GB_KXC_SEED] <= lookup_seed;
        th_reg                <= s1_th_reg;
      end else if (cmd_issue) begin
        have_reg <= 1'b0;
      end
    end
  end

  // Start only into a free ring limb
  wire [9:0] ahead = th_reg - kmac_all;
  assign ready = (ahead < {4'd0, ka_depth});

  // The pass is handed over once its last command has left
  assign pass_done = walk_done && !s1_valid_reg && !have_reg;

  assign cmd_valid = have_reg && (held_reg || (ready && !stop));
  assign cmd_data = cmd_reg;

endmodule
