// DMA limb read engine
`include "gb_defs.vh"

module gb_dma_rd #(
    parameter integer LINES        = 4,
    parameter integer LINE_ADDR_W  = 2,
    parameter integer QUEUE_DEPTH  = 4,
    parameter integer QUEUE_ADDR_W = 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire [     `GB_TAG_W-1:0] cmd_tag,
    input  wire [    `GB_LOGN_W-1:0] cmd_logn,
    input  wire [    `GB_SLOT_W-1:0] cmd_slot,
    input  wire [`GB_AXI_ADDR_W-1:0] cmd_addr,
    output wire                      ar_valid,
    input  wire                      ar_ready,
    output wire [`GB_AXI_ADDR_W-1:0] ar_addr,
    input  wire                      beat_valid,
    input  wire [`GB_AXI_DATA_W-1:0] beat_data,
    input  wire [               1:0] beat_resp,
    output wire                      beat_space,
    output wire                      line_valid,
    input  wire                      line_take,
    output wire [    `GB_LINE_W-1:0] line_data,
    output wire [    `GB_SLOT_W-1:0] line_slot,
    output wire                      line_last,
    output wire [     `GB_TAG_W-1:0] line_tag,
    output wire [               1:0] line_resp
);

  localparam integer SLICES = `GB_LINE_W / `GB_AXI_DATA_W;
  localparam integer SLICE_W = 5;
  localparam integer LINE_INDEX_W = 8;
  localparam integer TRACK_W = `GB_TAG_W + `GB_LOGN_W + `GB_SLOT_W;
  localparam integer LAST_SLICE_INT = SLICES - 1;
  localparam integer BEAT_SPACE_INT = LINES - 1;
  localparam [SLICE_W-1:0] LAST_SLICE = LAST_SLICE_INT[SLICE_W-1:0];
  localparam [LINE_ADDR_W:0] BEAT_SPACE_LIMIT = BEAT_SPACE_INT[LINE_ADDR_W:0];

  wire                    bgen_ready;
  wire                    track_ready;
  // Beats arrive only for limbs already queued, so the head is always valid when used
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    track_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    track_pop;
  wire [     TRACK_W-1:0] track_data;
  wire [   `GB_TAG_W-1:0] track_tag;
  wire [  `GB_LOGN_W-1:0] track_logn;
  wire [  `GB_SLOT_W-1:0] track_slot;
  reg  [LINE_INDEX_W-1:0] track_last_line;

  reg  [     SLICE_W-1:0] slice_reg;
  reg  [LINE_INDEX_W-1:0] line_index_reg;
  reg  [             1:0] resp_reg;
  reg  [ LINE_ADDR_W-1:0] fill_entry_reg;
  reg  [ LINE_ADDR_W-1:0] drain_entry_reg;
  reg  [   LINE_ADDR_W:0] complete_reg;
  reg                     head_valid_reg;

  reg  [  `GB_SLOT_W-1:0] entry_slot_reg  [0:LINES-1];
  reg                     entry_last_reg  [0:LINES-1];
  reg  [   `GB_TAG_W-1:0] entry_tag_reg   [0:LINES-1];
  reg  [             1:0] entry_resp_reg  [0:LINES-1];
  reg  [  `GB_SLOT_W-1:0] head_slot_reg;
  reg                     head_last_reg;
  reg  [   `GB_TAG_W-1:0] head_tag_reg;
  reg  [             1:0] head_resp_reg;

  wire [             1:0] beat_rank;
  wire [             1:0] resp_worst;
  wire                    line_done;
  wire                    limb_done;
  wire                    drain;

  // Accept a command into both queues
  assign cmd_ready = bgen_ready && track_ready;

  gb_dma_bgen #(
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .QUEUE_ADDR_W(QUEUE_ADDR_W)
  ) u_bgen (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_valid && track_ready),
      .push_ready(bgen_ready),
      .push_addr (cmd_addr),
      .push_logn (cmd_logn),
      .req_valid (ar_valid),
      .req_ready (ar_ready),
      .req_addr  (ar_addr)
  );

  // The read data side follows the same command order
  gb_fifo #(
      .WIDTH (TRACK_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_valid && bgen_ready),
      .push_ready(track_ready),
      .push_data ({cmd_tag, cmd_logn, cmd_slot}),
      .pop_valid (track_valid),
      .pop_ready (track_pop),
      .pop_data  (track_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign track_slot = track_data[`GB_SLOT_W-1:0];
  assign track_logn = track_data[`GB_SLOT_W+:`GB_LOGN_W];
  assign track_tag  = track_data[TRACK_W-1-:`GB_TAG_W];

  // Count lines per limb
  always @(*) begin
    case (track_logn)
      5'd13:   track_last_line = 8'd31;
      5'd14:   track_last_line = 8'd63;
      5'd15:   track_last_line = 8'd127;
      5'd16:   track_last_line = 8'd255;
      default: track_last_line = 8'd15;
    endcase
  end

  // Rank responses, DECERR over SLVERR over OKAY
  assign beat_rank  = beat_resp[1] ? beat_resp : `GB_RESP_OKAY;
  assign resp_worst = (beat_rank > resp_reg) ? beat_rank : resp_reg;

  assign line_done  = beat_valid && (slice_reg == LAST_SLICE);
  assign limb_done  = line_done && (line_index_reg == track_last_line);
  assign track_pop  = limb_done;

  // Walk the slices and lines of the head limb
  always @(posedge clk) begin
    if (!rst_n) begin
      slice_reg      <= {SLICE_W{1'b0}};
      line_index_reg <= {LINE_INDEX_W{1'b0}};
      resp_reg       <= `GB_RESP_OKAY;
      fill_entry_reg <= {LINE_ADDR_W{1'b0}};
    end else if (beat_valid) begin
      if (line_done) begin
        slice_reg      <= {SLICE_W{1'b0}};
        line_index_reg <= limb_done ? {LINE_INDEX_W{1'b0}} : line_index_reg + 1'b1;
        resp_reg       <= limb_done ? `GB_RESP_OKAY : resp_worst;
        fill_entry_reg <= fill_entry_reg + 1'b1;
      end else begin
        slice_reg <= slice_reg + 1'b1;
        resp_reg  <= resp_worst;
      end
    end
  end

  // Record each completed line
  always @(posedge clk) begin
    if (line_done) begin
      entry_slot_reg[fill_entry_reg] <= track_slot + {{(`GB_SLOT_W - LINE_INDEX_W) {1'b0}}, line_index_reg};
      entry_last_reg[fill_entry_reg] <= limb_done;
      entry_tag_reg[fill_entry_reg] <= track_tag;
      entry_resp_reg[fill_entry_reg] <= resp_worst;
    end
  end

  // Store beats by slice
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      gb_ram_1r1w #(
          .WIDTH (`GB_AXI_DATA_W),
          .DEPTH (LINES),
          .ADDR_W(LINE_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (drain),
          .rd_addr(drain_entry_reg),
          .rd_data(line_data[slice*`GB_AXI_DATA_W+:`GB_AXI_DATA_W]),
          .wr_en  (beat_valid && (slice_reg == slice)),
          .wr_addr(fill_entry_reg),
          .wr_data(beat_data)
      );
    end
  endgenerate

  // Move the oldest complete line into the head
  assign drain = (complete_reg != {(LINE_ADDR_W + 1) {1'b0}}) && (!head_valid_reg || line_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg    <= {(LINE_ADDR_W + 1) {1'b0}};
      drain_entry_reg <= {LINE_ADDR_W{1'b0}};
      head_valid_reg  <= 1'b0;
    end else begin
      complete_reg <= complete_reg + {{LINE_ADDR_W{1'b0}}, line_done} -
          {{LINE_ADDR_W{1'b0}}, drain};
      if (drain) begin
        drain_entry_reg <= drain_entry_reg + 1'b1;
      end
      if (drain) begin
        head_valid_reg <= 1'b1;
      end else if (line_take) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (drain) begin
      head_slot_reg <= entry_slot_reg[drain_entry_reg];
      head_last_reg <= entry_last_reg[drain_entry_reg];
      head_tag_reg  <= entry_tag_reg[drain_entry_reg];
      head_resp_reg <= entry_resp_reg[drain_entry_reg];
    end
  end

  // Leave one free entry for the beat in the port's input stage
  assign beat_space = complete_reg < BEAT_SPACE_LIMIT;

  assign line_valid = head_valid_reg;
  assign line_slot  = head_slot_reg;
  assign line_last  = head_last_reg;
  assign line_tag   = head_tag_reg;
  assign line_resp  = head_resp_reg;

endmodule
