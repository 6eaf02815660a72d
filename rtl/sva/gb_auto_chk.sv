// Automorphism unit checker
`include "gb_defs.vh"

module gb_auto_chk #(
    parameter integer BUF_DEPTH  = 16,
    parameter integer BUF_ADDR_W = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic [ `GB_AUC_W-1:0] cmd_data,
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
    input logic [  BUF_ADDR_W:0] used_reg,
    input logic [  BUF_ADDR_W:0] buf_count,
    input logic                  command_done,
    input logic                  tag_head_valid,
    input logic [           3:0] tag_count
);

  import gb_chk_pkg::*;

  localparam integer SlotW = `GB_SLOT_W;
  localparam integer TagW = `GB_TAG_W;
  localparam integer RdLat = `GB_SPAD_RD_LAT;
  localparam integer Open = 8;
  localparam integer MaxLines = 256;

  wire                 cmd_fire = cmd_valid && cmd_ready;
  wire                 rd_fire = spad_rd_req_valid && spad_rd_req_ready;
  wire                 wr_fire = spad_wr_req_valid && spad_wr_req_ready;
  wire  [         4:0] cmd_logn = cmd_data[`GB_AUC_LOGN];
  wire  [        16:0] cmd_galois = cmd_data[`GB_AUC_GALOIS];
  wire  [   SlotW-1:0] cmd_src = cmd_data[`GB_AUC_SRC_SLOT];
  wire  [   SlotW-1:0] cmd_dst = cmd_data[`GB_AUC_DST_SLOT];
  wire  [         8:0] cmd_lines = 9'd1 << (cmd_logn - 5'd8);
  wire  [        17:0] cmd_two_n = 18'd2 << cmd_logn;

  // Commands accepted and not yet reported, oldest first
  logic [    TagW-1:0] open_tag_reg                                                      [Open];
  logic [   SlotW-1:0] open_dst_reg                                                      [Open];
  logic [         8:0] open_lines_reg                                                    [Open];
  logic [         2:0] head_reg;
  logic [         2:0] tail_reg;
  logic [         3:0] count_reg;
  logic [MaxLines-1:0] written_reg;
  logic [   RdLat-1:0] read_age_reg;

  // Writes in the completion cycle already belong to the next command
  wire  [         2:0] write_head = done_valid ? head_reg + 3'd1 : head_reg;
  wire  [         3:0] write_count = count_reg - {3'd0, done_valid};
  wire  [MaxLines-1:0] write_seen = done_valid ? '0 : written_reg;
  wire  [   SlotW-1:0] write_offset = spad_wr_req_slot - open_dst_reg[write_head];
  wire                 write_in_limb = write_offset < SlotW'(open_lines_reg[write_head]);
  wire  [MaxLines-1:0] write_bit = MaxLines'(1) << write_offset[7:0];
  wire  [    TagW-1:0] head_tag = open_tag_reg[head_reg];
  wire  [MaxLines-1:0] head_full = ~(~MaxLines'(0) << open_lines_reg[head_reg]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg     <= '0;
      tail_reg     <= '0;
      count_reg    <= '0;
      written_reg  <= '0;
      read_age_reg <= '0;
    end else begin
      read_age_reg <= {read_age_reg[RdLat-2:0], rd_fire};
      if (cmd_fire) begin
        open_tag_reg[tail_reg]   <= cmd_data[`GB_AUC_TAG];
        open_dst_reg[tail_reg]   <= cmd_dst;
        open_lines_reg[tail_reg] <= cmd_lines;
        tail_reg                 <= tail_reg + 3'd1;
      end
      if (done_valid) begin
        head_reg <= head_reg + 3'd1;
      end
      count_reg   <= count_reg + {3'd0, cmd_fire} - {3'd0, done_valid};
      written_reg <= write_seen | (wr_fire ? write_bit : '0);
    end
  end

  // Quiet ports in reset
  ports_quiet_in_reset :
  assert property (@(posedge clk)
    rst_n || (!cmd_ready && !done_valid && !spad_rd_req_valid && !spad_wr_req_valid));

  // Command port
  cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, cmd_valid, cmd_ready, cmd_data
  ));
  cmd_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cmd_valid || (cmd_logn >= `GB_LOGN_MIN && cmd_logn <= `GB_LOGN_MAX));
  cmd_galois_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cmd_valid || (cmd_galois[0] && {1'b0, cmd_galois} < cmd_two_n));
  cmd_limbs_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cmd_valid || (cmd_dst - cmd_src >= SlotW'(cmd_lines) && cmd_src - cmd_dst >= SlotW'(cmd_lines)));
  open_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_fire || count_reg < 4'(Open));

  // Scratchpad requests hold until granted
  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_rd_req_valid, spad_rd_req_ready, spad_rd_req_slot
  ));
  write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_wr_req_valid, spad_wr_req_ready, {spad_wr_req_slot, spad_wr_req_wdata}
  ));

  // Read data returns exactly the read latency after its grant
  read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) spad_rd_rsp_valid == read_age_reg[RdLat-1]);

  // Line buffer credits
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg <= (BUF_ADDR_W + 1)'(BUF_DEPTH));

  // Read data always finds a free line
  buffer_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !spad_rd_rsp_valid || (buf_count < (BUF_ADDR_W + 1)'(BUF_DEPTH)));

  // Every destination line once, inside the oldest open command
  write_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_fire || write_count != 4'd0);
  write_in_destination :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_fire || write_in_limb);
  write_once :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_fire || (write_seen & write_bit) == '0);

  // One completion per command, in order, after all its lines
  done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || count_reg != 4'd0);
  last_write_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !command_done || tag_head_valid);
  tags_match_open :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count == write_count);
  done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || done_tag == head_tag);
  done_after_all_lines :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || written_reg == head_full);

endmodule

bind gb_auto gb_auto_chk #(
    .BUF_DEPTH (BUF_DEPTH),
    .BUF_ADDR_W(BUF_ADDR_W)
) u_gb_auto_chk (
    .*,
    .buf_count(u_obuf.count_reg)
);
