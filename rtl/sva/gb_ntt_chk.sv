// NTT engine checker
`include "gb_defs.vh"

module gb_ntt_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input logic [`GB_NTTC_W-1:0] cmd_data,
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
    // Internal view
    input logic                  fill_write,
    input logic [           1:0] fill_ctx,
    input logic                  fill_phase_b,
    input logic [           1:0] fill_write_buf,
    input logic [           1:0] drain_ctx,
    input logic                  drain_phase_b,
    input logic                  drain_read,
    input logic [           1:0] drain_read_buf,
    input logic                  read_valid,
    input logic [           1:0] read_buf,
    input logic                  write_valid,
    input logic [           1:0] write_buf
);

  localparam int Contexts = 4;
  localparam int Lines = 256;

  // Previous-cycle copies for the stability checks
  logic                       cmd_wait_reg;
  logic [     `GB_NTTC_W-1:0] cmd_data_reg;
  logic                       rd_wait_reg;
  logic [     `GB_SLOT_W-1:0] rd_slot_reg;
  logic                       wr_wait_reg;
  logic [     `GB_SLOT_W-1:0] wr_slot_reg;
  logic [     `GB_LINE_W-1:0] wr_data_reg;
  logic [`GB_SPAD_RD_LAT-1:0] rd_grant_pipe_reg;

  // Outstanding commands and their tags in order
  logic [                2:0] outstanding_reg;
  logic [      `GB_TAG_W-1:0] tag_fifo_reg      [Contexts];
  logic [                1:0] tag_head_reg;
  logic [                1:0] tag_tail_reg;

  // Each command's constants and the lines read in each phase
  logic [                1:0] ctx_tail_reg;
  logic [     `GB_SLOT_W-1:0] ctx_src_reg       [Contexts];
  logic [     `GB_SLOT_W-1:0] ctx_dst_reg       [Contexts];
  logic [     `GB_LOGN_W-1:0] ctx_logn_reg      [Contexts];
  logic                       ctx_inverse_reg   [Contexts];
  logic [          Lines-1:0] read_a_reg        [Contexts];
  logic [          Lines-1:0] read_b_reg        [Contexts];

  logic                       cmd_fire;
  logic [      `GB_TAG_W-1:0] head_tag;
  logic                       rd_fire;
  logic                       wr_fire;
  logic [     `GB_SLOT_W-1:0] rd_base;
  // Only the line index within the limb is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     `GB_SLOT_W-1:0] rd_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     `GB_SLOT_W-1:0] wr_base;
  logic [     `GB_SLOT_W-1:0] wr_offset;
  logic [     `GB_SLOT_W-1:0] limb_lines;
  logic                       wr_first_phase;
  logic                       rd_first_phase;
  logic                       wr_in_source;
  logic                       wr_line_read;

  assign cmd_fire = cmd_valid && cmd_ready;
  assign rd_fire  = spad_rd_req_valid && spad_rd_req_ready;
  assign wr_fire  = spad_wr_req_valid && spad_wr_req_ready;

  // Track requests held without a grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_wait_reg <= 1'b0;
      rd_wait_reg <= 1'b0;
      wr_wait_reg <= 1'b0;
      rd_grant_pipe_reg <= '0;
    end else begin
      cmd_wait_reg <= cmd_valid && !cmd_ready;
      rd_wait_reg <= spad_rd_req_valid && !spad_rd_req_ready;
      wr_wait_reg <= spad_wr_req_valid && !spad_wr_req_ready;
      rd_grant_pipe_reg <= {rd_grant_pipe_reg[`GB_SPAD_RD_LAT-2:0], rd_fire};
    end
    cmd_data_reg <= cmd_data;
    rd_slot_reg  <= spad_rd_req_slot;
    wr_slot_reg  <= spad_wr_req_slot;
    wr_data_reg  <= spad_wr_req_wdata;
  end

  // Keep commands and requests stable until taken
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_wait_reg || (cmd_valid && (cmd_data == cmd_data_reg)));

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_wait_reg || (spad_rd_req_valid && (spad_rd_req_slot == rd_slot_reg)));

  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_wait_reg || (spad_wr_req_valid && (spad_wr_req_slot == wr_slot_reg) &&
                       (spad_wr_req_wdata == wr_data_reg)));

  // Expect read data exactly the read latency after each grant
  a_rd_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_rd_rsp_valid == rd_grant_pipe_reg[`GB_SPAD_RD_LAT-1]);

  a_fill_matches_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write == spad_rd_rsp_valid);

  // Count commands and match completions in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 3'd0;
      tag_head_reg <= 2'd0;
      tag_tail_reg <= 2'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {2'd0, cmd_fire} - {2'd0, done_valid};
      if (cmd_fire) begin
        tag_tail_reg <= tag_tail_reg + 2'd1;
      end
      if (done_valid) begin
        tag_head_reg <= tag_head_reg + 2'd1;
      end
    end
    if (cmd_fire) begin
      tag_fifo_reg[tag_tail_reg] <= cmd_data[`GB_NTTC_TAG];
    end
  end

  assign head_tag = tag_fifo_reg[tag_head_reg];

  a_done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (outstanding_reg != 3'd0));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= 3'd4);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (done_tag == head_tag));

  // Record each command's source, destination and reads per phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_tail_reg <= 2'd0;
    end else if (cmd_fire) begin
      ctx_tail_reg <= ctx_tail_reg + 2'd1;
    end
    if (cmd_fire) begin
      ctx_src_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_SRC];
      ctx_dst_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_DST];
      ctx_logn_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_LOGN];
      ctx_inverse_reg[ctx_tail_reg] <= cmd_data[`GB_NTTC_DIR];
      read_a_reg[ctx_tail_reg] <= '0;
      read_b_reg[ctx_tail_reg] <= '0;
    end
    if (rd_fire) begin
      if (fill_phase_b) begin
        read_b_reg[fill_ctx][rd_offset[7:0]] <= 1'b1;
      end else begin
        read_a_reg[fill_ctx][rd_offset[7:0]] <= 1'b1;
      end
    end
  end

  assign rd_first_phase = (ctx_logn_reg[fill_ctx] == 5'd12) ||
                          (fill_phase_b == ctx_inverse_reg[fill_ctx]);
  assign rd_base = rd_first_phase ? ctx_src_reg[fill_ctx] : ctx_dst_reg[fill_ctx];
  assign rd_offset = spad_rd_req_slot - rd_base;

  assign limb_lines = 16'd1 << (ctx_logn_reg[drain_ctx] - 5'd8);
  assign wr_first_phase = (ctx_logn_reg[drain_ctx] == 5'd12) ||
                          (drain_phase_b == ctx_inverse_reg[drain_ctx]);
  assign wr_base = wr_first_phase ? ctx_src_reg[drain_ctx] : ctx_dst_reg[drain_ctx];
  assign wr_offset = spad_wr_req_slot - wr_base;
  assign wr_in_source = (spad_wr_req_slot >= wr_base) && (wr_offset < limb_lines);
  assign wr_line_read = drain_phase_b ? read_b_reg[drain_ctx][wr_offset[7:0]] :
                                        read_a_reg[drain_ctx][wr_offset[7:0]];

  // Read every line of a phase's source before that phase writes it
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_fire && wr_in_source) || wr_line_read);

  // Give each block buffer at most one user per cycle
  a_buffer_fill_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fill_write || !((read_valid && (read_buf == fill_write_buf)) ||
                       (write_valid && (write_buf == fill_write_buf)) ||
                       (drain_read && (drain_read_buf == fill_write_buf))));

  a_buffer_compute_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_valid && write_valid) || (read_buf != write_buf));

  a_buffer_drain_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !drain_read || !((read_valid && (read_buf == drain_read_buf)) ||
                       (write_valid && (write_buf == drain_read_buf))));

endmodule

bind gb_ntt gb_ntt_chk u_gb_ntt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .done_valid(done_valid),
    .done_tag(done_tag),
    .spad_rd_req_valid(spad_rd_req_valid),
    .spad_rd_req_ready(spad_rd_req_ready),
    .spad_rd_req_slot(spad_rd_req_slot),
    .spad_rd_rsp_valid(spad_rd_rsp_valid),
    .spad_wr_req_valid(spad_wr_req_valid),
    .spad_wr_req_ready(spad_wr_req_ready),
    .spad_wr_req_slot(spad_wr_req_slot),
    .spad_wr_req_wdata(spad_wr_req_wdata),
    .fill_write(fill_write),
    .fill_ctx(buf_ctx_reg[fill_buf_reg]),
    .fill_phase_b(fill_phase_b_reg),
    .fill_write_buf(fill_write_buf),
    .drain_ctx(drain_ctx),
    .drain_phase_b(buf_phase_b_reg[drain_buf_reg]),
    .drain_read(drain_read),
    .drain_read_buf(drain_read_buf),
    .read_valid(tok_read[0]),
    .read_buf(tok_read[2:1]),
    .write_valid(tok_release[0]),
    .write_buf(tok_release[2:1])
);
