// NTT context table
`include "gb_defs.vh"

module gb_ntt_ctx (
    input  wire                    clk,
    input  wire                    rst_n,
    // Command port
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [  `GB_NTTC_W-1:0] cmd_data,
    output wire                    done_valid,
    output wire [   `GB_TAG_W-1:0] done_tag,
    // Twiddle seed requests in command order
    output wire                    prep_valid,
    input  wire                    prep_ready,
    output wire [             1:0] prep_ctx,
    output wire [  `GB_COEF_W-1:0] prep_root,
    output wire [  `GB_COEF_W-1:0] prep_q,
    output wire [    `GB_MU_W-1:0] prep_mu,
    output wire [  `GB_LOGN_W-1:0] prep_logn,
    input  wire                    prep_done_valid,
    input  wire [             1:0] prep_done_ctx,
    input  wire                    prep_early_valid,
    input  wire [             1:0] prep_early_ctx,
    // Oldest context with a block to fill
    input  wire                    fill_start,
    output reg                     pick_found,
    output reg  [             1:0] pick_ctx,
    output wire                    pick_pair,
    output wire                    pick_phase_b,
    output wire [             3:0] pick_index,
    output wire [  `GB_SLOT_W-1:0] pick_base,
    output wire [  `GB_LOGN_W-1:0] pick_logn,
    // Drained blocks
    input  wire                    drain_last_grant,
    input  wire [             1:0] drain_ctx,
    output wire [  `GB_SLOT_W-1:0] drain_dst,
    output wire [  `GB_LOGN_W-1:0] drain_logn,
    // Constants of the butterflies' context
    input  wire [             1:0] bfly_ctx,
    output wire [  `GB_COEF_W-1:0] bfly_q,
    output wire [    `GB_MU_W-1:0] bfly_mu,
    // Flags and ring degrees of every context
    output wire [             3:0] ctx_ready,
    output wire [             3:0] ctx_early,
    output wire [             3:0] ctx_inverse,
    output wire [4*`GB_LOGN_W-1:0] ctx_logn
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer TagW = `GB_TAG_W;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer LognW = `GB_LOGN_W;
  localparam integer Contexts = 4;

  // Fill stages of a context
  localparam [1:0] FillFirst = 2'd0;
  localparam [1:0] FillSecond = 2'd1;
  localparam [1:0] FillDone = 2'd2;

  localparam [LognW-1:0] LognBlock = 5'd12;
  localparam [LognW-1:0] LognPair = 5'd13;

  reg     [Contexts-1:0] ctx_valid_reg;
  reg     [Contexts-1:0] ctx_prep_sent_reg;
  reg     [Contexts-1:0] ctx_ready_reg;
  reg     [Contexts-1:0] ctx_early_reg;
  reg     [    TagW-1:0] ctx_tag_reg       [0:Contexts-1];
  reg     [Contexts-1:0] ctx_inverse_reg;
  reg     [   LognW-1:0] ctx_logn_reg      [0:Contexts-1];
  reg     [   SlotW-1:0] ctx_src_reg       [0:Contexts-1];
  reg     [   SlotW-1:0] ctx_dst_reg       [0:Contexts-1];
  reg     [   CoefW-1:0] ctx_q_reg         [0:Contexts-1];
  reg     [     MuW-1:0] ctx_mu_reg        [0:Contexts-1];
  reg     [   CoefW-1:0] ctx_root_reg      [0:Contexts-1];
  reg     [         1:0] ctx_fill_stage_reg[0:Contexts-1];
  reg     [         3:0] ctx_fill_index_reg[0:Contexts-1];
  reg     [         5:0] ctx_drained_reg   [0:Contexts-1];
  reg     [         1:0] head_reg;
  reg     [         1:0] tail_reg;
  reg     [         1:0] prep_ptr_reg;
  reg                    done_valid_reg;
  reg     [    TagW-1:0] done_tag_reg;

  wire                   cmd_fire;
  wire                   head_done;
  wire    [         4:0] pick_last_index;
  reg     [         1:0] scan_ctx;

  integer                c;
  integer                ctx_scan;
  genvar k;

  // Number of blocks of 4,096 coefficients in a row or column phase
  function [4:0] phase_blocks;
    input [LognW-1:0] logn;
    begin
      phase_blocks = 5'd1 << (logn - LognBlock);
    end
  endfunction

  // Total blocks of one limb
  function [5:0] limb_blocks;
    input [LognW-1:0] logn;
    begin
      limb_blocks = (logn == LognBlock) ?
          6'd1 : ((logn == LognPair) ? 6'd2 : {phase_blocks(logn), 1'b0});
    end
  endfunction

  // Accept commands into the context ring
  assign cmd_ready = !ctx_valid_reg[tail_reg];
  assign cmd_fire = cmd_valid && cmd_ready;
  assign head_done = ctx_valid_reg[head_reg] && (ctx_drained_reg[head_reg] == limb_blocks(
      ctx_logn_reg[head_reg]
  ));

  // Start twiddle seeds in command order
  assign prep_valid = ctx_valid_reg[prep_ptr_reg] && !ctx_prep_sent_reg[prep_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= {Contexts{1'b0}};
      ctx_prep_sent_reg <= {Contexts{1'b0}};
      ctx_ready_reg <= {Contexts{1'b0}};
      ctx_early_reg <= {Contexts{1'b0}};
      head_reg <= 2'd0;
      tail_reg <= 2'd0;
      prep_ptr_reg <= 2'd0;
      done_valid_reg <= 1'b0;
      done_tag_reg <= {TagW{1'b0}};
      for (c = 0; c < Contexts; c = c + 1) begin
        ctx_fill_stage_reg[c] <= FillDone;
        ctx_fill_index_reg[c] <= 4'd0;
        ctx_drained_reg[c] <= 6'd0;
      end
    end else begin
      done_valid_reg <= 1'b0;
      if (cmd_fire) begin
        ctx_valid_reg[tail_reg] <= 1'b1;
        ctx_prep_sent_reg[tail_reg] <= 1'b0;
        ctx_ready_reg[tail_reg] <= 1'b0;
        ctx_early_reg[tail_reg] <= 1'b0;
        ctx_fill_stage_reg[tail_reg] <= FillFirst;
        ctx_fill_index_reg[tail_reg] <= 4'd0;
        ctx_drained_reg[tail_reg] <= 6'd0;
        tail_reg <= tail_reg + 2'd1;
      end
      if (prep_valid && prep_ready) begin
        ctx_prep_sent_reg[prep_ptr_reg] <= 1'b1;
        prep_ptr_reg <= prep_ptr_reg + 2'd1;
      end
      if (prep_done_valid) begin
        ctx_ready_reg[prep_done_ctx] <= 1'b1;
      end
      if (prep_early_valid) begin
        ctx_early_reg[prep_early_ctx] <= 1'b1;
      end
      if (head_done) begin
        ctx_valid_reg[head_reg] <= 1'b0;
        done_valid_reg <= 1'b1;
        done_tag_reg <= ctx_tag_reg[head_reg];
        head_reg <= head_reg + 2'd1;
      end
      if (fill_start && pick_pair) begin
        ctx_fill_stage_reg[pick_ctx] <= FillDone;
      end else if (fill_start) begin
        if ({1'b0, ctx_fill_index_reg[pick_ctx]} == pick_last_index) begin
          ctx_fill_index_reg[pick_ctx] <= 4'd0;
          ctx_fill_stage_reg[pick_ctx] <= ((ctx_logn_reg[pick_ctx] == LognBlock) ||
                                           (ctx_fill_stage_reg[pick_ctx] == FillSecond)) ?
                                          FillDone : FillSecond;
        end else begin
          ctx_fill_index_reg[pick_ctx] <= ctx_fill_index_reg[pick_ctx] + 4'd1;
        end
      end
      if (drain_last_grant) begin
        ctx_drained_reg[drain_ctx] <= ctx_drained_reg[drain_ctx] + 6'd1;
      end
    end
  end

  // Capture the command fields
  always @(posedge clk) begin
    if (cmd_fire) begin
      ctx_tag_reg[tail_reg] <= cmd_data[`GB_NTTC_TAG];
      ctx_inverse_reg[tail_reg] <= cmd_data[`GB_NTTC_DIR];
      ctx_logn_reg[tail_reg] <= cmd_data[`GB_NTTC_LOGN];
      ctx_src_reg[tail_reg] <= cmd_data[`GB_NTTC_SRC];
      ctx_dst_reg[tail_reg] <= cmd_data[`GB_NTTC_DST];
      ctx_q_reg[tail_reg] <= cmd_data[`GB_NTTC_Q];
      ctx_mu_reg[tail_reg] <= cmd_data[`GB_NTTC_MU];
      ctx_root_reg[tail_reg] <= cmd_data[`GB_NTTC_ROOT];
    end
  end

  assign done_valid = done_valid_reg;
  assign done_tag = done_tag_reg;

  assign prep_ctx = prep_ptr_reg;
  assign prep_root = ctx_root_reg[prep_ptr_reg];
  assign prep_q = ctx_q_reg[prep_ptr_reg];
  assign prep_mu = ctx_mu_reg[prep_ptr_reg];
  assign prep_logn = ctx_logn_reg[prep_ptr_reg];

  // Find the oldest context with a block to fill
  always @(*) begin
    pick_found = 1'b0;
    pick_ctx   = 2'd0;
    scan_ctx   = 2'd0;
    for (ctx_scan = Contexts - 1; ctx_scan >= 0; ctx_scan = ctx_scan - 1) begin
      scan_ctx = head_reg + ctx_scan[1:0];
      if (ctx_valid_reg[scan_ctx] && (ctx_fill_stage_reg[scan_ctx] != FillDone) &&
          ((ctx_fill_stage_reg[scan_ctx] == FillFirst) ||
           (ctx_drained_reg[scan_ctx] >= {1'b0, phase_blocks(
              ctx_logn_reg[scan_ctx]
          )}))) begin
        pick_found = 1'b1;
        pick_ctx   = scan_ctx;
      end
    end
  end

  assign pick_last_index = phase_blocks(ctx_logn_reg[pick_ctx]) - 5'd1;
  // A limb of two blocks stays resident in two buffers through both phases
  assign pick_pair = (ctx_logn_reg[pick_ctx] == LognPair);
  assign pick_phase_b = (ctx_logn_reg[pick_ctx] == LognBlock) || pick_pair ||
                        (ctx_inverse_reg[pick_ctx] == (ctx_fill_stage_reg[pick_ctx] == FillFirst));
  assign pick_index = ctx_fill_index_reg[pick_ctx];
  assign pick_base = (ctx_fill_stage_reg[pick_ctx] == FillFirst) ? ctx_src_reg[pick_ctx] :
                                                                   ctx_dst_reg[pick_ctx];
  assign pick_logn = ctx_logn_reg[pick_ctx];

  // Look up the constants of the drain and the butterflies
  assign drain_dst = ctx_dst_reg[drain_ctx];
  assign drain_logn = ctx_logn_reg[drain_ctx];
  assign bfly_q = ctx_q_reg[bfly_ctx];
  assign bfly_mu = ctx_mu_reg[bfly_ctx];

  // Flatten the table for the schedulers
  assign ctx_ready = ctx_ready_reg;
  assign ctx_early = ctx_early_reg;
  assign ctx_inverse = ctx_inverse_reg;

  generate
    for (k = 0; k < Contexts; k = k + 1) begin : g_flat_ctx
      assign ctx_logn[LognW*k+:LognW] = ctx_logn_reg[k];
    end
  endgenerate

endmodule
