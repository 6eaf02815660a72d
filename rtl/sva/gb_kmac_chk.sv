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

  // The five limbs of every command accepted and not yet reported
  logic [Entries-1:0][Kinds-1:0][`GB_SLOT_W-1:0] base_q;
  logic [Entries-1:0][8:0] lines_q;
  logic [Entries-1:0] first_q;
  logic [2:0] head;
  logic [3:0] count;

  wire cmd_fire = cmd_valid && cmd_ready;
  wire [2:0] tail = head + count[2:0];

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

  always_ff @(posedge clk) begin
    if (rst_n && cmd_fire) begin
      base_q[tail][0] <= cmd_data[`GB_KMC_X_SLOT];
      base_q[tail][1] <= cmd_data[`GB_KMC_KB_SLOT];
      base_q[tail][2] <= cmd_data[`GB_KMC_KA_SLOT];
      base_q[tail][3] <= cmd_data[`GB_KMC_ACC0_SLOT];
      base_q[tail][4] <= cmd_data[`GB_KMC_ACC1_SLOT];
      lines_q[tail]   <= 9'd1 << (cmd_data[`GB_KMC_LOGN] - 5'd8);
      first_q[tail]   <= cmd_data[`GB_KMC_FIRST];
    end
  end

  // Find the read slot among the limbs of unreported commands
  function automatic logic read_allowed(input logic [`GB_SLOT_W-1:0] slot);
    logic found;
    logic [2:0] index;
    found = 1'b0;
    for (int k = 0; k < Entries; k++) begin
      index = head + k[2:0];
      for (int kind = 0; kind < Kinds; kind++) begin
        if ((k < count) && !(first_q[index] && (kind >= 3))
            && ({1'b0, slot} >= {1'b0, base_q[index][kind]})
            && ({1'b0, slot} < {1'b0, base_q[index][kind]} + {8'd0, lines_q[index]})) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Reads only touch the limbs of commands already taken
  a_read_in_limbs :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_req_valid || read_allowed(
      spad_rd_req_slot
  ));

  // Operand lines change only after the last quarter has read them
  a_operand_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(spad_rd_rsp_valid && (rsp_kind >= 3'd2)) || !comp_active_reg || (comp_quarter_reg == 2'd3));

  a_trigger_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_trigger || !comp_active_reg);

  // Credits keep a place in the output queue for every finished line pair
  a_out_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !out_line_in || out_queue_ready);

  // Issued quarters in step with the multipliers, the accumulator read and the
  // result registers of the groups
  logic [Stages-1:0] issued_q;
  logic [Stages-1:0][1:0] issued_quarter_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[Stages-2:0], issue_valid};
    end
    issued_quarter_q <= {issued_quarter_q[Stages-2:0], issue_quarter};
  end

  // The accumulator RAMs are read two cycles before the output RAM write, one
  // cycle for the read and one for the result registers
  a_read_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid == issued_q[Stages-3]);

  a_read_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pre_valid || (pre_quarter == issued_quarter_q[Stages-3]));

  // Every issued quarter is written once, in issue order
  a_result_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == issued_q[Stages-1]);

  a_result_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || (out_quarter == issued_quarter_q[Stages-1]));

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
