// NTT block buffer bit slice
`include "gb_defs.vh"

module gb_xpose_slice #(
    parameter integer SLICE_W = 12,
    parameter integer BANKS   = 8,
    parameter integer ROW_W   = 4
) (
    input  wire                                clk,
    // Butterfly results, registered for the bank write
    input  wire                                wr_cross,
    input  wire                                wr_pair,
    input  wire                                wr_upper_bank,
    input  wire                                wr_parity,
    input  wire [                         2:0] wr_shift,
    input  wire [`GB_LINE_COEFS/2*SLICE_W-1:0] wr_u,
    input  wire [`GB_LINE_COEFS/2*SLICE_W-1:0] wr_v,
    // Bank access, with the write data picked per bank
    input  wire [                   BANKS-1:0] bank_en,
    input  wire [                   BANKS-1:0] bank_we,
    input  wire [             BANKS*ROW_W-1:0] bank_addr,
    input  wire [                   BANKS-1:0] bank_fill,
    input  wire [                   BANKS-1:0] bank_upper,
    input  wire [  `GB_LINE_COEFS*SLICE_W-1:0] fill_data,
    // Operand selection of the bank read one cycle earlier
    input  wire                                rd_valid,
    input  wire [                         1:0] rd_buf,
    input  wire                                rd_cross,
    input  wire [                         1:0] rd_buf2,
    input  wire                                rd_pair,
    input  wire                                rd_swap,
    input  wire [                         2:0] rd_shift,
    output reg  [`GB_LINE_COEFS/2*SLICE_W-1:0] rd_u,
    output reg  [`GB_LINE_COEFS/2*SLICE_W-1:0] rd_v,
    // Drain selection, held until the next drain read
    input  wire [                         1:0] drain_buf,
    input  wire                                drain_swap,
    output wire [  `GB_LINE_COEFS*SLICE_W-1:0] drain_data
);

  localparam integer Lanes = `GB_LINE_COEFS / 2;
  localparam integer HalfW = Lanes * SLICE_W;
  localparam integer LineW = 2 * HalfW;
  localparam integer Rows = 1 << ROW_W;
  localparam integer Shifts = 8;

  reg     [HalfW-1:0] wreg_data0_reg;
  reg     [HalfW-1:0] wreg_data1_reg;
  reg     [LineW-1:0] wr_line_data;
  reg     [LineW-1:0] rd_line_data;
  reg     [HalfW-1:0] next_u;
  reg     [HalfW-1:0] next_v;
  wire    [HalfW-1:0] bank_wdata     [0:BANKS-1];
  wire    [HalfW-1:0] bank_rdata     [0:BANKS-1];
  wire    [HalfW-1:0] rd_bank0;
  wire    [HalfW-1:0] rd_bank1;
  wire    [HalfW-1:0] rd_cross_u;
  wire    [HalfW-1:0] rd_cross_v;
  wire    [HalfW-1:0] drain_bank0;
  wire    [HalfW-1:0] drain_bank1;

  integer             p;
  integer             b;
  integer             wr_shift_index;
  integer             rd_shift_index;
  genvar r;

  // Insert a zero at bit k of b
  function integer spread;
    input integer lane;
    input integer bit_pos;
    begin
      spread = ((lane >> bit_pos) << (bit_pos + 1)) | (lane & ((1 << bit_pos) - 1));
    end
  endfunction

  // Remove bit k of p
  function integer squeeze;
    input integer pos;
    input integer bit_pos;
    begin
      squeeze = ((pos >> (bit_pos + 1)) << bit_pos) | (pos & ((1 << bit_pos) - 1));
    end
  endfunction

  // Permute results into bank order
  always @(*) begin
    wr_line_data = {LineW{1'b0}};
    for (p = 0; p < 2 * Lanes; p = p + 1) begin
      for (wr_shift_index = 0; wr_shift_index < Shifts; wr_shift_index = wr_shift_index + 1) begin
        if (wr_shift == wr_shift_index[2:0]) begin
          if (((p >> wr_shift_index) & 1) != 0) begin
            wr_line_data[p*SLICE_W+:SLICE_W] = wr_v[squeeze(p, wr_shift_index)*SLICE_W+:SLICE_W];
          end else begin
            wr_line_data[p*SLICE_W+:SLICE_W] = wr_u[squeeze(p, wr_shift_index)*SLICE_W+:SLICE_W];
          end
        end
      end
    end
  end

  // A cross write puts u into one bank of the first buffer and v into the same bank of the second
  // Keep the two bank registers apart, because an indexed pair would be inferred as a memory.
  always @(posedge clk) begin
    if (wr_cross) begin
      wreg_data0_reg <= wr_u;
      wreg_data1_reg <= wr_v;
    end else if (wr_pair) begin
      wreg_data0_reg <= wr_upper_bank ? wr_v : wr_u;
      wreg_data1_reg <= wr_upper_bank ? wr_u : wr_v;
    end else begin
      wreg_data0_reg <= wr_parity ? wr_line_data[HalfW+:HalfW] : wr_line_data[0+:HalfW];
      wreg_data1_reg <= wr_parity ? wr_line_data[0+:HalfW] : wr_line_data[HalfW+:HalfW];
    end
  end

  // Instantiate two banks per buffer
  generate
    for (r = 0; r < BANKS; r = r + 1) begin : g_bank
      assign bank_wdata[r] = bank_fill[r] ?
          (bank_upper[r] ? fill_data[HalfW+:HalfW] : fill_data[0+:HalfW]) :
          (bank_upper[r] ? wreg_data1_reg : wreg_data0_reg);

      gb_ram_sp #(
          .WIDTH (HalfW),
          .DEPTH (Rows),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[r]),
          .we   (bank_we[r]),
          .addr (bank_addr[r*ROW_W+:ROW_W]),
          .wdata(bank_wdata[r]),
          .rdata(bank_rdata[r])
      );
    end
  endgenerate

  // Unswap the read banks
  assign rd_bank0 = bank_rdata[{rd_buf, 1'b0}];
  assign rd_bank1 = bank_rdata[{rd_buf, 1'b1}];
  assign rd_cross_u = bank_rdata[{rd_buf, rd_swap}];
  assign rd_cross_v = bank_rdata[{rd_buf2, rd_swap}];
  assign drain_bank0 = bank_rdata[{drain_buf, 1'b0}];
  assign drain_bank1 = bank_rdata[{drain_buf, 1'b1}];
  assign drain_data = drain_swap ? {drain_bank0, drain_bank1} : {drain_bank1, drain_bank0};

  // Permute the line into butterfly operands
  always @(*) begin
    rd_line_data = rd_swap ? {rd_bank0, rd_bank1} : {rd_bank1, rd_bank0};
    next_u = rd_line_data[0+:HalfW];
    next_v = rd_line_data[HalfW+:HalfW];
    if (rd_cross) begin
      next_u = rd_cross_u;
      next_v = rd_cross_v;
    end else if (!rd_pair) begin
      for (b = 0; b < Lanes; b = b + 1) begin
        for (rd_shift_index = 0; rd_shift_index < Shifts; rd_shift_index = rd_shift_index + 1) begin
          if (rd_shift == rd_shift_index[2:0]) begin
            next_u[b*SLICE_W+:SLICE_W] = rd_line_data[spread(b, rd_shift_index)*SLICE_W+:SLICE_W];
            next_v[b*SLICE_W+:SLICE_W] =
                rd_line_data[(spread(b, rd_shift_index)+(1<<rd_shift_index))*SLICE_W+:SLICE_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_u <= next_u;
      rd_v <= next_v;
    end
  end

endmodule
