// Basis conversion checkers
`include "gb_defs.vh"

module gb_bconv_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic [     `GB_BCC_W-1:0] cmd_data,
    input logic                      done_valid,
    input logic [     `GB_TAG_W-1:0] done_tag,
    input logic                      spad_rd_req_valid,
    input logic                      spad_rd_req_ready,
    input logic [    `GB_SLOT_W-1:0] spad_rd_req_slot,
    input logic                      spad_rd_rsp_valid,
    input logic                      spad_wr_req_valid,
    input logic                      spad_wr_req_ready,
    input logic [    `GB_SLOT_W-1:0] spad_wr_req_slot,
    input logic [    `GB_LINE_W-1:0] spad_wr_req_wdata,
    input logic                      prd_req_valid,
    input logic                      prd_req_ready,
    input logic [               2:0] prd_req_slot,
    input logic                      prd_req_image,
    input logic [`GB_PRD_KIND_W-1:0] prd_req_kind,
    input logic [   `GB_BASIS_W-1:0] prd_req_index_a,
    input logic [   `GB_BASIS_W-1:0] prd_req_index_b,
    input logic                      read_ctl_valid,
    input logic [               3:0] credit_used_reg
);

  import gb_chk_pkg::*;

  localparam int Entries = 16;
  localparam int OutDepth = 8;

  logic [1:0][3:0] bank_count_reg;

  wire cmd_fire = cmd_valid && cmd_ready;
  wire [1:0] cmd_op = cmd_data[`GB_BCC_OP];
  wire [8:0] cmd_lines = 9'd1 << (cmd_data[`GB_BCC_LOGN] - 5'd8);
  wire [3:0] cmd_sources = cmd_data[`GB_BCC_SRC_COUNT] + {3'd0, cmd_data[`GB_BCC_EXTRA_EN]};
  wire [3:0] target_sources = bank_count_reg[cmd_data[`GB_BCC_BANK]];

  logic [`GB_SLOT_W:0] cmd_span;
  always_comb begin
    case (cmd_op)
      `GB_BCOP_YSTEP: cmd_span = {8'd0, cmd_lines};
      `GB_BCOP_TARGET: cmd_span = cmd_lines * target_sources;
      default: cmd_span = '0;
    endcase
  end

  // Commands, and reads within the source span of an unreported command
  gb_handshake_chk #(
      .CMD_W    (`GB_BCC_W),
      .ENTRIES  (Entries),
      .OUT_DEPTH(OutDepth),
      .CREDIT_W (4),
      .KINDS    (1),
      .SPAN_W   (`GB_SLOT_W + 1)
  ) u_handshake (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_data         (cmd_data),
      .cmd_tag          (cmd_data[`GB_BCC_TAG]),
      .cmd_base         (cmd_data[`GB_BCC_SRC_SLOT]),
      .cmd_reads        (1'b1),
      .cmd_span         (cmd_span),
      .done_valid       (done_valid),
      .done_tag         (done_tag),
      .spad_rd_req_valid(spad_rd_req_valid),
      .spad_rd_req_ready(spad_rd_req_ready),
      .spad_rd_req_slot (spad_rd_req_slot),
      .spad_rd_rsp_valid(spad_rd_rsp_valid),
      .read_ctl_valid   (read_ctl_valid),
      .spad_wr_req_valid(spad_wr_req_valid),
      .spad_wr_req_ready(spad_wr_req_ready),
      .spad_wr_req_slot (spad_wr_req_slot),
      .spad_wr_req_wdata(spad_wr_req_wdata),
      .credit_used      (credit_used_reg)
  );

  always_ff @(posedge clk) begin
    if (rst_n && cmd_fire && (cmd_op == `GB_BCOP_SETUP)) begin
      bank_count_reg[cmd_data[`GB_BCC_BANK]] <= cmd_sources;
    end
  end

  // The constant read holds until taken
  a_prd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n,
      prd_req_valid,
      prd_req_ready,
      {
        prd_req_slot, prd_req_image, prd_req_kind, prd_req_index_a, prd_req_index_b
      }
  ));

  // Source sets stay within the converter
  a_setup_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_fire && (cmd_op == `GB_BCOP_SETUP))
      || ((cmd_sources >= 4'd1) && (cmd_sources <= 4'(`GB_BCONV_SRC_MAX))));

endmodule

// The unit's checkers share its checker file
/* verilator lint_off DECLFILENAME */
module gb_bconv_mac_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s2_valid_reg,
    input logic       s2_first_reg,
    input logic       s2_final_reg,
    input logic       hold_valid_reg,
    input logic [1:0] drain_reg
);

  logic [4:0] products_reg;

  // Count the products summed into the current line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      products_reg <= '0;
    end else if (s2_valid_reg) begin
      products_reg <= s2_final_reg ? 5'd0 : (s2_first_reg ? 5'd1 : products_reg + 5'd1);
    end
  end

  // At most 13 products below 2^72 keep every sum below 2^76
  a_sum_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid_reg && !s2_first_reg)
      || ((products_reg >= 5'd1) && (products_reg < 5'(`GB_BCONV_SRC_MAX))));

  // A finished line finds the hold line free
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid_reg && s2_final_reg) || !hold_valid_reg || (drain_reg == 2'd3));

endmodule

module gb_bconv_reduce_chk #(
    parameter integer LANES  = 64,
    parameter integer STAGES = 6
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [          STAGES-1:0] valid_reg,
    input logic [      `GB_COEF_W-1:0] q_last,
    input logic [LANES*`GB_COEF_W-1:0] out_r
);

  logic [`GB_COEF_W-1:0] q_out_reg;

  always_ff @(posedge clk) q_out_reg <= q_last;

  // Every reduced coefficient lies in [0, q)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_reduced :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_reg[STAGES-1] || (out_r[lane*`GB_COEF_W+:`GB_COEF_W] < q_out_reg));
  end

endmodule

/* verilator lint_on DECLFILENAME */

bind gb_bconv gb_bconv_chk u_gb_bconv_chk (.*);

bind gb_bconv_mac gb_bconv_mac_chk u_gb_bconv_mac_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s2_valid_reg  (s2_valid_reg),
    .s2_first_reg  (s2_first_reg),
    .s2_final_reg  (s2_final_reg),
    .hold_valid_reg(hold_valid_reg),
    .drain_reg     (drain_reg)
);

bind gb_bconv_reduce gb_bconv_reduce_chk #(
    .LANES (LANES),
    .STAGES(STAGES)
) u_gb_bconv_reduce_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid_reg(valid_reg),
    .q_last   (q_reg[STAGES-2]),
    .out_r    (out_r)
);
