// Sequencer automorphism command generator
`include "gb_defs.vh"

module gb_seq_auto_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    front_start,
    input  wire                    back_start,
    input  wire                    stop_front,
    input  wire                    stop_back,
    input  wire                    x_ahead,
    input  wire                    rot,
    input  wire                    keep,
    input  wire                    skip_up,
    input  wire [  `GB_LOGN_W-1:0] logn,
    input  wire [             3:0] shift,
    input  wire [  `GB_SLOT_W-1:0] base,
    input  wire [`GB_GALOIS_W-1:0] galois_x,
    input  wire [`GB_GALOIS_W-1:0] galois_c,
    input  wire [ `GB_BASIS_W-1:0] limbs,
    input  wire [             3:0] specials,
    input  wire [ `GB_BASIS_W-1:0] alpha,
    input  wire [             2:0] digits,
    input  wire [ `GB_BASIS_W-1:0] alpha_last,
    input  wire [             2:0] ring_mask,
    input  wire [             3:0] ring_depth,
    input  wire [             8:0] off_tr,
    input  wire [             8:0] off_c,
    input  wire [             8:0] off_x,
    input  wire [             8:0] off_ac,
    input  wire [             8:0] off_keep,
    input  wire [   `GB_Q_MAX-1:0] in_ok,
    input  wire [             9:0] tr_ntt_done,
    input  wire [             9:0] kmac_all,
    input  wire [             7:0] c_full,
    input  wire                    resident,
    input  wire [   `GB_Q_MAX-1:0] c0_ok,
    input  wire [             9:0] ac_use_done,
    output wire                    cmd_valid,
    output wire [   `GB_AUC_W-1:0] cmd_data,
    input  wire                    cmd_issue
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

  reg [9:0] x_reg;
  reg [9:0] tr_reg;
  reg [9:0] c_reg;
  reg c_done_reg;

  reg have_reg;
  reg held_reg;
  reg [`GB_AUC_W-1:0] cmd_reg;
  reg is_c_reg;
  reg own_reg;
  reg kept_reg;
  reg [`GB_BASIS_W-1:0] in_index_reg;
  reg [9:0] tr_th_reg;
  reg [9:0] free_th_reg;
  reg [2:0] c_slot_reg;
  reg [`GB_BASIS_W-1:0] c_index_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] walk_digit;
  wire walk_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_own;
  wire walk_done;

  wire [2:0] x_slot = x_reg[2:0] & ring_mask;
  wire [2:0] c_slot = c_reg[2:0] & ring_mask;
  // A resident c0 is read at its index in fetch order, in every pass
  wire [`GB_BASIS_W-1:0] c_index = c_reg[`GB_BASIS_W-1:0];
  wire [8:0] c_src = resident ? {3'd0, c_index} : {6'd0, c_slot};
  wire [8:0] tr_off = keep ? (off_keep + tr_reg[8:0]) : (off_tr + {6'd0, tr_reg[2:0] & ring_mask});
  wire [8:0] x_src = walk_own ? {3'd0, walk_pos} : tr_off;
  // The c limbs of a pass follow its own digit limbs. When the front runs a pass ahead they
  // go first, because the back of the pass behind waits for them.
  wire want_x = !walk_done && !stop_front;
  wire want_c = (walk_done || x_ahead) && !c_done_reg && !stop_back;
  wire pick_c = want_c && (x_ahead || !want_x);
  wire build = rot && !have_reg && (want_x || want_c);
  wire x_next = start || front_start;
  wire c_next = start || back_start;
  wire ready;

  gb_seq_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (x_next),
      .step      (build && !pick_c),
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

  // Walk the extended digits in key order, then the c0 ring in fetch order
  // The x ring is filled in key order across the passes of the job, like the key rings
  always @(posedge clk) begin
    if (!rst_n || start) begin
      x_reg <= 10'd0;
    end else if (build && !pick_c) begin
      x_reg <= x_reg + 10'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || x_next) begin
      tr_reg <= 10'd0;
    end else if (build && !pick_c && !walk_own) begin
      tr_reg <= tr_reg + 10'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || c_next) begin
      c_reg      <= 10'd0;
      c_done_reg <= 1'b0;
    end else if (build && pick_c) begin
      c_reg      <= c_reg + 10'd1;
      c_done_reg <= (c_reg[`GB_BASIS_W-1:0] == limbs - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      have_reg <= 1'b0;
      held_reg <= 1'b0;
    end else begin
      held_reg <= cmd_valid && !cmd_issue;
      if (cmd_issue) begin
        have_reg <= 1'b0;
      end
      if (build) begin
        have_reg              <= 1'b1;
        cmd_reg               <= {`GB_AUC_W{1'b0}};
        cmd_reg[`GB_AUC_LOGN] <= logn;
        is_c_reg              <= pick_c;
        own_reg               <= walk_own;
        kept_reg              <= skip_up;
        in_index_reg          <= walk_pos;
        tr_th_reg             <= tr_reg + 10'd1;
        c_slot_reg            <= c_slot;
        c_index_reg           <= c_index;
        if (!pick_c) begin
          cmd_reg[`GB_AUC_GALOIS]   <= galois_x;
          cmd_reg[`GB_AUC_TAG]      <= {CTX, 1'b0, !walk_own && !skip_up, 6'd0, x_slot};
          cmd_reg[`GB_AUC_SRC_SLOT] <= slot_of(x_src, shift, base);
          cmd_reg[`GB_AUC_DST_SLOT] <= slot_of(off_x + {6'd0, x_slot}, shift, base);
          free_th_reg               <= x_reg;
        end else begin
          cmd_reg[`GB_AUC_GALOIS]   <= galois_c;
          cmd_reg[`GB_AUC_TAG]      <= {CTX, 1'b1, 1'b0, 6'd0, c_slot};
          cmd_reg[`GB_AUC_SRC_SLOT] <= slot_of(off_c + c_src, shift, base);
          cmd_reg[`GB_AUC_DST_SLOT] <= slot_of(off_ac + {6'd0, c_slot}, shift, base);
          free_th_reg               <= c_reg;
        end
      end
    end
  end

  // Check the source and that the ring limb written is free
  wire x_src_ok = own_reg ? in_ok[in_index_reg] : (kept_reg || (tr_ntt_done >= tr_th_reg));
  wire [9:0] x_ahead_count = free_th_reg - kmac_all;
  wire x_free = (x_ahead_count < {6'd0, ring_depth});
  wire c_free = (ac_use_done + {6'd0, ring_depth}) > free_th_reg;

  wire c_src_ok = resident ? c0_ok[c_index_reg] : c_full[c_slot_reg];

  assign ready = is_c_reg ? (c_src_ok && c_free) : (x_src_ok && x_free);

  assign cmd_valid = have_reg && (held_reg || (ready && !(is_c_reg ? stop_back : stop_front)));
  assign cmd_data = cmd_reg;

endmodule
