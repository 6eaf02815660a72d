// Key expansion rejection sampler
`include "gb_defs.vh"

module gb_kexp_sampler (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [`GB_COEF_W-1:0] q,
    input  wire [          10:0] seg_last,
    input  wire                  block_valid,
    input  wire [        1343:0] block_data,
    output wire                  block_take,
    output wire                  seg_full,
    input  wire                  seg_grant,
    output wire [           3:0] seg_number,
    output wire [`GB_BANK_W-1:0] seg_data,
    output wire                  finish,
    output wire                  busy
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer SegCoefs = `GB_BANK_COEFS;
  localparam [5:0] SegFinal = 6'd31;
  localparam integer BlockBytes = 168;
  localparam integer ChunkW = 40;
  // Stream holds up to nine bytes left over plus one ten-byte fill
  localparam integer StreamW = 152;

  reg     [        1343:0] window_reg;
  reg     [           7:0] window_bytes_reg;
  reg     [   StreamW-1:0] stream_reg;
  reg     [           4:0] stream_bytes_reg;
  reg     [`GB_BANK_W-1:0] gather_reg;
  reg     [           5:0] gather_count_reg;
  reg     [          10:0] seg_reg;
  reg                      busy_reg;

  wire                     seg_pending = (gather_count_reg == 6'd32);
  wire                     seg_done = seg_pending && seg_grant;
  wire                     last_done = seg_done && (seg_reg == seg_last);
  wire    [           5:0] gather_base = seg_done ? 6'd0 : gather_count_reg;
  wire                     room = busy_reg && !last_done && (!seg_pending || seg_grant);

  reg     [           1:0] take;
  reg     [           1:0] accepted;
  reg     [     CoefW-1:0] first_value;
  reg     [   StreamW-1:0] stream_after;
  reg     [           4:0] stream_bytes_after;
  reg                      fill;
  reg     [           4:0] fill_bytes;
  reg     [           7:0] window_bytes_after;
  wire    [     CoefW-1:0] chunk0 = stream_reg[CoefW-1:0];
  wire    [     CoefW-1:0] chunk1 = stream_reg[ChunkW+:CoefW];
  wire                     accept0 = (take != 2'd0) && (chunk0 < q);
  wire                     accept1 = (take == 2'd2) && (chunk1 < q);
  integer                  i;

  assign seg_full   = seg_pending;
  assign seg_number = seg_reg[3:0];
  assign seg_data   = gather_reg;
  assign finish     = last_done;
  assign busy       = busy_reg && !last_done;

  // Take up to two chunks, one when the segment has one place left
  always @* begin
    if (!room || stream_bytes_reg < 5'd5) begin
      take = 2'd0;
    end else if (stream_bytes_reg < 5'd10 || gather_base == SegFinal) begin
      take = 2'd1;
    end else begin
      take = 2'd2;
    end
    accepted = {1'b0, accept0} + {1'b0, accept1};
    first_value = accept0 ? chunk0 : chunk1;

    case (take)
      2'd1: begin
        stream_after = stream_reg >> ChunkW;
        stream_bytes_after = stream_bytes_reg - 5'd5;
      end
      2'd2: begin
        stream_after = stream_reg >> (2 * ChunkW);
        stream_bytes_after = stream_bytes_reg - 5'd10;
      end
      default: begin
        stream_after = stream_reg;
        stream_bytes_after = stream_bytes_reg;
      end
    endcase

    // Refill the stream ten bytes at a time from the window
    fill = busy_reg && (window_bytes_reg != 8'd0) && (stream_bytes_after <= 5'd9);
    fill_bytes = (window_bytes_reg >= 8'd10) ? 5'd10 : window_bytes_reg[4:0];
    window_bytes_after = fill ? window_bytes_reg - {3'd0, fill_bytes} : window_bytes_reg;
  end

  assign block_take = busy_reg && !last_done && block_valid && (window_bytes_after == 8'd0);

  // Window and stream
  always @(posedge clk) begin
    if (block_take) begin
      window_reg <= block_data;
    end else if (fill) begin
      window_reg <= window_reg >> 80;
    end
    if (start) begin
      stream_reg <= {StreamW{1'b0}};
    end else if (fill) begin
      // Bytes above the count are zero, so the new bytes are ORed in place
      stream_reg <= stream_after | ({72'd0, window_reg[79:0]} << {stream_bytes_after, 3'b000});
    end else begin
      stream_reg <= stream_after;
    end
  end

  // Gather accepted values into a segment
  always @(posedge clk) begin
    for (i = 0; i < SegCoefs; i = i + 1) begin
      if (accepted != 2'd0 && gather_base == i[5:0]) begin
        gather_reg[CoefW*i+:CoefW] <= first_value;
      end else if (accepted == 2'd2 && gather_base + 6'd1 == i[5:0]) begin
        gather_reg[CoefW*i+:CoefW] <= chunk1;
      end
    end
  end

  // Counters
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      window_bytes_reg <= 8'd0;
      stream_bytes_reg <= 5'd0;
      gather_count_reg <= 6'd0;
      seg_reg <= 11'd0;
    end else if (start) begin
      busy_reg <= 1'b1;
      window_bytes_reg <= 8'd0;
      stream_bytes_reg <= 5'd0;
      gather_count_reg <= 6'd0;
      seg_reg <= 11'd0;
    end else begin
      if (last_done) begin
        busy_reg <= 1'b0;
      end
      window_bytes_reg <= block_take ? BlockBytes[7:0] : window_bytes_after;
      stream_bytes_reg <= stream_bytes_after + (fill ? fill_bytes : 5'd0);
      gather_count_reg <= gather_base + {4'd0, accepted};
      if (seg_done) begin
        seg_reg <= seg_reg + 11'd1;
      end
    end
  end

endmodule
