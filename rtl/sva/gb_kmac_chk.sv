// Key inner product checker
`include "gb_defs.vh"

module gb_kmac_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic [ `GB_KMC_W-1:0] cmd_data,
    input logic                  done_valid,
    input logic [ `GB_TAG_W-1:0] done_tag,
    input logic                  spad_rd_req_valid,
    input logic                  spad_rd_req_ready,
    input logic [`GB_SLOT_W-1:0] spad_rd_req_slot,
    input logic                  spad_rd_rsp_valid,
    input logic                  spad_wr_req_valid,
    input logic                  spad_wr_req_ready,
    input logic [`GB_SLOT_W-1:0] spad_wr_req_slot,
    input logic [`GB_LINE_W-1:0] spad_wr_req_wdata,
    input logic                  read_ctl_valid,
    input logic [           2:0] rsp_kind,
    input logic                  rsp_trigger,
    input logic                  comp_active_reg,
    input logic [           1:0] comp_quarter_reg,
    input logic [           2:0] credit_used_reg,
    input logic                  issue_valid,
    input logic [           1:0] issue_quarter,
    input logic                  pre_valid,
    input logic [           1:0] pre_quarter,
    input logic                  out_valid,
    input logic [           1:0] out_quarter,
    input logic                  out_line_in,
    input logic                  out_queue_ready
);

  localparam int Entries = 8;
  localparam int OutDepth = 4;
  localparam int Kinds = 5;
  localparam int Stages = `GB_MODMUL_LAT + 2;

  // The five limbs of every command, the accumulators only past the first digit
  logic [2:0] head;
  logic [3:0] count;
  logic rd_allowed;

  wire cmd_fire = cmd_valid && cmd_ready;
  wire operand_rsp = spad_rd_rsp_valid && (rsp_kind >= 3'd2);
  wire cmd_first = cmd_data[`GB_KMC_FIRST];
  wire [Kinds-1:0][`GB_SLOT_W-1:0] cmd_base = {
    cmd_data[`GB_KMC_ACC1_SLOT],
    cmd_data[`GB_KMC_ACC0_SLOT],
    cmd_data[`GB_KMC_KA_SLOT],
    cmd_data[`GB_KMC_KB_SLOT],
    cmd_data[`GB_KMC_X_SLOT]
  };
  wire [Kinds-1:0] cmd_reads = {!cmd_first, !cmd_first, 3'b111};
  wire [8:0] cmd_lines = 9'd1 << (cmd_data[`GB_KMC_LOGN] - 5'd8);

  gb_handshake_chk #(
      .CMD_W    (`GB_KMC_W),
      .ENTRIES  (Entries),
      .INDEX_W  (3),
      .OUT_DEPTH(OutDepth),
      .CREDIT_W (3)
  ) u_handshake (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_data         (cmd_data),
      .cmd_tag          (cmd_data[`GB_KMC_TAG]),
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
      .credit_used      (credit_used_reg),
      .head             (head),
      .count            (count)
  );

  gb_limb_chk #(
      .ENTRIES(Entries),
      .INDEX_W(3),
      .KINDS  (Kinds),
      .SPAN_W (9)
  ) u_limb (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_fire  (cmd_fire),
      .cmd_base  (cmd_base),
      .cmd_reads (cmd_reads),
      .cmd_span  (cmd_lines),
      .head      (head),
      .count     (count),
      .rd_slot   (spad_rd_req_slot),
      .rd_allowed(rd_allowed)
  );

  // Reads only touch the limbs of commands already taken
  a_read_in_limbs :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_req_valid || rd_allowed);

  gb_quarter_chk #(
      .STAGES(Stages)
  ) u_quarter (
      .clk            (clk),
      .rst_n          (rst_n),
      .operand_rsp    (operand_rsp),
      .rsp_trigger    (rsp_trigger),
      .comp_active    (comp_active_reg),
      .comp_quarter   (comp_quarter_reg),
      .issue_valid    (issue_valid),
      .issue_quarter  (issue_quarter),
      .pre_valid      (pre_valid),
      .pre_quarter    (pre_quarter),
      .out_valid      (out_valid),
      .out_quarter    (out_quarter),
      .out_line_in    (out_line_in),
      .out_queue_ready(out_queue_ready)
  );

endmodule

bind gb_kmac gb_kmac_chk u_gb_kmac_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_valid        (cmd_valid),
    .cmd_ready        (cmd_ready),
    .cmd_data         (cmd_data),
    .done_valid       (done_valid),
    .done_tag         (done_tag),
    .spad_rd_req_valid(spad_rd_req_valid),
    .spad_rd_req_ready(spad_rd_req_ready),
    .spad_rd_req_slot (spad_rd_req_slot),
    .spad_rd_rsp_valid(spad_rd_rsp_valid),
    .spad_wr_req_valid(spad_wr_req_valid),
    .spad_wr_req_ready(spad_wr_req_ready),
    .spad_wr_req_slot (spad_wr_req_slot),
    .spad_wr_req_wdata(spad_wr_req_wdata),
    .read_ctl_valid   (read_ctl_valid),
    .rsp_kind         (rsp_kind),
    .rsp_trigger      (rsp_trigger),
    .comp_active_reg  (comp_active_reg),
    .comp_quarter_reg (comp_quarter_reg),
    .credit_used_reg  (credit_used_reg),
    .issue_valid      (issue_valid),
    .issue_quarter    (issue_quarter),
    .pre_valid        (pre_valid),
    .pre_quarter      (pre_quarter),
    .out_valid        (out_valid),
    .out_quarter      (out_quarter),
    .out_line_in      (out_line_in),
    .out_queue_ready  (out_queue_ready)
);
