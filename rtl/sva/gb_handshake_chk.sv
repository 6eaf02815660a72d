// Line unit command and read checker
`include "gb_defs.vh"

module gb_handshake_chk #(
    parameter int CMD_W     = 64,
    parameter int ENTRIES   = 8,
    parameter int OUT_DEPTH = 8,
    parameter int CREDIT_W  = 4,
    parameter int KINDS     = 1,
    parameter int SPAN_W    = 9
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cmd_valid,
    input logic                                  cmd_ready,
    input logic [     CMD_W-1:0]                 cmd_data,
    input logic [ `GB_TAG_W-1:0]                 cmd_tag,
    input logic [     KINDS-1:0][`GB_SLOT_W-1:0] cmd_base,
    input logic [     KINDS-1:0]                 cmd_reads,
    input logic [    SPAN_W-1:0]                 cmd_span,
    input logic                                  done_valid,
    input logic [ `GB_TAG_W-1:0]                 done_tag,
    input logic                                  spad_rd_req_valid,
    input logic                                  spad_rd_req_ready,
    input logic [`GB_SLOT_W-1:0]                 spad_rd_req_slot,
    input logic                                  spad_rd_rsp_valid,
    input logic                                  read_ctl_valid,
    input logic                                  spad_wr_req_valid,
    input logic                                  spad_wr_req_ready,
    input logic [`GB_SLOT_W-1:0]                 spad_wr_req_slot,
    input logic [`GB_LINE_W-1:0]                 spad_wr_req_wdata,
    input logic [  CREDIT_W-1:0]                 credit_used
);

  import gb_chk_pkg::*;

  localparam int IndexW = $clog2(ENTRIES);

  // Tags of commands accepted and not yet reported
  logic [ENTRIES-1:0][`GB_TAG_W-1:0] tag_q;
  logic [IndexW-1:0] head;
  logic [IndexW:0] count;
  logic rd_allowed;

  wire cmd_fire = cmd_valid && cmd_ready;
  wire [IndexW-1:0] tail = head + count[IndexW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      count <= '0;
    end else begin
      if (cmd_fire) begin
        tag_q[tail] <= cmd_tag;
      end
      if (done_valid) begin
        head <= head + 1'b1;
      end
      count <= count + (IndexW + 1)'(cmd_fire) - (IndexW + 1)'(done_valid);
    end
  end

  // Handshakes hold until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, cmd_valid, cmd_ready, cmd_data
  ));

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_rd_req_valid, spad_rd_req_ready, spad_rd_req_slot
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_wr_req_valid, spad_wr_req_ready, {spad_wr_req_slot, spad_wr_req_wdata}
  ));

  // One completion per command, in order
  a_done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (count != 0));

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_tag == tag_q[head]));

  a_command_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count < (IndexW + 1)'(ENTRIES));

  // Every response has its read control waiting
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_rsp_valid || read_ctl_valid);

  // Output lines are reserved before they are read for
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= CREDIT_W'(OUT_DEPTH));

  // Limbs of every command accepted and not yet reported
  gb_limb_chk #(
      .ENTRIES(ENTRIES),
      .INDEX_W(IndexW),
      .KINDS  (KINDS),
      .SPAN_W (SPAN_W)
  ) u_limb (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_fire  (cmd_fire),
      .cmd_base  (cmd_base),
      .cmd_reads (cmd_reads),
      .cmd_span  (cmd_span),
      .head      (head),
      .count     (count),
      .rd_slot   (spad_rd_req_slot),
      .rd_allowed(rd_allowed)
  );

  // Reads only touch the limbs of commands already taken
  a_read_in_limbs :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_req_valid || rd_allowed);

endmodule
