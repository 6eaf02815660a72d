// DMA limb write engine
`include "gb_defs.vh"

module gb_dma_wr #(
    parameter integer LINES        = 4,
    parameter integer LINE_ADDR_W  = 2,
    parameter integer QUEUE_DEPTH  = 4,
    parameter integer QUEUE_ADDR_W = 2,
    parameter integer DONE_DEPTH   = 8,
    parameter integer DONE_ADDR_W  = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire [     `GB_TAG_W-1:0] cmd_tag,
    input  wire [    `GB_LOGN_W-1:0] cmd_logn,
    input  wire [    `GB_SLOT_W-1:0] cmd_slot,
    input  wire [`GB_AXI_ADDR_W-1:0] cmd_addr,
    output wire                      aw_valid,
    input  wire                      aw_ready,
    output wire [`GB_AXI_ADDR_W-1:0] aw_addr,
    output wire                      spad_rd_req_valid,
    input  wire                      spad_rd_req_ready,
    output wire [    `GB_SLOT_W-1:0] spad_rd_req_slot,
    input  wire                      spad_rd_rsp_valid,
    input  wire [    `GB_LINE_W-1:0] spad_rd_rsp_data,
    output wire                      beat_valid,
    input  wire                      beat_ready,
    output wire [`GB_AXI_DATA_W-1:0] beat_data,
    output wire                      beat_last,
    input  wire                      b_valid,
    input  wire [               1:0] b_resp,
    output wire                      done_valid,
    input  wire                      done_ready,
    output wire [     `GB_TAG_W-1:0] done_tag,
    output wire [               1:0] done_resp
);

  localparam integer SLICES = `GB_LINE_W / `GB_AXI_DATA_W;
  localparam integer GROUPS = 3;
  localparam integer GROUP_SLICES = SLICES / GROUPS;
  localparam integer GROUP_W = 2;
  localparam integer INDEX_W = 3;
  localparam integer LINE_INDEX_W = 8;
  localparam integer BURST_COUNT_W = 9;
  localparam integer BURST_BEAT_W = 4;
  localparam integer LINE_Q_W = `GB_LOGN_W + `GB_SLOT_W;
  localparam integer RESP_Q_W = `GB_TAG_W + `GB_LOGN_W;
  localparam integer BEAT_DEPTH = 4;
  localparam integer BEAT_ADDR_W = 2;
  localparam integer LAST_GROUP_INT = GROUPS - 1;
  localparam integer LAST_INDEX_INT = GROUP_SLICES - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INT[GROUP_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_INDEX_INT[INDEX_W-1:0];
  localparam [LINE_ADDR_W:0] LINES_FULL = LINES[LINE_ADDR_W:0];
  localparam [BEAT_ADDR_W:0] BEAT_CREDIT = BEAT_DEPTH[BEAT_ADDR_W:0];

  wire                                bgen_ready;
  wire                                line_q_ready;
  wire                                resp_q_ready;

  wire                                line_q_valid;
  wire                                line_q_pop;
  wire    [             LINE_Q_W-1:0] line_q_data;
  wire    [           `GB_SLOT_W-1:0] line_q_slot;
  wire    [           `GB_LOGN_W-1:0] line_q_logn;
  reg     [         LINE_INDEX_W-1:0] line_q_last;

  // Write responses arrive only for queued limbs
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                resp_q_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                resp_q_pop;
  wire    [             RESP_Q_W-1:0] resp_q_data;
  wire    [            `GB_TAG_W-1:0] resp_q_tag;
  wire    [           `GB_LOGN_W-1:0] resp_q_logn;
  reg     [        BURST_COUNT_W-1:0] resp_q_last;

  reg                                 req_valid_reg;
  reg     [           `GB_SLOT_W-1:0] req_slot_reg;
  reg     [         LINE_INDEX_W-1:0] req_line_reg;
  reg     [            LINE_ADDR_W:0] used_reg;
  wire                                req_launch;
  wire                                line_free;

  reg     [          LINE_ADDR_W-1:0] fill_entry_reg;
  reg     [          LINE_ADDR_W-1:0] drain_entry_reg;
  reg     [            LINE_ADDR_W:0] filled_reg;

  reg     [              GROUP_W-1:0] group_reg;
  reg     [              INDEX_W-1:0] index_reg;
  reg     [         BURST_BEAT_W-1:0] burst_beat_reg;
  wire                                read_issue;
  wire    [               SLICES-1:0] read_enable;
  wire    [           `GB_LINE_W-1:0] slice_data;

  reg                                 stage1_valid_reg;
  reg     [              GROUP_W-1:0] stage1_group_reg;
  reg     [              INDEX_W-1:0] stage1_index_reg;
  reg                                 stage1_last_reg;
  reg                                 stage2_valid_reg;
  reg     [              GROUP_W-1:0] stage2_group_reg;
  reg                                 stage2_last_reg;
  reg     [       `GB_AXI_DATA_W-1:0] group_data_reg   [0:GROUPS-1];
  reg     [       `GB_AXI_DATA_W-1:0] stage2_data;
  wire    [            BEAT_ADDR_W:0] beat_count;

  reg     [        BURST_COUNT_W-1:0] b_count_reg;
  reg     [                      1:0] b_resp_reg;
  wire    [                      1:0] b_rank;
  wire    [                      1:0] b_worst;
  wire                                limb_b_done;

  reg     [GROUPS*`GB_AXI_DATA_W-1:0] group_select;

  integer                             group;
  integer                             index;

  // Accept a command into all three queues
  assign cmd_ready = bgen_ready && line_q_ready && resp_q_ready;

  gb_dma_bgen #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .QUEUE_ADDR_W(QUEUE_ADDR_W)
  ) u_bgen (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_valid && line_q_ready && resp_q_ready),
      .push_ready(bgen_ready),
      .push_addr (cmd_addr),
      .push_logn (cmd_logn),
      .req_valid (aw_valid),
      .req_ready (aw_ready),
      .req_addr  (aw_addr)
  );

  gb_fifo #(
      .WIDTH (LINE_Q_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_line_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_valid && bgen_ready && resp_q_ready),
      .push_ready(line_q_ready),
      .push_data ({cmd_logn, cmd_slot}),
      .pop_valid (line_q_valid),
      .pop_ready (line_q_pop),
      .pop_data  (line_q_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gb_fifo #(
      .WIDTH (RESP_Q_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_resp_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_valid && bgen_ready && line_q_ready),
      .push_ready(resp_q_ready),
      .push_data ({cmd_tag, cmd_logn}),
      .pop_valid (resp_q_valid),
      .pop_ready (resp_q_pop),
      .pop_data  (resp_q_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign line_q_slot = line_q_data[`GB_SLOT_W-1:0];
  assign line_q_logn = line_q_data[LINE_Q_W-1:`GB_SLOT_W];
  assign resp_q_logn = resp_q_data[`GB_LOGN_W-1:0];
  assign resp_q_tag  = resp_q_data[RESP_Q_W-1:`GB_LOGN_W];

  // Count lines and bursts per limb
  always @(*) begin
    case (line_q_logn)
      5'd13:   line_q_last = 8'd31;
      5'd14:   line_q_last = 8'd63;
      5'd15:   line_q_last = 8'd127;
      5'd16:   line_q_last = 8'd255;
      default: line_q_last = 8'd15;
    endcase
  end

  always @(*) begin
    case (resp_q_logn)
      5'd13:   resp_q_last = 9'd35;
      5'd14:   resp_q_last = 9'd71;
      5'd15:   resp_q_last = 9'd143;
      5'd16:   resp_q_last = 9'd287;
      default: resp_q_last = 9'd17;
    endcase
  end

  // Request lines while the buffer has room
  assign req_launch = line_q_valid && (used_reg != LINES_FULL) &&
      (!req_valid_reg || spad_rd_req_ready);
  assign line_q_pop = req_launch && (req_line_reg == line_q_last);
  assign line_free = read_issue && (group_reg == LAST_GROUP) && (index_reg == LAST_INDEX);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_line_reg  <= {LINE_INDEX_W{1'b0}};
      used_reg      <= {(LINE_ADDR_W + 1) {1'b0}};
    end else begin
      if (req_launch) begin
        req_valid_reg <= 1'b1;
        req_line_reg  <= line_q_pop ? {LINE_INDEX_W{1'b0}} : req_line_reg + 1'b1;
      end else if (spad_rd_req_ready) begin
        req_valid_reg <= 1'b0;
      end
      used_reg <= used_reg + {{LINE_ADDR_W{1'b0}}, req_launch} - {{LINE_ADDR_W{1'b0}}, line_free};
    end
  end

  always @(posedge clk) begin
    if (req_launch) begin
      req_slot_reg <= line_q_slot + {{(`GB_SLOT_W - LINE_INDEX_W) {1'b0}}, req_line_reg};
    end
  end

  assign spad_rd_req_valid = rst_n && req_valid_reg;
  assign spad_rd_req_slot  = req_slot_reg;

  // Track lines in the buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_entry_reg  <= {LINE_ADDR_W{1'b0}};
      drain_entry_reg <= {LINE_ADDR_W{1'b0}};
      filled_reg      <= {(LINE_ADDR_W + 1) {1'b0}};
    end else begin
      if (spad_rd_rsp_valid) begin
        fill_entry_reg <= fill_entry_reg + 1'b1;
      end
      if (line_free) begin
        drain_entry_reg <= drain_entry_reg + 1'b1;
      end
      filled_reg <= filled_reg + {{LINE_ADDR_W{1'b0}}, spad_rd_rsp_valid} -
          {{LINE_ADDR_W{1'b0}}, line_free};
    end
  end

  // Store lines by slice
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam integer SLICE_GROUP = slice / GROUP_SLICES;
      localparam integer SLICE_INDEX = slice % GROUP_SLICES;

      assign read_enable[slice] = read_issue && (group_reg == SLICE_GROUP[GROUP_W-1:0]) &&
          (index_reg == SLICE_INDEX[INDEX_W-1:0]);

      gb_ram_1r1w #(
          .WIDTH (`GB_AXI_DATA_W),
          .DEPTH (LINES),
          .ADDR_W(LINE_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (read_enable[slice]),
          .rd_addr(drain_entry_reg),
          .rd_data(slice_data[slice*`GB_AXI_DATA_W+:`GB_AXI_DATA_W]),
          .wr_en  (spad_rd_rsp_valid),
          .wr_addr(fill_entry_reg),
          .wr_data(spad_rd_rsp_data[slice*`GB_AXI_DATA_W+:`GB_AXI_DATA_W])
      );
    end
  endgenerate

  // Read one slice per beat while the beat queue has credit
  assign read_issue = (filled_reg != {(LINE_ADDR_W + 1) {1'b0}}) &&
      ((beat_count + {{BEAT_ADDR_W{1'b0}}, stage1_valid_reg} +
        {{BEAT_ADDR_W{1'b0}}, stage2_valid_reg}) < BEAT_CREDIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      group_reg      <= {GROUP_W{1'b0}};
      index_reg      <= {INDEX_W{1'b0}};
      burst_beat_reg <= {BURST_BEAT_W{1'b0}};
    end else if (read_issue) begin
      burst_beat_reg <= burst_beat_reg + 1'b1;
      if (index_reg == LAST_INDEX) begin
        index_reg <= {INDEX_W{1'b0}};
        group_reg <= (group_reg == LAST_GROUP) ? {GROUP_W{1'b0}} : group_reg + 1'b1;
      end else begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  // Select the slice in two registered steps, six to one per group and then three to one
  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= read_issue;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      stage1_group_reg <= group_reg;
      stage1_index_reg <= index_reg;
      stage1_last_reg  <= (burst_beat_reg == {BURST_BEAT_W{1'b1}});
    end
    if (stage1_valid_reg) begin
      stage2_group_reg <= stage1_group_reg;
      stage2_last_reg  <= stage1_last_reg;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_data_reg[group] <= group_select[group*`GB_AXI_DATA_W+:`GB_AXI_DATA_W];
      end
    end
  end

  always @(*) begin
    group_select = {(GROUPS * `GB_AXI_DATA_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (index = 0; index < GROUP_SLICES; index = index + 1) begin
        if (stage1_index_reg == index[INDEX_W-1:0]) begin
          group_select[group*`GB_AXI_DATA_W+:`GB_AXI_DATA_W] =
              slice_data[(group*GROUP_SLICES+index)*`GB_AXI_DATA_W+:`GB_AXI_DATA_W];
        end
      end
    end
  end

  always @(*) begin
    case (stage2_group_reg)
      2'd1:    stage2_data = group_data_reg[1];
      2'd2:    stage2_data = group_data_reg[2];
      default: stage2_data = group_data_reg[0];
    endcase
  end

  // Queue beats for the W channel
  gb_fifo #(
      .WIDTH (`GB_AXI_DATA_W + 1),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_beat_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage2_valid_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued only against free credit, so the push always fits
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data ({stage2_last_reg, stage2_data}),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .pop_data  ({beat_last, beat_data}),
      .count     (beat_count)
  );

  // Collect write responses per limb
  assign b_rank = b_resp[1] ? b_resp : `GB_RESP_OKAY;
  assign b_worst = (b_rank > b_resp_reg) ? b_rank : b_resp_reg;
  assign limb_b_done = b_valid && (b_count_reg == resp_q_last);
  assign resp_q_pop = limb_b_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_count_reg <= {BURST_COUNT_W{1'b0}};
      b_resp_reg  <= `GB_RESP_OKAY;
    end else if (b_valid) begin
      b_count_reg <= limb_b_done ? {BURST_COUNT_W{1'b0}} : b_count_reg + 1'b1;
      b_resp_reg  <= limb_b_done ? `GB_RESP_OKAY : b_worst;
    end
  end

  gb_fifo #(
      .WIDTH (`GB_TAG_W + 2),
      .DEPTH (DONE_DEPTH),
      .ADDR_W(DONE_ADDR_W)
  ) u_done_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(limb_b_done),
      /* verilator lint_off PINCONNECTEMPTY */
      // The open-command limit keeps the queue from filling
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data ({resp_q_tag, b_worst}),
      .pop_valid (done_valid),
      .pop_ready (done_ready),
      .pop_data  ({done_tag, done_resp}),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
