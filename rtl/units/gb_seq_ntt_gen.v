// Sequencer NTT command generator
`include "gb_defs.vh"

module gb_seq_ntt_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   stop,
    input  wire                   keep,
    input  wire                   skip_up,
    input  wire [ `GB_LOGN_W-1:0] logn,
    input  wire [            3:0] shift,
    input  wire [ `GB_SLOT_W-1:0] base,
    input  wire [`GB_BASIS_W-1:0] limbs,
    input  wire [`GB_BASIS_W-1:0] level,
    input  wire [            3:0] specials,
    input  wire [`GB_BASIS_W-1:0] alpha,
    input  wire [            2:0] digits,
    input  wire [`GB_BASIS_W-1:0] alpha_last,
    input  wire                   fused,
    input  wire [            2:0] ring_mask,
    input  wire [            8:0] off_pp,
    input  wire [            8:0] off_acc0,
    input  wire [            8:0] off_acc1,
    input  wire [            8:0] off_md,
    input  wire [            8:0] off_tr,
    input  wire [            8:0] off_keep,
    input  wire [`GB_BASIS_W-1:0] md_targets,
    input  wire [            9:0] kmac_p_final,
    input  wire                   const_ready,
    output wire                   lookup_req,
    output wire [`GB_BASIS_W-1:0] lookup_pos,
    input  wire                   lookup_grant,
    input  wire [          144:0] lookup_data,
    input  wire [  `GB_Q_MAX-1:0] in_ok,
    input  wire [            2:0] bc_digit_done,
    input  wire [            9:0] tr_bc_done,
    input  wire [            9:0] kmac_done,
    input  wire [            1:0] md_pass_done,
    input  wire [            1:0] md_pre_done,
    output wire                   cmd_valid,
    output wire [ `GB_NTTC_W-1:0] cmd_data,
    input  wire                   cmd_issue
);

  localparam [2:0] PH_INTT_UP = 3'd0;
  localparam [2:0] PH_NTT_UP = 3'd1;
  localparam [2:0] PH_INTT_P = 3'd2;
  localparam [2:0] PH_INTT_X = 3'd3;
  localparam [2:0] PH_NTT_DN = 3'd4;
  localparam [2:0] PH_END = 3'd5;

  localparam [3:0] KIND_INTT_UP = 4'd0;
  localparam [3:0] KIND_NTT_T = 4'd1;
  localparam [3:0] KIND_INTT_MD = 4'd2;

  localparam [1:0] COND_IN = 2'd0;
  localparam [1:0] COND_TR = 2'd1;
  localparam [1:0] COND_P = 2'd2;
  localparam [1:0] COND_X = 2'd3;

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

  reg [2:0] phase_reg;
  reg [2:0] seg_digit_reg;
  reg [`GB_BASIS_W-1:0] seg_base_reg;
  reg [`GB_BASIS_W-1:0] index_reg;
  reg pass_reg;
  reg [9:0] ring_reg;

  reg s1_valid_reg;
  reg s1_dir_reg;
  reg [3:0] s1_kind_reg;
  reg [`GB_BASIS_W-1:0] s1_pos_reg;
  reg [`GB_SLOT_W-1:0] s1_src_reg;
  reg [`GB_SLOT_W-1:0] s1_dst_reg;
  reg [1:0] s1_cond_reg;
  reg [9:0] s1_th_a_reg;
  reg [1:0] s1_th_b_reg;

  reg have_reg;
  reg held_reg;
  reg [`GB_NTTC_W-1:0] cmd_reg;
  reg [1:0] cond_reg;
  reg [9:0] th_a_reg;
  reg [1:0] th_b_reg;
  reg [`GB_BASIS_W-1:0] in_index_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  wire [2:0] walk_digit;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire walk_own;
  wire walk_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_end;

  reg [`GB_BASIS_W-1:0] pos;
  reg [8:0] src_off;
  reg [8:0] dst_off;
  reg dir;
  reg [3:0] kind;
  reg [1:0] cond;
  reg [9:0] th_a;
  reg [1:0] th_b;
  reg seg_end;

  wire [8:0] acc_off = pass_reg ? off_acc1 : off_acc0;
  wire [8:0] ring_off = off_tr + {6'd0, ring_reg[2:0] & ring_mask};
  // Kept extended digits lie in target order after the rings
  wire [8:0] keep_off = off_keep + ring_reg[8:0];
  wire [`GB_BASIS_W-1:0] alpha_seg = (seg_digit_reg == digits - 3'd1) ? alpha_last : alpha;
  wire [8:0] half_off = off_pp + (seg_digit_reg[0] ? {3'd0, alpha} : 9'd0);
  wire build = const_ready && !have_reg && !s1_valid_reg && !stop && (phase_reg != PH_END);
  wire build_fire = build && lookup_grant;
  wire ready;

  gb_seq_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .step      (build_fire && (phase_reg == PH_NTT_UP)),
      .with_own  (1'b0),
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

  // Decode the cursor
  always @(*) begin
    pos     = index_reg;
    src_off = 9'd0;
    dst_off = 9'd0;
    dir     = `GB_DIR_NTT;
    kind    = KIND_NTT_T;
    cond    = COND_TR;
    th_a    = ring_reg + 10'd1;
    th_b    = 2'd0;
    seg_end = 1'b1;
    case (phase_reg)
      PH_INTT_UP: begin
        pos     = seg_base_reg + index_reg;
        src_off = {3'd0, pos};
        dst_off = half_off + {3'd0, index_reg};
        dir     = `GB_DIR_INTT;
        kind    = KIND_INTT_UP;
        cond    = COND_IN;
        th_a    = (seg_digit_reg >= 3'd2) ? {7'd0, seg_digit_reg - 3'd1} : 10'd0;
        seg_end = (index_reg == alpha_seg - 1'b1);
      end
      PH_NTT_UP: begin
        pos     = walk_pos;
        src_off = keep ? keep_off : ring_off;
        dst_off = src_off;
        seg_end = walk_end;
      end
      PH_INTT_P: begin
        pos     = limbs + {2'd0, index_reg[3:0]};
        src_off = acc_off + {3'd0, limbs} + {3'd0, index_reg};
        dst_off = off_md + {3'd0, index_reg};
        dir     = `GB_DIR_INTT;
        kind    = KIND_INTT_MD;
        cond    = COND_P;
        th_a    = kmac_p_final;
        th_b    = {1'b0, pass_reg};
        seg_end = (index_reg == {2'd0, specials} - 1'b1);
      end
      PH_INTT_X: begin
        pos     = level;
        src_off = off_md + {5'd0, specials};
        dst_off = src_off;
        dir     = `GB_DIR_INTT;
        kind    = KIND_INTT_MD;
        cond    = COND_X;
        th_a    = {8'd0, pass_reg ? 2'd2 : 2'd1};
      end
      PH_NTT_DN: begin
        src_off = ring_off;
        dst_off = ring_off;
        seg_end = (index_reg == md_targets - 1'b1);
      end
      default: begin
        seg_end = 1'b1;
      end
    endcase
  end

  assign lookup_req = build;
  assign lookup_pos = pos;

  // Step the cursor and latch the command shape
  always @(posedge clk) begin
    if (!rst_n || start) begin
      phase_reg     <= skip_up ? PH_INTT_P : PH_INTT_UP;
      seg_digit_reg <= 3'd0;
      seg_base_reg  <= {`GB_BASIS_W{1'b0}};
      index_reg     <= {`GB_BASIS_W{1'b0}};
      pass_reg      <= 1'b0;
      ring_reg      <= 10'd0;
      s1_valid_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= build_fire;
      if (build_fire) begin
        s1_dir_reg  <= dir;
        s1_kind_reg <= kind;
        s1_pos_reg  <= pos;
        s1_src_reg  <= slot_of(src_off, shift, base);
        s1_dst_reg  <= slot_of(dst_off, shift, base);
        s1_cond_reg <= cond;
        s1_th_a_reg <= th_a;
        s1_th_b_reg <= th_b;
        if ((phase_reg == PH_NTT_UP) || (phase_reg == PH_NTT_DN)) begin
          ring_reg <= ring_reg + 10'd1;
        end
        index_reg <= seg_end ? {`GB_BASIS_W{1'b0}} : index_reg + 1'b1;
        if (seg_end) begin
          case (phase_reg)
            PH_INTT_UP: begin
              if ((seg_digit_reg == 3'd0) && (digits != 3'd1)) begin
                seg_digit_reg <= 3'd1;
                seg_base_reg  <= alpha;
              end else begin
                phase_reg <= PH_NTT_UP;
              end
            end
            PH_NTT_UP: begin
              if ({1'b0, walk_digit} + 4'd2 <= {1'b0, digits} - 4'd1) begin
                phase_reg     <= PH_INTT_UP;
                seg_digit_reg <= seg_digit_reg + 3'd1;
                seg_base_reg  <= seg_base_reg + alpha;
              end else if (walk_digit == digits - 3'd1) begin
                phase_reg <= PH_INTT_P;
              end
            end
            PH_INTT_P: begin
              phase_reg <= fused ? PH_INTT_X : PH_NTT_DN;
            end
            PH_INTT_X: begin
              phase_reg <= PH_NTT_DN;
            end
            PH_NTT_DN: begin
              if (pass_reg) begin
                phase_reg <= PH_END;
              end else begin
                phase_reg <= PH_INTT_P;
                pass_reg  <= 1'b1;
              end
            end
            default: begin
              phase_reg <= PH_END;
            end
          endcase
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
        have_reg <= 1'b1;
        cmd_reg[`GB_NTTC_TAG] <= {CTX, s1_kind_reg, 1'b0, s1_pos_reg};
        cmd_reg[`GB_NTTC_DIR] <= s1_dir_reg;
        cmd_reg[`GB_NTTC_LOGN] <= logn;
        cmd_reg[`GB_NTTC_SRC] <= s1_src_reg;
        cmd_reg[`GB_NTTC_DST] <= s1_dst_reg;
        cmd_reg[`GB_NTTC_Q] <= lookup_data[35:0];
        cmd_reg[`GB_NTTC_MU] <= lookup_data[72:36];
        cmd_reg[`GB_NTTC_ROOT]        <= (s1_dir_reg == `GB_DIR_INTT) ? lookup_data[144:109] :
                                                                       lookup_data[108:73];
        cond_reg <= s1_cond_reg;
        th_a_reg <= s1_th_a_reg;
        th_b_reg <= s1_th_b_reg;
        in_index_reg <= s1_pos_reg;
      end else if (cmd_issue) begin
        have_reg <= 1'b0;
      end
    end
  end

  // Check the sources and the destination
  assign ready = (cond_reg == COND_IN) ? (in_ok[in_index_reg] &&
                                          ({7'd0, bc_digit_done} >= th_a_reg)) :
                 (cond_reg == COND_TR) ? (tr_bc_done >= th_a_reg) :
                 (cond_reg == COND_P) ? ((kmac_done >= th_a_reg) && (md_pass_done >= th_b_reg)) :
                 ({8'd0, md_pre_done} >= th_a_reg);

  assign cmd_valid = have_reg && (held_reg || (ready && !stop));
  assign cmd_data = cmd_reg;

endmodule
