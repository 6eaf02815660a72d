// ModDown combine unit
`include "gb_defs.vh"

module gb_mdown #(
    parameter integer LANES = `GB_LINE_COEFS / 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cmd_valid,
    output wire                  cmd_ready,
    input  wire [ `GB_MDC_W-1:0] cmd_data,
    output wire                  done_valid,
    output wire [ `GB_TAG_W-1:0] done_tag,
    output wire                  spad_rd_req_valid,
    input  wire                  spad_rd_req_ready,
    output wire [`GB_SLOT_W-1:0] spad_rd_req_slot,
    input  wire                  spad_rd_rsp_valid,
    input  wire [`GB_LINE_W-1:0] spad_rd_rsp_data,
    output wire                  spad_wr_req_valid,
    input  wire                  spad_wr_req_ready,
    output wire [`GB_SLOT_W-1:0] spad_wr_req_slot,
    output wire [`GB_LINE_W-1:0] spad_wr_req_wdata
);

  localparam integer COEF_W = `GB_COEF_W;
  localparam integer MU_W = `GB_MU_W;
  localparam integer SLOT_W = `GB_SLOT_W;
  localparam integer TAG_W = `GB_TAG_W;
  localparam integer LAT = `GB_MODMUL_LAT;
  localparam integer STAGES = LAT + 3;
  localparam integer LINES_W = 9;
  localparam integer QUARTER_W = LANES * COEF_W;
  localparam integer LINE_QUARTER_W = `GB_LINE_W / 4;
  localparam integer LATE_DEPTH = 4;
  localparam integer LATE_ADDR_W = 2;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_ADDR_W = 3;
  localparam integer EARLY_GAP = 3;
  localparam integer TRIGGER_GAP = 4;
  localparam integer GROUP_LANES = 4;
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  // Read kinds, only the pre-step accumulator waits in a RAM
  localparam [1:0] KIND_LATE = 2'd0;
  localparam [1:0] KIND_ACC = 2'd1;
  localparam [1:0] KIND_CONV = 2'd2;
  localparam [1:0] KIND_C = 2'd3;

  localparam [1:0] PREP_IDLE = 2'd0;
  localparam [1:0] PREP_SCALE = 2'd1;
  localparam [1:0] PREP_READY = 2'd2;

  // Line context travelling with the trigger read
  localparam integer LINE_CTX_W = 1 + 1 + COEF_W + MU_W + 2 * COEF_W + SLOT_W + 1;
  localparam integer READ_CTL_W = 2 + 1 + LINE_CTX_W;
  localparam integer SIDE_W = 2 + 1 + LATE_ADDR_W + COEF_W + SLOT_W + 1;
  localparam integer OUT_ENTRY_W = OUT_ADDR_W + SLOT_W + 1;

  // Accepted command
  reg cmd_hold_valid_reg;
  reg [`GB_MDC_W-1:0] cmd_hold_reg;

  // Scalar preparation
  reg [1:0] prep_state_reg;
  reg prep_combine_reg;
  reg prep_use_c_reg;
  reg [TAG_W-1:0] prep_tag_reg;
  reg [LINES_W-1:0] prep_lines_reg;
  reg [COEF_W-1:0] prep_q_reg;
  reg [MU_W-1:0] prep_mu_reg;
  reg [SLOT_W-1:0] prep_acc_reg;
  reg [SLOT_W-1:0] prep_conv_reg;
  reg [SLOT_W-1:0] prep_c_reg;
  reg [SLOT_W-1:0] prep_dst_reg;
  reg [COEF_W-1:0] prep_s1_reg;
  reg [COEF_W-1:0] prep_s2_reg;

  // Read issue
  reg iss_active_reg;
  reg iss_combine_reg;
  reg iss_use_c_reg;
  reg [LINES_W-1:0] iss_lines_reg;
  reg [LINES_W-1:0] iss_line_reg;
  reg [1:0] iss_kind_reg;
  reg [COEF_W-1:0] iss_q_reg;
  reg [MU_W-1:0] iss_mu_reg;
  reg [SLOT_W-1:0] iss_acc_reg;
  reg [SLOT_W-1:0] iss_conv_reg;
  reg [SLOT_W-1:0] iss_c_reg;
  reg [SLOT_W-1:0] iss_dst_reg;
  reg [COEF_W-1:0] iss_s1_reg;
  reg [COEF_W-1:0] iss_s2_reg;
  reg [2:0] gap_reg;
  reg [OUT_ADDR_W:0] credit_used_reg;

  // Operand lines
  reg [`GB_LINE_W-1:0] acc_line_reg;
  reg [`GB_LINE_W-1:0] conv_line_reg;
  reg [`GB_LINE_W-1:0] c_line_reg;
  reg [LATE_ADDR_W-1:0] late_wr_ptr_reg;
  reg [LATE_ADDR_W-1:0] late_rd_ptr_reg;

  // Quarter issue
  reg comp_active_reg;
  reg [1:0] comp_quarter_reg;
  reg [LINE_CTX_W-1:0] comp_ctx_reg;
  reg [LATE_ADDR_W-1:0] comp_late_reg;
  reg [STAGES-1:0] side_valid_reg;
  reg [SIDE_W*STAGES-1:0] side_reg;
  reg [QUARTER_W-1:0] sel_acc_reg;
  reg [QUARTER_W-1:0] sel_conv_reg;
  reg [QUARTER_W-1:0] sel_c_reg;
  reg [COEF_W-1:0] sel_s1_reg;
  reg [COEF_W-1:0] sel_s2_reg;
  reg [COEF_W-1:0] sel_q_reg;
  reg [MU_W-1:0] sel_mu_reg;
  reg [COEF_W-1:0] op_q_reg;
  reg [MU_W-1:0] op_mu_reg;

  // Output lines
  reg [OUT_ADDR_W-1:0] out_row_reg;
  reg wr_valid_reg;
  reg [SLOT_W-1:0] wr_slot_reg;
  reg wr_last_reg;
  reg done_valid_reg;
  reg [TAG_W-1:0] done_tag_reg;

  // Command fields
  wire f_combine = (cmd_hold_reg[`GB_MDC_OP] == `GB_MDOP_COMBINE);
  wire f_fused = cmd_hold_reg[`GB_MDC_FUSED];
  wire [`GB_LOGN_W-1:0] f_logn = cmd_hold_reg[`GB_MDC_LOGN];
  wire [COEF_W-1:0] f_scale_a = cmd_hold_reg[`GB_MDC_SCALE_A];
  wire [COEF_W-1:0] f_scale_b = cmd_hold_reg[`GB_MDC_SCALE_B];

  // Completion queue
  wire cq_push_ready;
  // Completions follow the queue head, so its valid and count are not needed
  wire [TAG_W-1:0] cq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cq_head_valid;
  wire [2:0] cq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_grant = wr_valid_reg && spad_wr_req_ready;
  wire cq_pop = wr_grant && wr_last_reg;

  wire prep_start = cmd_hold_valid_reg && (prep_state_reg == PREP_IDLE);

  assign cmd_ready = rst_n && !cmd_hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_hold_valid_reg <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_hold_valid_reg <= 1'b1;
    end else if (prep_start) begin
      cmd_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_hold_reg <= cmd_data;
    end
  end

  // Multiply the fused combine scalars once per command
  wire scale_mul = prep_start && f_combine && f_fused;
  wire scale_valid;
  wire [COEF_W-1:0] scale_product;

  gb_modmul u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (scale_mul),
      .in_a     (f_scale_a),
      .in_b     (f_scale_b),
      .in_q     (cmd_hold_reg[`GB_MDC_Q]),
      .in_mu    (cmd_hold_reg[`GB_MDC_MU]),
      .out_valid(scale_valid),
      .out_r    (scale_product)
  );

  // Hand the prepared command to the read issuer
  wire rd_grant = spad_rd_req_valid && spad_rd_req_ready;
  wire rd_trigger = iss_combine_reg ? (iss_kind_reg == (iss_use_c_reg ? KIND_C : KIND_CONV))
                                    : (iss_use_c_reg ? (iss_kind_reg == KIND_C) : 1'b1);
  wire rd_last_line = (iss_line_reg == iss_lines_reg - 1'b1);
  wire rd_done = rd_grant && rd_trigger && rd_last_line;
  wire take = (prep_state_reg == PREP_READY) && cq_push_ready && (!iss_active_reg || rd_done);

  gb_fifo #(
      .WIDTH (TAG_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_cq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(cq_push_ready),
      .push_data (prep_tag_reg),
      .pop_valid (cq_head_valid),
      .pop_ready (cq_pop),
      .pop_data  (cq_head),
      .count     (cq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_state_reg <= PREP_IDLE;
    end else begin
      case (prep_state_reg)
        PREP_IDLE: begin
          if (prep_start) begin
            prep_state_reg <= scale_mul ? PREP_SCALE : PREP_READY;
          end
        end
        PREP_SCALE: begin
          if (scale_valid) begin
            prep_state_reg <= PREP_READY;
          end
        end
        PREP_READY: begin
          if (take) begin
            prep_state_reg <= PREP_IDLE;
          end
        end
        default: prep_state_reg <= PREP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (prep_start) begin
      prep_combine_reg <= f_combine;
      prep_use_c_reg <= cmd_hold_reg[`GB_MDC_USE_C];
      prep_tag_reg <= cmd_hold_reg[`GB_MDC_TAG];
      prep_lines_reg <= {{(LINES_W - 1) {1'b0}}, 1'b1} << (f_logn - `GB_LOGN_W'd8);
      prep_q_reg <= cmd_hold_reg[`GB_MDC_Q];
      prep_mu_reg <= cmd_hold_reg[`GB_MDC_MU];
      prep_acc_reg <= cmd_hold_reg[`GB_MDC_ACC_SLOT];
      prep_conv_reg <= cmd_hold_reg[`GB_MDC_CONV_SLOT];
      prep_c_reg <= cmd_hold_reg[`GB_MDC_C_SLOT];
      prep_dst_reg <= f_combine ? cmd_hold_reg[`GB_MDC_ACC_SLOT] : cmd_hold_reg[`GB_MDC_DST_SLOT];
      prep_s1_reg <= f_scale_a;
      prep_s2_reg <= (f_combine && f_fused) ? f_scale_b : {{(COEF_W - 1) {1'b0}}, 1'b1};
    end else if (scale_valid) begin
      prep_s1_reg <= scale_product;
    end
  end

  // Issue the reads of every line in kind order
  wire gap_ok = (gap_reg >= EARLY_GAP[2:0]);
  wire trigger_ok = (gap_reg >= TRIGGER_GAP[2:0]);
  wire credit_ok = (credit_used_reg < OUT_DEPTH[OUT_ADDR_W:0]);
  wire rd_early = (iss_kind_reg != KIND_LATE);
  wire rd_first_early = iss_combine_reg ? (iss_kind_reg == KIND_ACC) : (iss_kind_reg == KIND_C);
  wire read_ctl_ready;
  reg [SLOT_W-1:0] rd_base;
  reg [1:0] rd_next_kind;

  always @(*) begin
    case (iss_kind_reg)
      KIND_CONV: rd_base = iss_conv_reg;
      KIND_C:    rd_base = iss_c_reg;
      default:   rd_base = iss_acc_reg;
    endcase
  end

  always @(*) begin
    if (iss_combine_reg) begin
      rd_next_kind = rd_trigger ? KIND_ACC : iss_kind_reg + 2'd1;
    end else begin
      rd_next_kind = (rd_trigger || !iss_use_c_reg) ? KIND_LATE : KIND_C;
    end
  end

  assign spad_rd_req_valid = rst_n && iss_active_reg && read_ctl_ready
      && (!(rd_early && rd_first_early) || gap_ok) && (!rd_trigger || (trigger_ok && credit_ok));
  assign spad_rd_req_slot = rd_base + {{(SLOT_W - LINES_W) {1'b0}}, iss_line_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_active_reg <= 1'b0;
    end else if (take) begin
      iss_active_reg <= 1'b1;
    end else if (rd_done) begin
      iss_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      iss_combine_reg <= prep_combine_reg;
      iss_use_c_reg <= prep_use_c_reg;
      iss_lines_reg <= prep_lines_reg;
      iss_line_reg <= {LINES_W{1'b0}};
      iss_kind_reg <= prep_combine_reg ? KIND_ACC : KIND_LATE;
      iss_q_reg <= prep_q_reg;
      iss_mu_reg <= prep_mu_reg;
      iss_acc_reg <= prep_acc_reg;
      iss_conv_reg <= prep_conv_reg;
      iss_c_reg <= prep_c_reg;
      iss_dst_reg <= prep_dst_reg;
      iss_s1_reg <= prep_s1_reg;
      iss_s2_reg <= prep_s2_reg;
    end else if (rd_grant) begin
      iss_kind_reg <= rd_next_kind;
      if (rd_trigger) begin
        iss_line_reg <= iss_line_reg + 1'b1;
      end
    end
  end

  // Keep operand lines until the previous quarters have left them
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg <= TRIGGER_GAP[2:0];
    end else if (rd_grant && rd_trigger) begin
      gap_reg <= 3'd1;
    end else if (!trigger_ok) begin
      gap_reg <= gap_reg + 3'd1;
    end
  end

  // Reserve an output line per trigger read
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_used_reg <= {(OUT_ADDR_W + 1) {1'b0}};
    end else if (rd_grant && rd_trigger && !wr_grant) begin
      credit_used_reg <= credit_used_reg + 1'b1;
    end else if (wr_grant && !(rd_grant && rd_trigger)) begin
      credit_used_reg <= credit_used_reg - 1'b1;
    end
  end

  // Read controls wait for their responses
  wire [READ_CTL_W-1:0] read_ctl_push = {
    iss_kind_reg,
    rd_trigger,
    iss_combine_reg,
    iss_use_c_reg,
    iss_q_reg,
    iss_mu_reg,
    iss_s1_reg,
    iss_s2_reg,
    iss_dst_reg + {{(SLOT_W - LINES_W) {1'b0}}, iss_line_reg},
    rd_last_line
  };
  wire [READ_CTL_W-1:0] read_ctl;
  // The checker compares responses with read_ctl_valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_ctl_valid;
  wire [3:0] read_ctl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rsp_kind = read_ctl[READ_CTL_W-1-:2];
  wire rsp_trigger = spad_rd_rsp_valid && read_ctl[LINE_CTX_W];

  gb_fifo #(
      .WIDTH (READ_CTL_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_read_ctl (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_grant),
      .push_ready(read_ctl_ready),
      .push_data (read_ctl_push),
      .pop_valid (read_ctl_valid),
      .pop_ready (spad_rd_rsp_valid),
      .pop_data  (read_ctl),
      .count     (read_ctl_count)
  );

  // Capture operand lines
  always @(posedge clk) begin
    if (spad_rd_rsp_valid && (rsp_kind == KIND_ACC)) begin
      acc_line_reg <= spad_rd_rsp_data;
    end
    if (spad_rd_rsp_valid && (rsp_kind == KIND_CONV)) begin
      conv_line_reg <= spad_rd_rsp_data;
    end
    if (spad_rd_rsp_valid && (rsp_kind == KIND_C)) begin
      c_line_reg <= spad_rd_rsp_data;
    end
  end

  wire late_write = spad_rd_rsp_valid && (rsp_kind == KIND_LATE);

  always @(posedge clk) begin
    if (!rst_n) begin
      late_wr_ptr_reg <= {LATE_ADDR_W{1'b0}};
      late_rd_ptr_reg <= {LATE_ADDR_W{1'b0}};
    end else begin
      if (late_write) begin
        late_wr_ptr_reg <= late_wr_ptr_reg + 1'b1;
      end
      if (rsp_trigger && !read_ctl[LINE_CTX_W-1]) begin
        late_rd_ptr_reg <= late_rd_ptr_reg + 1'b1;
      end
    end
  end

  // Issue four quarters from the trigger response on
  always @(posedge clk) begin
    if (!rst_n) begin
      comp_active_reg  <= 1'b0;
      comp_quarter_reg <= 2'd0;
    end else if (rsp_trigger) begin
      comp_active_reg  <= 1'b1;
      comp_quarter_reg <= 2'd1;
    end else if (comp_active_reg) begin
      comp_quarter_reg <= comp_quarter_reg + 2'd1;
      if (comp_quarter_reg == 2'd3) begin
        comp_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_trigger) begin
      comp_ctx_reg  <= read_ctl[LINE_CTX_W-1:0];
      comp_late_reg <= late_rd_ptr_reg;
    end
  end

  wire issue_valid = rsp_trigger || comp_active_reg;
  wire [1:0] issue_quarter = rsp_trigger ? 2'd0 : comp_quarter_reg;
  wire [LINE_CTX_W-1:0] issue_ctx = rsp_trigger ? read_ctl[LINE_CTX_W-1:0] : comp_ctx_reg;
  wire [LATE_ADDR_W-1:0] issue_late = rsp_trigger ? late_rd_ptr_reg : comp_late_reg;
  wire issue_combine = issue_ctx[LINE_CTX_W-1];
  wire issue_use_c = issue_ctx[LINE_CTX_W-2];
  wire [COEF_W-1:0] issue_q = issue_ctx[LINE_CTX_W-3-:COEF_W];
  wire [MU_W-1:0] issue_mu = issue_ctx[LINE_CTX_W-3-COEF_W-:MU_W];
  wire [COEF_W-1:0] issue_s1 = issue_ctx[SLOT_W+1+COEF_W+:COEF_W];
  wire [COEF_W-1:0] issue_s2 = issue_ctx[SLOT_W+1+:COEF_W];

  // Take quarter 0 of the trigger line straight from the response
  wire [  QUARTER_W-1:0] acc_q = (rsp_trigger && (rsp_kind == KIND_ACC)) ? spad_rd_rsp_data[QUARTER_W-1:0]
                                 : acc_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];
  wire [  QUARTER_W-1:0] conv_q = (rsp_trigger && (rsp_kind == KIND_CONV)) ? spad_rd_rsp_data[QUARTER_W-1:0]
                                  : conv_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];
  wire [  QUARTER_W-1:0] c_q = (rsp_trigger && (rsp_kind == KIND_C)) ? spad_rd_rsp_data[QUARTER_W-1:0]
                               : c_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];

  // Side band in step with the multipliers
  wire [SIDE_W-1:0] issue_side = {
    issue_quarter, issue_combine, issue_late, issue_q, issue_ctx[SLOT_W:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {STAGES{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[STAGES-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    side_reg <= {side_reg[SIDE_W*(STAGES-1)-1:0], issue_side};
  end

  // Register the selected quarters, because quarter 0 comes straight from the
  // read response and the response valid steers every lane
  always @(posedge clk) begin
    sel_acc_reg <= acc_q;
    sel_conv_reg <= conv_q;
    sel_c_reg <= issue_use_c ? c_q : {QUARTER_W{1'b0}};
    sel_s1_reg <= issue_s1;
    sel_s2_reg <= issue_s2;
    sel_q_reg <= issue_q;
    sel_mu_reg <= issue_mu;
  end

  always @(posedge clk) begin
    op_q_reg  <= sel_q_reg;
    op_mu_reg <= sel_mu_reg;
  end

  // The early tap addresses the pre-step RAMs and feeds the lane groups,
  // which copy the prime and the combine select. The late tap follows two
  // cycles on, behind the RAM read and the result registers of the groups.
  // Each tap uses part of the side band.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SIDE_W-1:0] pre_side = side_reg[SIDE_W*(STAGES-2)-1-:SIDE_W];
  wire [     SIDE_W-1:0] out_side = side_reg[SIDE_W*STAGES-1-:SIDE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   pre_valid = side_valid_reg[STAGES-3];
  wire                   out_valid = side_valid_reg[STAGES-1];
  wire [            1:0] pre_quarter = pre_side[SIDE_W-1-:2];
  wire [LATE_ADDR_W-1:0] pre_late = pre_side[SIDE_W-4-:LATE_ADDR_W];
  wire [            1:0] out_quarter = out_side[SIDE_W-1-:2];
  wire [     SLOT_W-1:0] out_slot = out_side[1+:SLOT_W];
  wire                   out_last = out_side[0];

  // Pre-step accumulator lines and output lines, one RAM per quarter
  wire [  QUARTER_W-1:0] late_q                                           [0:3];
  wire [  QUARTER_W-1:0] res_q;
  wire                   out_fetch;
  wire [OUT_ENTRY_W-1:0] out_head;
  wire [ OUT_ADDR_W-1:0] out_rd_row = out_head[OUT_ENTRY_W-1-:OUT_ADDR_W];

  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (LATE_DEPTH),
          .ADDR_W(LATE_ADDR_W)
      ) u_late (
          .clk    (clk),
          .rd_en  (pre_valid && (pre_quarter == quarter)),
          .rd_addr(pre_late),
          .rd_data(late_q[quarter]),
          .wr_en  (late_write),
          .wr_addr(late_wr_ptr_reg),
          .wr_data(spad_rd_rsp_data[quarter*LINE_QUARTER_W+:QUARTER_W])
      );

      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_out (
          .clk    (clk),
          .rd_en  (out_fetch),
          .rd_addr(out_rd_row),
          .rd_data(spad_wr_req_wdata[quarter*LINE_QUARTER_W+:QUARTER_W]),
          .wr_en  (out_valid && (out_quarter == quarter)),
          .wr_addr(out_row_reg),
          .wr_data(res_q)
      );

      // Leave the coefficients of a reduced lane count at zero
      if (QUARTER_W < LINE_QUARTER_W) begin : g_unused
        assign spad_wr_req_wdata[quarter*LINE_QUARTER_W+QUARTER_W+:LINE_QUARTER_W-QUARTER_W] = 0;
      end
    end
  endgenerate

  // Scale and add in lane groups of four lanes, each with its own copy of
  // the scalars, primes and selects
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_LANES;
      localparam integer GROUP_SIZE = (LANES - FIRST < GROUP_LANES) ? LANES - FIRST : GROUP_LANES;
      localparam integer GROUP_W = GROUP_SIZE * COEF_W;

      wire [4*GROUP_W-1:0] late_line;

      // Gather the group's lanes of every pre-step quarter
      for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
        assign late_line[quarter*GROUP_W+:GROUP_W] = late_q[quarter][FIRST*COEF_W+:GROUP_W];
      end

      gb_mdown_group #(
          .LANES(GROUP_SIZE)
      ) u_group (
          .clk          (clk),
          .rst_n        (rst_n),
          .issue_combine(issue_combine),
          .issue_q      (issue_q),
          .sel_s1       (sel_s1_reg),
          .sel_s2       (sel_s2_reg),
          .pre_combine  (pre_side[SIDE_W-3]),
          .pre_q        (pre_side[SLOT_W+1+:COEF_W]),
          .pre_quarter  (pre_side[SIDE_W-1-:2]),
          .sel_acc      (sel_acc_reg[FIRST*COEF_W+:GROUP_W]),
          .sel_conv     (sel_conv_reg[FIRST*COEF_W+:GROUP_W]),
          .sel_c        (sel_c_reg[FIRST*COEF_W+:GROUP_W]),
          .in_valid     (side_valid_reg[1]),
          .in_q         (op_q_reg),
          .in_mu        (op_mu_reg),
          .late_line    (late_line),
          .res          (res_q[FIRST*COEF_W+:GROUP_W])
      );
    end
  endgenerate

  // Queue finished lines with their RAM row
  wire out_line_in = out_valid && (out_quarter == 2'd3);
  wire out_take = !wr_valid_reg || wr_grant;
  wire out_queue_valid;
  // Credits keep the queue from filling, which the checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_queue_ready;
  wire [OUT_ADDR_W:0] out_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_fetch = out_queue_valid && out_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_row_reg <= {OUT_ADDR_W{1'b0}};
    end else if (out_line_in) begin
      out_row_reg <= out_row_reg + 1'b1;
    end
  end

  gb_fifo #(
      .WIDTH (OUT_ENTRY_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_line_in),
      .push_ready(out_queue_ready),
      .push_data ({out_row_reg, out_slot, out_last}),
      .pop_valid (out_queue_valid),
      .pop_ready (out_take),
      .pop_data  (out_head),
      .count     (out_queue_count)
  );

  // Write one line at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else if (out_fetch) begin
      wr_valid_reg <= 1'b1;
    end else if (wr_grant) begin
      wr_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_fetch) begin
      wr_slot_reg <= out_head[1+:SLOT_W];
      wr_last_reg <= out_head[0];
    end
  end

  assign spad_wr_req_valid = rst_n && wr_valid_reg;
  assign spad_wr_req_slot  = wr_slot_reg;

  // Report a command once its last line is written
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= cq_pop;
    end
  end

  always @(posedge clk) begin
    if (cq_pop) begin
      done_tag_reg <= cq_head;
    end
  end

  assign done_valid = rst_n && done_valid_reg;
  assign done_tag   = done_tag_reg;

endmodule
