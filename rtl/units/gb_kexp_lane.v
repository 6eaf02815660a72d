// Key expansion lane
`include "gb_defs.vh"

module gb_kexp_lane (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [        1599:0] start_state,
    input  wire [`GB_COEF_W-1:0] start_q,
    input  wire [`GB_LOGN_W-1:0] start_logn,
    input  wire [`GB_SLOT_W-1:0] start_slot,
    input  wire [ `GB_TAG_W-1:0] start_tag,
    output wire                  idle,
    output wire [ `GB_TAG_W-1:0] tag,
    output wire                  seg_req_valid,
    output wire [           2:0] seg_req_bank,
    output wire                  seg_req_buffer,
    output wire [`GB_BANK_W-1:0] seg_req_data,
    input  wire                  seg_grant,
    output wire                  line_ready,
    output wire                  line_buffer,
    output wire [`GB_SLOT_W-1:0] line_slot,
    output wire                  line_last,
    input  wire                  line_take,
    input  wire                  line_sent
);

  localparam integer SlotW = `GB_SLOT_W;
  localparam integer TagW = `GB_TAG_W;

  // Sampling context
  reg  [`GB_COEF_W-1:0] q_reg;
  reg  [          10:0] seg_last_reg;

  // Read-out context, and the next one while the last lines drain
  reg                   busy_reg;
  reg  [     SlotW-1:0] slot_reg;
  reg  [      TagW-1:0] tag_reg;
  reg  [           7:0] line_last_reg;
  reg                   next_valid_reg;
  reg  [     SlotW-1:0] next_slot_reg;
  reg  [      TagW-1:0] next_tag_reg;
  reg  [           7:0] next_line_last_reg;

  // Line buffers
  reg  [           1:0] full_reg;
  reg  [           1:0] ready_reg;
  reg                   read_buffer_reg;
  reg  [           7:0] read_line_reg;
  reg                   last_taken_reg;

  wire                  block_valid;
  wire                  block_take;
  wire [        1343:0] block_data;
  wire                  seg_full;
  wire [           3:0] seg_number;
  wire                  sample_finish;
  wire                  sample_busy;
  wire [           4:0] size_shift = 5'd16 - start_logn;
  wire [           7:0] start_line_last = 8'hFF >> size_shift;
  wire                  sent_buffer = ~read_buffer_reg;
  wire                  context_done = line_sent && last_taken_reg;
  wire                  load_current = !busy_reg || (context_done && !next_valid_reg);

  assign idle = !sample_busy && !next_valid_reg;
  assign tag = tag_reg;
  assign seg_req_bank = seg_number[2:0];
  assign seg_req_buffer = seg_number[3];
  assign seg_req_valid = seg_full && !full_reg[seg_number[3]];
  assign line_buffer = read_buffer_reg;
  assign line_slot = slot_reg + {{(SlotW - 8) {1'b0}}, read_line_reg};
  assign line_last = (read_line_reg == line_last_reg);

  // Hold the next limb's first line until the last line of this one is sent
  assign line_ready = busy_reg && !last_taken_reg && ready_reg[read_buffer_reg];

  gb_keccak_perm u_perm (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (start),
      .load_state (start_state),
      .halt       (sample_finish),
      .block_valid(block_valid),
      .block_take (block_take),
      .block_data (block_data)
  );

  gb_kexp_sampler u_sampler (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .q          (q_reg),
      .seg_last   (seg_last_reg),
      .block_valid(block_valid),
      .block_data (block_data),
      .block_take (block_take),
      .seg_full   (seg_full),
      .seg_grant  (seg_grant),
      .seg_number (seg_number),
      .seg_data   (seg_req_data),
      .finish     (sample_finish),
      .busy       (sample_busy)
  );

  // Sampling fields
  always @(posedge clk) begin
    if (start) begin
      q_reg <= start_q;
      seg_last_reg <= 11'h7FF >> size_shift;
    end
  end

  // Read-out fields
  always @(posedge clk) begin
    if (start && load_current) begin
      slot_reg <= start_slot;
      tag_reg <= start_tag;
      line_last_reg <= start_line_last;
    end else if (context_done) begin
      slot_reg <= next_slot_reg;
      tag_reg <= next_tag_reg;
      line_last_reg <= next_line_last_reg;
    end
    if (start && !load_current) begin
      next_slot_reg <= start_slot;
      next_tag_reg <= start_tag;
      next_line_last_reg <= start_line_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      read_line_reg <= 8'd0;
      last_taken_reg <= 1'b0;
    end else begin
      if (start && load_current) begin
        busy_reg <= 1'b1;
      end else if (context_done) begin
        busy_reg <= next_valid_reg;
      end
      if (start && !load_current) begin
        next_valid_reg <= 1'b1;
      end else if (context_done) begin
        next_valid_reg <= 1'b0;
      end
      if (context_done) begin
        read_line_reg  <= 8'd0;
        last_taken_reg <= 1'b0;
      end else if (line_take) begin
        read_line_reg  <= read_line_reg + 8'd1;
        last_taken_reg <= line_last;
      end
    end
  end

  // A buffer becomes readable one cycle after its last segment is granted,
  // because the segment reaches the RAM a cycle later. Every limb has an even
  // number of lines, so each limb starts in buffer 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 2'b00;
      ready_reg <= 2'b00;
      read_buffer_reg <= 1'b0;
    end else begin
      if (line_take) begin
        read_buffer_reg <= ~read_buffer_reg;
      end
      if (seg_grant && seg_number[2:0] == 3'd7) begin
        full_reg[seg_number[3]] <= 1'b1;
      end
      if (line_sent) begin
        full_reg[sent_buffer] <= 1'b0;
      end
      ready_reg[0] <= full_reg[0] && !(line_sent && !sent_buffer);
      ready_reg[1] <= full_reg[1] && !(line_sent && sent_buffer);
    end
  end

endmodule
