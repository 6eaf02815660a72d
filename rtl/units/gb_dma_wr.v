// DMA limb write engine
`include "gb_defs.vh"

module gb_dma_wr #(
    // Narrow the datapath only to lay the engine out at a reduced size. A line stays 18 beats
    // long, so the control is that of the full width.
    parameter integer BEAT_W       = `GB_AXI_DATA_W,
    parameter integer WORDS        = 64,
    parameter integer WORD_ADDR_W  = 6,
    parameter integer QUEUE_DEPTH  = 4,
    parameter integer QUEUE_ADDR_W = 2,
    parameter integer DONE_DEPTH   = 8,
    parameter integer DONE_ADDR_W  = 3
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        cmd_valid,
    output wire                                        cmd_ready,
    input  wire [                       `GB_TAG_W-1:0] cmd_tag,
    input  wire [                      `GB_LOGN_W-1:0] cmd_logn,
    input  wire [                      `GB_SLOT_W-1:0] cmd_slot,
    input  wire [                  `GB_AXI_ADDR_W-1:0] cmd_addr,
    output wire                                        aw_valid,
    input  wire                                        aw_ready,
    output wire [                  `GB_AXI_ADDR_W-1:0] aw_addr,
    output wire                                        spad_rd_req_valid,
    input  wire                                        spad_rd_req_ready,
    output wire [                      `GB_SLOT_W-1:0] spad_rd_req_slot,
    input  wire                                        spad_rd_rsp_valid,
    input  wire [`GB_LINE_W/`GB_AXI_DATA_W*BEAT_W-1:0] spad_rd_rsp_data,
    output wire                                        beat_valid,
    input  wire                                        beat_ready,
    output wire [                          BEAT_W-1:0] beat_data,
    output wire                                        beat_last,
    input  wire                                        b_valid,
    input  wire [                                 1:0] b_resp,
    output wire                                        done_valid,
    input  wire                                        done_ready,
    output wire [                       `GB_TAG_W-1:0] done_tag,
    output wire [                                 1:0] done_resp
);

  localparam integer SLICES = `GB_LINE_W / `GB_AXI_DATA_W;
  localparam integer LINE_W = SLICES * BEAT_W;
  localparam integer LINE_WORDS = SLICES / 2;
  localparam integer WORD_W = 2 * BEAT_W;
  localparam integer INDEX_W = 4;
  localparam integer LINE_INDEX_W = 8;
  localparam integer BURST_COUNT_W = 9;
  localparam integer BURST_BEAT_W = 4;
  localparam integer LINE_Q_W = `GB_LOGN_W + `GB_SLOT_W;
  localparam integer RESP_Q_W = `GB_TAG_W + `GB_LOGN_W;
  localparam integer BEAT_DEPTH = 4;
  localparam integer BEAT_ADDR_W = 2;
  localparam integer ROOM_INT = WORDS - LINE_WORDS;
  localparam integer OVERLAP_INT = `GB_SPAD_RD_LAT + 2;
  localparam [WORD_ADDR_W:0] ROOM_LIMIT = ROOM_INT[WORD_ADDR_W:0];
  localparam [WORD_ADDR_W:0] LINE_RESERVE = LINE_WORDS[WORD_ADDR_W:0];
  localparam [INDEX_W-1:0] LINE_WORD_COUNT = LINE_WORDS[INDEX_W-1:0];
  localparam [INDEX_W-1:0] OVERLAP = OVERLAP_INT[INDEX_W-1:0];
  localparam [BEAT_ADDR_W:0] BEAT_CREDIT = BEAT_DEPTH[BEAT_ADDR_W:0];

  wire                        bgen_ready;
  wire                        line_q_ready;
  wire                        resp_q_ready;

  wire                        line_q_valid;
  wire                        line_q_pop;
  wire    [     LINE_Q_W-1:0] line_q_data;
  wire    [   `GB_SLOT_W-1:0] line_q_slot;
  wire    [   `GB_LOGN_W-1:0] line_q_logn;
  reg     [ LINE_INDEX_W-1:0] line_q_last;

  // Write responses arrive only for queued limbs
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        resp_q_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        resp_q_pop;
  wire    [     RESP_Q_W-1:0] resp_q_data;
  wire    [    `GB_TAG_W-1:0] resp_q_tag;
  wire    [   `GB_LOGN_W-1:0] resp_q_logn;
  reg     [BURST_COUNT_W-1:0] resp_q_last;

  reg                         req_valid_reg;
  reg     [   `GB_SLOT_W-1:0] req_slot_reg;
  reg     [ LINE_INDEX_W-1:0] req_line_reg;
  reg     [              1:0] pending_reg;
  reg     [    WORD_ADDR_W:0] reserved_reg;
  wire                        req_launch;
  wire    [              2:0] lines_held;

  reg     [       LINE_W-1:0] capture_even_reg;
  reg     [       LINE_W-1:0] capture_odd_reg;
  reg     [              1:0] capture_full_reg;
  reg                         capture_wr_reg;
  reg                         capture_rd_reg;
  reg     [      INDEX_W-1:0] drain_left_reg;
  reg     [      INDEX_W-1:0] drain_index_reg;
  reg     [       WORD_W-1:0] drain_word;
  wire                        drain;
  wire                        drain_start;
  wire                        drain_end;

  reg     [    WORD_ADDR_W:0] fill_word_reg;
  reg     [    WORD_ADDR_W:0] read_word_reg;
  reg                         read_bank_reg;
  reg     [ BURST_BEAT_W-1:0] burst_beat_reg;
  wire                        read_issue;
  wire                        word_free;
  wire    [       WORD_W-1:0] word_data;

  reg                         stage_valid_reg;
  reg                         stage_bank_reg;
  reg                         stage_last_reg;
  wire    [    BEAT_ADDR_W:0] beat_count;

  reg     [BURST_COUNT_W-1:0] b_count_reg;
  reg     [              1:0] b_resp_reg;
  wire    [              1:0] b_rank;
  wire    [              1:0] b_worst;
  wire                        limb_b_done;

  integer                     word;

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

  // Keep up to two line reads in flight once the buffer has room for them
  // Each line owns one of two capture registers from its request until it has drained. A line
  // that is draining its last OVERLAP words counts as gone, because the earliest response to a
  // new request, a grant in the next cycle plus the read latency, then finds its register empty.
  assign lines_held = {1'b0, pending_reg} + {2'b00, capture_full_reg[0]} +
      {2'b00, capture_full_reg[1]} - {2'b00, drain && (drain_left_reg <= OVERLAP)};
  assign req_launch = line_q_valid && !req_valid_reg && (lines_held < 3'd2) &&
      (reserved_reg <= ROOM_LIMIT);
  assign line_q_pop = req_launch && (req_line_reg == line_q_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_line_reg  <= {LINE_INDEX_W{1'b0}};
      pending_reg   <= 2'd0;
    end else begin
      if (req_launch) begin
        req_valid_reg <= 1'b1;
        req_line_reg  <= line_q_pop ? {LINE_INDEX_W{1'b0}} : req_line_reg + 1'b1;
      end else if (spad_rd_req_ready) begin
        req_valid_reg <= 1'b0;
      end
      pending_reg <= pending_reg + {1'b0, req_launch} - {1'b0, spad_rd_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (req_launch) begin
      req_slot_reg <= line_q_slot + {{(`GB_SLOT_W - LINE_INDEX_W) {1'b0}}, req_line_reg};
    end
  end

  assign spad_rd_req_valid = rst_n && req_valid_reg;
  assign spad_rd_req_slot = req_slot_reg;

  // Reserve a line of words at the request, free each word after its second beat
  assign word_free = read_issue && read_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {(WORD_ADDR_W + 1) {1'b0}};
    end else begin
      reserved_reg <= reserved_reg + (req_launch ? LINE_RESERVE : {(WORD_ADDR_W + 1) {1'b0}}) -
          {{WORD_ADDR_W{1'b0}}, word_free};
    end
  end

  // Capture each line in turn, then drain the oldest into the buffer one beat pair per cycle
  assign drain = (drain_left_reg != {INDEX_W{1'b0}});
  assign drain_end = drain && (drain_left_reg == {{(INDEX_W - 1) {1'b0}}, 1'b1});
  assign drain_start = !drain && capture_full_reg[capture_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_full_reg <= 2'b00;
      capture_wr_reg   <= 1'b0;
      capture_rd_reg   <= 1'b0;
    end else begin
      if (drain_end) begin
        capture_full_reg[capture_rd_reg] <= 1'b0;
        capture_rd_reg                   <= !capture_rd_reg;
      end
      if (spad_rd_rsp_valid) begin
        capture_full_reg[capture_wr_reg] <= 1'b1;
        capture_wr_reg                   <= !capture_wr_reg;
      end
    end
  end

  // Write the two capture registers as separate flops
  // An array of two lines would be inferred as an 18,432-bit memory, which synthesis
  // refuses to keep in flops and no macro can take at the full line width.
  always @(posedge clk) begin
    if (spad_rd_rsp_valid && !capture_wr_reg) begin
      capture_even_reg <= spad_rd_rsp_data;
    end
    if (spad_rd_rsp_valid && capture_wr_reg) begin
      capture_odd_reg <= spad_rd_rsp_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_left_reg  <= {INDEX_W{1'b0}};
      drain_index_reg <= {INDEX_W{1'b0}};
      fill_word_reg   <= {(WORD_ADDR_W + 1) {1'b0}};
    end else begin
      if (drain_start) begin
        drain_left_reg  <= LINE_WORD_COUNT;
        drain_index_reg <= {INDEX_W{1'b0}};
      end else if (drain) begin
        drain_left_reg  <= drain_left_reg - 1'b1;
        drain_index_reg <= drain_index_reg + 1'b1;
      end
      if (drain) begin
        fill_word_reg <= fill_word_reg + 1'b1;
      end
    end
  end

  wire [LINE_W-1:0] drain_line = capture_rd_reg ? capture_odd_reg : capture_even_reg;

  always @(*) begin
    drain_word = drain_line[0+:WORD_W];
    for (word = 1; word < LINE_WORDS; word = word + 1) begin
      if (drain_index_reg == word[INDEX_W-1:0]) begin
        drain_word = drain_line[word*WORD_W+:WORD_W];
      end
    end
  end

  // Keep beat pairs in two banks, even beats in bank 0
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      gb_ram_1r1w #(
          .WIDTH (BEAT_W),
          .DEPTH (WORDS),
          .ADDR_W(WORD_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (read_issue && (read_bank_reg == bank[0])),
          .rd_addr(read_word_reg[WORD_ADDR_W-1:0]),
          .rd_data(word_data[bank*BEAT_W+:BEAT_W]),
          .wr_en  (drain),
          .wr_addr(fill_word_reg[WORD_ADDR_W-1:0]),
          .wr_data(drain_word[bank*BEAT_W+:BEAT_W])
      );
    end
  endgenerate

  // Read one beat per cycle while the beat queue has credit
  assign read_issue = (fill_word_reg != read_word_reg) &&
      ((beat_count + {{BEAT_ADDR_W{1'b0}}, stage_valid_reg}) < BEAT_CREDIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_word_reg   <= {(WORD_ADDR_W + 1) {1'b0}};
      read_bank_reg   <= 1'b0;
      burst_beat_reg  <= {BURST_BEAT_W{1'b0}};
      stage_valid_reg <= 1'b0;
    end else begin
      if (read_issue) begin
        read_bank_reg  <= !read_bank_reg;
        burst_beat_reg <= burst_beat_reg + 1'b1;
      end
      if (word_free) begin
        read_word_reg <= read_word_reg + 1'b1;
      end
      stage_valid_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      stage_bank_reg <= read_bank_reg;
      stage_last_reg <= (burst_beat_reg == {BURST_BEAT_W{1'b1}});
    end
  end

  // Queue beats for the W channel
  gb_fifo #(
      .WIDTH (BEAT_W + 1),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_beat_q (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(stage_valid_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued only against free credit, so the push always fits
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data({
        stage_last_reg, stage_bank_reg ? word_data[BEAT_W+:BEAT_W] : word_data[0+:BEAT_W]
      }),
      .pop_valid(beat_valid),
      .pop_ready(beat_ready),
      .pop_data({beat_last, beat_data}),
      .count(beat_count)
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
