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
    input logic [           2:0] credit_used_reg
);

  localparam int Entries = 8;
  localparam int OutDepth = 4;
  localparam int Kinds = 5;

  // Commands accepted and not yet reported, with their five limbs
  logic [Entries-1:0][`GB_TAG_W-1:0] tag_q;
  logic [Entries-1:0][Kinds-1:0][`GB_SLOT_W-1:0] base_q;
  logic [Entries-1:0][8:0] lines_q;
  logic [Entries-1:0] first_q;
  logic [2:0] head_reg;
  logic [2:0] tail_reg;
  logic [3:0] count_reg;

  wire cmd_fire = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= '0;
      tail_reg  <= '0;
      count_reg <= '0;
    end else begin
      if (cmd_fire) begin
        tag_q[tail_reg] <= cmd_data[`GB_KMC_TAG];
        base_q[tail_reg][0] <= cmd_data[`GB_KMC_X_SLOT];
        base_q[tail_reg][1] <= cmd_data[`GB_KMC_KB_SLOT];
        base_q[tail_reg][2] <= cmd_data[`GB_KMC_KA_SLOT];
        base_q[tail_reg][3] <= cmd_data[`GB_KMC_ACC0_SLOT];
        base_q[tail_reg][4] <= cmd_data[`GB_KMC_ACC1_SLOT];
        lines_q[tail_reg] <= 9'd1 << (cmd_data[`GB_KMC_LOGN] - 5'd8);
        first_q[tail_reg] <= cmd_data[`GB_KMC_FIRST];
        tail_reg <= tail_reg + 3'd1;
      end
      if (done_valid) begin
        head_reg <= head_reg + 3'd1;
      end
      count_reg <= count_reg + {3'd0, cmd_fire} - {3'd0, done_valid};
    end
  end

  // Find the read slot among the limbs of unreported commands
  function automatic logic read_allowed(input logic [`GB_SLOT_W-1:0] slot);
    logic found;
    logic [2:0] index;
    found = 1'b0;
    for (int k = 0; k < Entries; k++) begin
      index = head_reg + k[2:0];
      for (int kind = 0; kind < Kinds; kind++) begin
        if ((k < count_reg) && !(first_q[index] && (kind >= 3))
            && ({1'b0, slot} >= {1'b0, base_q[index][kind]})
            && ({1'b0, slot} < {1'b0, base_q[index][kind]} + {8'd0, lines_q[index]})) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Handshakes hold until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n && cmd_valid && !cmd_ready
  ) || (cmd_valid && (cmd_data == $past(
      cmd_data
  ))));

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n && spad_rd_req_valid && !spad_rd_req_ready
  ) || (spad_rd_req_valid && (spad_rd_req_slot == $past(
      spad_rd_req_slot
  ))));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n && spad_wr_req_valid && !spad_wr_req_ready
  ) || (spad_wr_req_valid && (spad_wr_req_slot == $past(
      spad_wr_req_slot
  )) && (spad_wr_req_wdata == $past(
      spad_wr_req_wdata
  ))));

  // One completion per command, in order
  a_done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (count_reg != 0));

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_tag == tag_q[head_reg]));

  a_command_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg < 4'(Entries));

  // Reads only touch the limbs of commands already taken
  a_read_in_limbs :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_req_valid || read_allowed(
      spad_rd_req_slot
  ));

  // Every response has its read control waiting
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_rsp_valid || read_ctl_valid);

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used_reg <= 3'(OutDepth));

  // Operand lines change only after the last quarter has read them
  a_operand_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(spad_rd_rsp_valid && (rsp_kind >= 3'd2)) || !comp_active_reg || (comp_quarter_reg == 2'd3));

  a_trigger_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_trigger || !comp_active_reg);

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
    .credit_used_reg  (credit_used_reg)
);
