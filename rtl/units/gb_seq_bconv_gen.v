// Sequencer basis conversion command generator
`include "gb_defs.vh"

module gb_seq_bconv_gen #(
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
    input  wire [            2:0] pslot,
    input  wire                   pimage,
    input  wire [`GB_BASIS_W-1:0] limbs,
    input  wire [`GB_BASIS_W-1:0] level,
    input  wire [`GB_BASIS_W-1:0] nq,
    input  wire [            3:0] specials,
    input  wire [`GB_BASIS_W-1:0] alpha,
    input  wire [            2:0] digits,
    input  wire [`GB_BASIS_W-1:0] alpha_last,
    input  wire                   fused,
    input  wire [            2:0] ring_mask,
    input  wire [            3:0] ring_depth,
    input  wire [            8:0] off_pp,
    input  wire [            8:0] off_md,
    input  wire [            8:0] off_tr,
    input  wire [            8:0] off_keep,
    input  wire [`GB_BASIS_W-1:0] md_targets,
    input  wire                   const_ready,
    output wire                   lookup_req,
    output wire [`GB_BASIS_W-1:0] lookup_pos,
    input  wire                   lookup_grant,
    input  wire [           72:0] lookup_data,
    input  wire [            9:0] intt_up_done,
    input  wire [            9:0] ystep_up_done,
    input  wire [            9:0] md_intt_done,
    input  wire [            9:0] md_ystep_done,
    input  wire [            9:0] tr_use_done,
    output wire                   cmd_valid,
    output wire [  `GB_BCC_W-1:0] cmd_data,
    input  wire                   cmd_issue
);

  localparam [2:0] PH_SETUP_UP = 3'd0;
  localparam [2:0] PH_YSTEP_UP = 3'd1;
  localparam [2:0] PH_TARGET_UP = 3'd2;
  localparam [2:0] PH_SETUP_DN = 3'd3;
  localparam [2:0] PH_YSTEP_DN = 3'd4;
  localparam [2:0] PH_TARGET_DN = 3'd5;
  localparam [2:0] PH_END = 3'd6;

  localparam [3:0] KIND_SETUP = 4'd0;
  localparam [3:0] KIND_YSTEP_UP = 4'd1;
  localparam [3:0] KIND_TARGET = 4'd2;
  localparam [3:0] KIND_LAST_UP = 4'd3;
  localparam [3:0] KIND_YSTEP_DN = 4'd4;
  localparam [3:0] KIND_LAST_DN = 4'd5;

  localparam [1:0] COND_NONE = 2'd0;
  localparam [1:0] COND_Y = 2'd1;
  localparam [1:0] COND_T = 2'd2;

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
  reg [2:0] digit_reg;
  reg [`GB_BASIS_W-1:0] digit_base_reg;
  reg [`GB_BASIS_W-1:0] index_reg;
  reg pass_reg;
  reg [9:0] ring_reg;
  reg [9:0] ystep_total_reg;

  reg s1_valid_reg;
  reg [`GB_BCC_W-1:0] s1_cmd_reg;
  reg [1:0] s1_cond_reg;
  reg [9:0] s1_th_a_reg;
  reg [9:0] s1_th_b_reg;
  reg s1_dn_reg;

  reg have_reg;
  reg held_reg;
  reg [`GB_BCC_W-1:0] cmd_reg;
  reg [1:0] cond_reg;
  reg [9:0] th_a_reg;
  reg [9:0] th_b_reg;
  reg dn_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] walk_digit;
  wire walk_own;
  wire walk_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_end;

  reg [`GB_BASIS_W-1:0] pos;
  reg [`GB_BCC_W-1:0] shape;
  reg [3:0] kind;
  reg [1:0] cond;
  reg [9:0] th_a;
  reg [9:0] th_b;
  reg seg_end;
  reg [8:0] src_off;
  reg [8:0] dst_off;

  wire [`GB_BASIS_W-1:0] alpha_digit = (digit_reg == digits - 3'd1) ? alpha_last : alpha;
  wire [8:0] half_off = off_pp + (digit_reg[0] ? {3'd0, alpha} : 9'd0);
  wire [8:0] ring_off = off_tr + {6'd0, ring_reg[2:0] & ring_mask};
  wire [8:0] keep_off = off_keep + ring_reg[8:0];
  wire [3:0] md_sources = specials + {3'd0, fused};
  wire [`GB_BASIS_W-1:0] pos_basis = (pos < limbs) ? pos : (nq + (pos - limbs));
  wire build = const_ready && !have_reg && !s1_valid_reg && !stop && (phase_reg != PH_END);
  wire build_fire = build && lookup_grant;
  wire ready;

  gb_seq_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .step      (build_fire && (phase_reg == PH_TARGET_UP)),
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
    pos                   = index_reg;
    kind                  = KIND_SETUP;
    cond                  = COND_NONE;
    th_a                  = 10'd0;
    th_b                  = 10'd0;
    seg_end               = 1'b1;
    src_off               = 9'd0;
    dst_off               = 9'd0;
    shape                 = {`GB_BCC_W{1'b0}};
    shape[`GB_BCC_LOGN]   = logn;
    shape[`GB_BCC_PSLOT]  = pslot;
    shape[`GB_BCC_PIMAGE] = pimage;
    case (phase_reg)
      PH_SETUP_UP: begin
        shape[`GB_BCC_OP]        = `GB_BCOP_SETUP;
        shape[`GB_BCC_SRC_FIRST] = digit_base_reg;
        shape[`GB_BCC_SRC_COUNT] = alpha_digit[3:0];
      end
      PH_YSTEP_UP: begin
        pos                = digit_base_reg + index_reg;
        kind               = KIND_YSTEP_UP;
        cond               = COND_Y;
        th_a               = {4'd0, pos} + 10'd1;
        src_off            = half_off + {3'd0, index_reg};
        dst_off            = src_off;
        seg_end            = (index_reg == alpha_digit - 1'b1);
        shape[`GB_BCC_OP]  = `GB_BCOP_YSTEP;
        shape[`GB_BCC_POS] = index_reg[3:0];
      end
      PH_TARGET_UP: begin
        pos               = walk_pos;
        kind              = walk_end ? KIND_LAST_UP : KIND_TARGET;
        cond              = COND_T;
        th_a              = {4'd0, digit_base_reg} + {4'd0, alpha_digit};
        th_b              = ring_reg + 10'd1;
        src_off           = half_off;
        dst_off           = keep ? keep_off : ring_off;
        seg_end           = walk_end;
        shape[`GB_BCC_OP] = `GB_BCOP_TARGET;
      end
      PH_SETUP_DN: begin
        shape[`GB_BCC_OP]        = `GB_BCOP_SETUP;
        shape[`GB_BCC_SRC_FIRST] = nq;
        shape[`GB_BCC_SRC_COUNT] = specials;
        shape[`GB_BCC_EXTRA_EN]  = fused;
        shape[`GB_BCC_EXTRA_IDX] = level;
      end
      PH_YSTEP_DN: begin
        pos                = (index_reg[3:0] == specials) ? level : (limbs + index_reg);
        kind               = KIND_YSTEP_DN;
        cond               = COND_Y;
        th_a               = ystep_total_reg + {4'd0, index_reg} + 10'd1;
        src_off            = off_md + {3'd0, index_reg};
        dst_off            = src_off;
        seg_end            = (index_reg[3:0] == md_sources - 4'd1);
        shape[`GB_BCC_OP]  = `GB_BCOP_YSTEP;
        shape[`GB_BCC_POS] = index_reg[3:0];
      end
      PH_TARGET_DN: begin
        kind    = (index_reg == md_targets - 1'b1) ? KIND_LAST_DN : KIND_TARGET;
        cond    = COND_T;
        th_a    = ystep_total_reg + {6'd0, md_sources};
        th_b    = ring_reg + 10'd1;
        src_off = off_md;
        dst_off = ring_off;
        seg_end = (index_reg == md_targets - 1'b1);
        shape[`GB_BCC_OP] = `GB_BCOP_TARGET;
      end
      default: begin
        seg_end = 1'b1;
      end
    endcase
    shape[`GB_BCC_TGT] = pos_basis;
  end

  assign lookup_req = build;
  assign lookup_pos = pos;

  // Step the cursor and latch the command shape
  always @(posedge clk) begin
    if (!rst_n || start) begin
      phase_reg       <= skip_up ? PH_SETUP_DN : PH_SETUP_UP;
      digit_reg       <= 3'd0;
      digit_base_reg  <= {`GB_BASIS_W{1'b0}};
      index_reg       <= {`GB_BASIS_W{1'b0}};
      pass_reg        <= 1'b0;
      ring_reg        <= 10'd0;
      ystep_total_reg <= 10'd0;
      s1_valid_reg    <= 1'b0;
    end else begin
      s1_valid_reg <= build_fire;
      if (build_fire) begin
        s1_cmd_reg                   <= shape;
        s1_cmd_reg[`GB_BCC_TAG]      <= {CTX, kind, 1'b0, pos};
        s1_cmd_reg[`GB_BCC_SRC_SLOT] <= slot_of(src_off, shift, base);
        s1_cmd_reg[`GB_BCC_DST_SLOT] <= slot_of(dst_off, shift, base);
        s1_cond_reg                  <= cond;
        s1_th_a_reg                  <= th_a;
        s1_th_b_reg                  <= th_b;
        s1_dn_reg                    <= (phase_reg >= PH_SETUP_DN);
        if ((phase_reg == PH_TARGET_UP) || (phase_reg == PH_TARGET_DN)) begin
          ring_reg <= ring_reg + 10'd1;
        end
        index_reg <= seg_end ? {`GB_BASIS_W{1'b0}} : index_reg + 1'b1;
        if (seg_end) begin
          case (phase_reg)
            PH_SETUP_UP: phase_reg <= PH_YSTEP_UP;
            PH_YSTEP_UP: phase_reg <= PH_TARGET_UP;
            PH_TARGET_UP: begin
              if (digit_reg == digits - 3'd1) begin
                phase_reg <= PH_SETUP_DN;
              end else begin
                phase_reg      <= PH_SETUP_UP;
                digit_reg      <= digit_reg + 3'd1;
                digit_base_reg <= digit_base_reg + alpha;
              end
            end
            PH_SETUP_DN: phase_reg <= PH_YSTEP_DN;
            PH_YSTEP_DN: phase_reg <= PH_TARGET_DN;
            PH_TARGET_DN: begin
              ystep_total_reg <= ystep_total_reg + {6'd0, md_sources};
              if (pass_reg) begin
                phase_reg <= PH_END;
              end else begin
                phase_reg <= PH_SETUP_DN;
                pass_reg  <= 1'b1;
              end
            end
            default:     phase_reg <= PH_END;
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
      dn_reg   <= 1'b0;
    end else begin
      held_reg <= cmd_valid && !cmd_issue;
      if (s1_valid_reg) begin
        have_reg <= 1'b1;
        cmd_reg <= s1_cmd_reg;
        cmd_reg[`GB_BCC_Q]   <= (s1_cmd_reg[`GB_BCC_OP] == `GB_BCOP_SETUP) ? 36'd0 :
                                                                              lookup_data[35:0];
        cmd_reg[`GB_BCC_MU]  <= (s1_cmd_reg[`GB_BCC_OP] == `GB_BCOP_SETUP) ? 37'd0 :
                                                                              lookup_data[72:36];
        cond_reg <= s1_cond_reg;
        th_a_reg <= s1_th_a_reg;
        th_b_reg <= s1_th_b_reg;
        dn_reg <= s1_dn_reg;
      end else if (cmd_issue) begin
        have_reg <= 1'b0;
      end
    end
  end

  // Check the sources and the destination
  wire [9:0] y_done = dn_reg ? md_ystep_done : ystep_up_done;
  wire [9:0] y_src = dn_reg ? md_intt_done : intt_up_done;

  assign ready = (cond_reg == COND_NONE) ? 1'b1 :
                 (cond_reg == COND_Y) ? (y_src >= th_a_reg) :
                 ((y_done >= th_a_reg) && ((tr_use_done + {6'd0, ring_depth}) >= th_b_reg));

  assign cmd_valid = have_reg && (held_reg || (ready && !stop));
  assign cmd_data = cmd_reg;

endmodule
