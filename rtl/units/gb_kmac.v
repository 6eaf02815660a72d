// Key inner product unit
`include "gb_defs.vh"

module gb_kmac #(
    parameter integer LANES = `GB_LINE_COEFS / 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cmd_valid,
    output wire                  cmd_ready,
    input  wire [ `GB_KMC_W-1:0] cmd_data,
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
  localparam integer STAGES = LAT + 2;
  localparam integer LINES_W = 9;
  localparam integer QUARTER_W = LANES * COEF_W;
  localparam integer LINE_QUARTER_W = `GB_LINE_W / 4;
  localparam integer ACC_DEPTH = 4;
  localparam integer ACC_ADDR_W = 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer X_GAP = 3;
  localparam integer GROUP_LANES = 4;
  localparam integer GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  // Read kinds in issue order
  localparam [2:0] KIND_ACC0 = 3'd0;
  localparam [2:0] KIND_ACC1 = 3'd1;
  localparam [2:0] KIND_X = 3'd2;
  localparam [2:0] KIND_B = 3'd3;
  localparam [2:0] KIND_A = 3'd4;

  // Line context travelling with the key-a read
  localparam integer LINE_CTX_W = COEF_W + MU_W + 1 + 2 * SLOT_W + 1;
  localparam integer READ_CTL_W = 3 + LINE_CTX_W;
  localparam integer SIDE_W = 2 + 1 + ACC_ADDR_W + COEF_W + 2 * SLOT_W + 1;
  localparam integer OUT_ENTRY_W = OUT_ADDR_W + 2 * SLOT_W + 1;

  // Accepted command
  reg cmd_hold_valid_reg;
  reg [`GB_KMC_W-1:0] cmd_hold_reg;

  // Read issue
  reg iss_active_reg;
  reg iss_first_reg;
  reg [LINES_W-1:0] iss_lines_reg;
  reg [LINES_W-1:0] iss_line_reg;
  reg [2:0] iss_kind_reg;
  reg [COEF_W-1:0] iss_q_reg;
  reg [MU_W-1:0] iss_mu_reg;
  reg [SLOT_W-1:0] iss_x_reg;
  reg [SLOT_W-1:0] iss_kb_reg;
  reg [SLOT_W-1:0] iss_ka_reg;
  reg [SLOT_W-1:0] iss_acc0_reg;
  reg [SLOT_W-1:0] iss_acc1_reg;
  reg [1:0] x_gap_reg;
  reg [OUT_ADDR_W:0] credit_used_reg;

  // Operand lines
  reg [`GB_LINE_W-1:0] x_line_reg;
  reg [`GB_LINE_W-1:0] b_line_reg;
  reg [`GB_LINE_W-1:0] a_line_reg;
  reg [ACC_ADDR_W-1:0] acc0_wr_ptr_reg;
  reg [ACC_ADDR_W-1:0] acc1_wr_ptr_reg;
  reg [ACC_ADDR_W-1:0] acc_rd_ptr_reg;

  // Quarter issue
  reg comp_active_reg;
  reg [1:0] comp_quarter_reg;
  reg [LINE_CTX_W-1:0] comp_ctx_reg;
  reg [ACC_ADDR_W-1:0] comp_acc_reg;
  reg [STAGES-1:0] side_valid_reg;
  reg [SIDE_W*STAGES-1:0] side_reg;
  reg [QUARTER_W-1:0] op_x_reg;
  reg [QUARTER_W-1:0] op_b_reg;
  reg [QUARTER_W-1:0] op_a_reg;
  reg [COEF_W-1:0] op_q_reg;
  reg [MU_W-1:0] op_mu_reg;

  // Output lines
  reg [OUT_ADDR_W-1:0] out_row_reg;
  reg wr_valid_reg;
  reg wr_second_reg;
  reg [SLOT_W-1:0] wr_slot0_reg;
  reg [SLOT_W-1:0] wr_slot1_reg;
  reg wr_last_reg;
  reg done_valid_reg;
  reg [TAG_W-1:0] done_tag_reg;

  wire [`GB_LOGN_W-1:0] f_logn = cmd_hold_reg[`GB_KMC_LOGN];

  // Completion queue
  wire cq_push_ready;
  wire [TAG_W-1:0] cq_head;
  // Completions follow the queue head, so its valid and count are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire cq_head_valid;
  wire [2:0] cq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wr_grant = wr_valid_reg && spad_wr_req_ready;
  wire line_written = wr_grant && wr_second_reg;
  wire cq_pop = line_written && wr_last_reg;
  wire out_fetch;

  // Take the next command when the issuer finishes
  wire rd_grant = spad_rd_req_valid && spad_rd_req_ready;
  wire rd_trigger = (iss_kind_reg == KIND_A);
  wire rd_last_line = (iss_line_reg == iss_lines_reg - 1'b1);
  wire rd_done = rd_grant && rd_trigger && rd_last_line;
  wire take = cmd_hold_valid_reg && cq_push_ready && (!iss_active_reg || rd_done);

  assign cmd_ready = rst_n && !cmd_hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_hold_valid_reg <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_hold_valid_reg <= 1'b1;
    end else if (take) begin
      cmd_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_hold_reg <= cmd_data;
    end
  end

  gb_fifo #(
      .WIDTH (TAG_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_cq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(cq_push_ready),
      .push_data (cmd_hold_reg[`GB_KMC_TAG]),
      .pop_valid (cq_head_valid),
      .pop_ready (cq_pop),
      .pop_data  (cq_head),
      .count     (cq_count)
  );

  // Issue the reads of every line in kind order
  wire x_ok = (x_gap_reg == X_GAP[1:0]);
  wire credit_ok = (credit_used_reg < OUT_DEPTH[OUT_ADDR_W:0]);
  wire read_ctl_ready;
  reg [SLOT_W-1:0] rd_base;

  always @(*) begin
    case (iss_kind_reg)
      KIND_ACC0: rd_base = iss_acc0_reg;
      KIND_ACC1: rd_base = iss_acc1_reg;
      KIND_X:    rd_base = iss_x_reg;
      KIND_B:    rd_base = iss_kb_reg;
      default:   rd_base = iss_ka_reg;
    endcase
  end

  assign spad_rd_req_valid = rst_n && iss_active_reg && read_ctl_ready
      && ((iss_kind_reg != KIND_X) || x_ok) && (!rd_trigger || credit_ok);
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
      iss_first_reg <= cmd_hold_reg[`GB_KMC_FIRST];
      iss_lines_reg <= {{(LINES_W - 1) {1'b0}}, 1'b1} << (f_logn - `GB_LOGN_W'd8);
      iss_line_reg <= {LINES_W{1'b0}};
      iss_kind_reg <= cmd_hold_reg[`GB_KMC_FIRST] ? KIND_X : KIND_ACC0;
      iss_q_reg <= cmd_hold_reg[`GB_KMC_Q];
      iss_mu_reg <= cmd_hold_reg[`GB_KMC_MU];
      iss_x_reg <= cmd_hold_reg[`GB_KMC_X_SLOT];
      iss_kb_reg <= cmd_hold_reg[`GB_KMC_KB_SLOT];
      iss_ka_reg <= cmd_hold_reg[`GB_KMC_KA_SLOT];
      iss_acc0_reg <= cmd_hold_reg[`GB_KMC_ACC0_SLOT];
      iss_acc1_reg <= cmd_hold_reg[`GB_KMC_ACC1_SLOT];
    end else if (rd_grant) begin
      if (rd_trigger) begin
        iss_kind_reg <= iss_first_reg ? KIND_X : KIND_ACC0;
        iss_line_reg <= iss_line_reg + 1'b1;
      end else begin
        iss_kind_reg <= iss_kind_reg + 3'd1;
      end
    end
  end

  // Hold the next x read until the previous quarters have left the x line
  always @(posedge clk) begin
    if (!rst_n) begin
      x_gap_reg <= X_GAP[1:0];
    end else if (rd_grant && rd_trigger) begin
      x_gap_reg <= 2'd1;
    end else if (!x_ok) begin
      x_gap_reg <= x_gap_reg + 2'd1;
    end
  end

  // Reserve an output row pair per key-a read. Free it when the writer
  // fetches the pair, because the RAM read data holds the pair until the next
  // fetch and four rows then cover the round trip of a line.
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_used_reg <= {(OUT_ADDR_W + 1) {1'b0}};
    end else if (rd_grant && rd_trigger && !out_fetch) begin
      credit_used_reg <= credit_used_reg + 1'b1;
    end else if (out_fetch && !(rd_grant && rd_trigger)) begin
      credit_used_reg <= credit_used_reg - 1'b1;
    end
  end

  // Read controls wait for their responses
  wire [READ_CTL_W-1:0] read_ctl_push = {
    iss_kind_reg,
    iss_q_reg,
    iss_mu_reg,
    iss_first_reg,
    iss_acc0_reg + {{(SLOT_W - LINES_W) {1'b0}}, iss_line_reg},
    iss_acc1_reg + {{(SLOT_W - LINES_W) {1'b0}}, iss_line_reg},
    rd_last_line
  };
  wire [READ_CTL_W-1:0] read_ctl;
  // The checker compares responses with read_ctl_valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire read_ctl_valid;
  wire [3:0] read_ctl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] rsp_kind = read_ctl[READ_CTL_W-1-:3];
  wire rsp_trigger = spad_rd_rsp_valid && (rsp_kind == KIND_A);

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
    if (spad_rd_rsp_valid && (rsp_kind == KIND_X)) begin
      x_line_reg <= spad_rd_rsp_data;
    end
    if (spad_rd_rsp_valid && (rsp_kind == KIND_B)) begin
      b_line_reg <= spad_rd_rsp_data;
    end
    if (rsp_trigger) begin
      a_line_reg <= spad_rd_rsp_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc0_wr_ptr_reg <= {ACC_ADDR_W{1'b0}};
      acc1_wr_ptr_reg <= {ACC_ADDR_W{1'b0}};
      acc_rd_ptr_reg  <= {ACC_ADDR_W{1'b0}};
    end else begin
      if (spad_rd_rsp_valid && (rsp_kind == KIND_ACC0)) begin
        acc0_wr_ptr_reg <= acc0_wr_ptr_reg + 1'b1;
      end
      if (spad_rd_rsp_valid && (rsp_kind == KIND_ACC1)) begin
        acc1_wr_ptr_reg <= acc1_wr_ptr_reg + 1'b1;
      end
      if (rsp_trigger && !read_ctl[LINE_CTX_W-1-COEF_W-MU_W]) begin
        acc_rd_ptr_reg <= acc_rd_ptr_reg + 1'b1;
      end
    end
  end

  // Issue four quarters from the key-a response on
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
      comp_ctx_reg <= read_ctl[LINE_CTX_W-1:0];
      comp_acc_reg <= acc_rd_ptr_reg;
    end
  end

  wire issue_valid = rsp_trigger || comp_active_reg;
  wire [1:0] issue_quarter = rsp_trigger ? 2'd0 : comp_quarter_reg;
  wire [LINE_CTX_W-1:0] issue_ctx = rsp_trigger ? read_ctl[LINE_CTX_W-1:0] : comp_ctx_reg;
  wire [ACC_ADDR_W-1:0] issue_acc = rsp_trigger ? acc_rd_ptr_reg : comp_acc_reg;
  wire [COEF_W-1:0] issue_q = issue_ctx[LINE_CTX_W-1-:COEF_W];
  wire [MU_W-1:0] issue_mu = issue_ctx[LINE_CTX_W-1-COEF_W-:MU_W];
  wire [QUARTER_W-1:0] issue_x = x_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];
  wire [QUARTER_W-1:0] issue_b = b_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];
  wire [ QUARTER_W-1:0] issue_a = rsp_trigger ? spad_rd_rsp_data[QUARTER_W-1:0]
                                              : a_line_reg[issue_quarter*LINE_QUARTER_W+:QUARTER_W];

  // Side band in step with the multipliers
  wire [SIDE_W-1:0] issue_side = {
    issue_quarter, issue_ctx[2*SLOT_W+1], issue_acc, issue_q, issue_ctx[2*SLOT_W:0]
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

  // Register the operands, because the key-a quarter comes straight from the
  // response and the response valid steers every lane
  always @(posedge clk) begin
    op_x_reg  <= issue_x;
    op_b_reg  <= issue_b;
    op_a_reg  <= issue_a;
    op_q_reg  <= issue_q;
    op_mu_reg <= issue_mu;
  end

  // The early tap addresses the accumulator RAMs and feeds the lane groups,
  // which copy the prime and the first flag. The late tap follows two cycles
  // on, behind the RAM read and the result registers of the groups. Each tap
  // uses part of the side band.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SIDE_W-1:0] pre_side = side_reg[SIDE_W*(STAGES-2)-1-:SIDE_W];
  wire [     SIDE_W-1:0] out_side = side_reg[SIDE_W*STAGES-1-:SIDE_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   pre_valid = side_valid_reg[STAGES-3];
  wire                   out_valid = side_valid_reg[STAGES-1];
  wire [            1:0] pre_quarter = pre_side[SIDE_W-1-:2];
  wire [ ACC_ADDR_W-1:0] pre_acc = pre_side[SIDE_W-4-:ACC_ADDR_W];
  wire [            1:0] out_quarter = out_side[SIDE_W-1-:2];
  wire [     SLOT_W-1:0] out_slot0 = out_side[SLOT_W+1+:SLOT_W];
  wire [     SLOT_W-1:0] out_slot1 = out_side[1+:SLOT_W];
  wire                   out_last = out_side[0];

  // Accumulator lines, one RAM per kind and quarter
  wire [  QUARTER_W-1:0] acc0_q                                           [0:3];
  wire [  QUARTER_W-1:0] acc1_q                                           [0:3];
  wire [  QUARTER_W-1:0] res0_q;
  wire [  QUARTER_W-1:0] res1_q;
  wire [OUT_ENTRY_W-1:0] out_head;
  wire [ OUT_ADDR_W-1:0] out_rd_row = out_head[OUT_ENTRY_W-1-:OUT_ADDR_W];
  wire [ `GB_LINE_W-1:0] out0_line;
  wire [ `GB_LINE_W-1:0] out1_line;

  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (ACC_DEPTH),
          .ADDR_W(ACC_ADDR_W)
      ) u_acc0 (
          .clk    (clk),
          .rd_en  (pre_valid && (pre_quarter == quarter)),
          .rd_addr(pre_acc),
          .rd_data(acc0_q[quarter]),
          .wr_en  (spad_rd_rsp_valid && (rsp_kind == KIND_ACC0)),
          .wr_addr(acc0_wr_ptr_reg),
          .wr_data(spad_rd_rsp_data[quarter*LINE_QUARTER_W+:QUARTER_W])
      );

      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (ACC_DEPTH),
          .ADDR_W(ACC_ADDR_W)
      ) u_acc1 (
          .clk    (clk),
          .rd_en  (pre_valid && (pre_quarter == quarter)),
          .rd_addr(pre_acc),
          .rd_data(acc1_q[quarter]),
          .wr_en  (spad_rd_rsp_valid && (rsp_kind == KIND_ACC1)),
          .wr_addr(acc1_wr_ptr_reg),
          .wr_data(spad_rd_rsp_data[quarter*LINE_QUARTER_W+:QUARTER_W])
      );

      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_out0 (
          .clk    (clk),
          .rd_en  (out_fetch),
          .rd_addr(out_rd_row),
          .rd_data(out0_line[quarter*LINE_QUARTER_W+:QUARTER_W]),
          .wr_en  (out_valid && (out_quarter == quarter)),
          .wr_addr(out_row_reg),
          .wr_data(res0_q)
      );

      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (OUT_DEPTH),
          .ADDR_W(OUT_ADDR_W)
      ) u_out1 (
          .clk    (clk),
          .rd_en  (out_fetch),
          .rd_addr(out_rd_row),
          .rd_data(out1_line[quarter*LINE_QUARTER_W+:QUARTER_W]),
          .wr_en  (out_valid && (out_quarter == quarter)),
          .wr_addr(out_row_reg),
          .wr_data(res1_q)
      );

      // Leave the coefficients of a reduced lane count at zero
      if (QUARTER_W < LINE_QUARTER_W) begin : g_unused
        assign out0_line[quarter*LINE_QUARTER_W+QUARTER_W+:LINE_QUARTER_W-QUARTER_W] = 0;
        assign out1_line[quarter*LINE_QUARTER_W+QUARTER_W+:LINE_QUARTER_W-QUARTER_W] = 0;
      end
    end
  endgenerate

  // Lane groups of four lanes, each with its own copy of the prime and selects
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_LANES;
      localparam integer GROUP_SIZE = (LANES - FIRST < GROUP_LANES) ? LANES - FIRST : GROUP_LANES;
      localparam integer GROUP_W = GROUP_SIZE * COEF_W;

      wire [4*GROUP_W-1:0] acc0_line;
      wire [4*GROUP_W-1:0] acc1_line;

      // Gather the group's lanes of every accumulator quarter
      for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
        assign acc0_line[quarter*GROUP_W+:GROUP_W] = acc0_q[quarter][FIRST*COEF_W+:GROUP_W];
        assign acc1_line[quarter*GROUP_W+:GROUP_W] = acc1_q[quarter][FIRST*COEF_W+:GROUP_W];
      end

      gb_kmac_group #(
          .LANES(GROUP_SIZE)
      ) u_group (
          .clk        (clk),
          .rst_n      (rst_n),
          .pre_first  (pre_side[SIDE_W-3]),
          .pre_q      (pre_side[2*SLOT_W+1+:COEF_W]),
          .pre_quarter(pre_side[SIDE_W-1-:2]),
          .in_valid   (side_valid_reg[0]),
          .in_x       (op_x_reg[FIRST*COEF_W+:GROUP_W]),
          .in_b       (op_b_reg[FIRST*COEF_W+:GROUP_W]),
          .in_a       (op_a_reg[FIRST*COEF_W+:GROUP_W]),
          .in_q       (op_q_reg),
          .in_mu      (op_mu_reg),
          .acc0_line  (acc0_line),
          .acc1_line  (acc1_line),
          .res0       (res0_q[FIRST*COEF_W+:GROUP_W]),
          .res1       (res1_q[FIRST*COEF_W+:GROUP_W])
      );
    end
  endgenerate

  // Queue finished line pairs with their RAM row
  wire out_line_in = out_valid && (out_quarter == 2'd3);
  wire out_take = !wr_valid_reg || line_written;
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
      .push_data ({out_row_reg, out_slot0, out_slot1, out_last}),
      .pop_valid (out_queue_valid),
      .pop_ready (out_take),
      .pop_data  (out_head),
      .count     (out_queue_count)
  );

  // Write acc0 and then acc1 of every line
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg  <= 1'b0;
      wr_second_reg <= 1'b0;
    end else if (out_fetch) begin
      wr_valid_reg  <= 1'b1;
      wr_second_reg <= 1'b0;
    end else if (wr_grant) begin
      wr_valid_reg  <= !wr_second_reg;
      wr_second_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_fetch) begin
      wr_slot0_reg <= out_head[SLOT_W+1+:SLOT_W];
      wr_slot1_reg <= out_head[1+:SLOT_W];
      wr_last_reg  <= out_head[0];
    end
  end

  assign spad_wr_req_valid = rst_n && wr_valid_reg;
  assign spad_wr_req_slot  = wr_second_reg ? wr_slot1_reg : wr_slot0_reg;
  assign spad_wr_req_wdata = wr_second_reg ? out1_line : out0_line;

  // Report a command once its last line pair is written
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
