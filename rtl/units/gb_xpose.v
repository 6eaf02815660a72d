// NTT block buffer
`include "gb_defs.vh"

module gb_xpose (
    input  wire                    clk,
    input  wire                    rst_n,
    // Fill from the scratchpad, one line per cycle
    input  wire                    fill_valid,
    input  wire [             1:0] fill_buf,
    input  wire [             3:0] fill_line,
    input  wire [  `GB_LINE_W-1:0] fill_data,
    // Drain to the scratchpad, data one cycle after the request
    input  wire                    drain_valid,
    input  wire [             1:0] drain_buf,
    input  wire [             3:0] drain_line,
    output wire [  `GB_LINE_W-1:0] drain_data,
    // Butterfly operands, registered two cycles after the request
    input  wire                    rd_valid,
    input  wire [             1:0] rd_buf,
    input  wire                    rd_cross,
    input  wire [             1:0] rd_buf2,
    input  wire                    rd_pair,
    input  wire [             3:0] rd_line,
    input  wire [             3:0] rd_line2,
    input  wire                    rd_half,
    input  wire [             2:0] rd_shift,
    output reg  [`GB_LINE_W/2-1:0] rd_u,
    output reg  [`GB_LINE_W/2-1:0] rd_v,
    // Butterfly results, written one cycle after the request
    input  wire                    wr_valid,
    input  wire [             1:0] wr_buf,
    input  wire                    wr_cross,
    input  wire [             1:0] wr_buf2,
    input  wire                    wr_pair,
    input  wire [             3:0] wr_line,
    input  wire [             3:0] wr_line2,
    input  wire                    wr_half,
    input  wire [             2:0] wr_shift,
    input  wire [`GB_LINE_W/2-1:0] wr_u,
    input  wire [`GB_LINE_W/2-1:0] wr_v
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer LineW = `GB_LINE_W;
  localparam integer HalfW = LineW / 2;
  localparam integer Lanes = 128;
  localparam integer Buffers = 4;
  localparam integer Banks = 2 * Buffers;
  localparam integer Rows = 16;
  localparam integer RowW = 4;
  localparam integer Shifts = 8;

  // Write stage
  reg                 wreg_valid_reg;
  reg     [      1:0] wreg_buf_reg;
  reg                 wreg_cross_reg;
  reg     [      1:0] wreg_buf2_reg;
  reg                 wreg_bank_reg;
  reg     [ RowW-1:0] wreg_addr0_reg;
  reg     [ RowW-1:0] wreg_addr1_reg;
  reg     [HalfW-1:0] wreg_data0_reg;
  reg     [HalfW-1:0] wreg_data1_reg;

  // Read stage
  reg                 rd_valid_reg;
  reg     [      1:0] rd_buf_reg;
  reg                 rd_cross_reg;
  reg     [      1:0] rd_buf2_reg;
  reg                 rd_pair_reg;
  reg                 rd_swap_reg;
  reg     [      2:0] rd_shift_reg;
  reg     [      1:0] drain_buf_reg;
  reg                 drain_swap_reg;

  reg     [Banks-1:0] bank_write;
  reg     [Banks-1:0] bank_read;
  reg     [Banks-1:0] bank_en;
  reg     [Banks-1:0] bank_we;
  reg     [ RowW-1:0] bank_addr      [0:Banks-1];
  reg     [HalfW-1:0] bank_wdata     [0:Banks-1];
  wire    [HalfW-1:0] bank_rdata     [0:Banks-1];

  reg     [LineW-1:0] rd_line_data;
  reg     [HalfW-1:0] next_u;
  reg     [HalfW-1:0] next_v;
  reg     [LineW-1:0] wr_line_data;
  wire                rd_parity;
  wire                rd_upper_bank;
  wire                wr_parity;
  wire                wr_upper_bank;
  wire                fill_parity;
  wire                drain_parity;
  wire    [HalfW-1:0] rd_bank0;
  wire    [HalfW-1:0] rd_bank1;
  wire    [HalfW-1:0] rd_cross_u;
  wire    [HalfW-1:0] rd_cross_v;
  wire    [HalfW-1:0] drain_bank0;
  wire    [HalfW-1:0] drain_bank1;

  integer             f;
  integer             h;
  integer             b;
  integer             wr_shift_index;
  integer             rd_shift_index;
  integer             p;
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

  // Half h of line l lives in bank h ^ parity(l) of its buffer
  assign rd_parity = ^rd_line;
  assign wr_parity = ^wr_line;
  assign fill_parity = ^fill_line;
  assign drain_parity = ^drain_line;
  assign rd_upper_bank = rd_half ^ rd_parity;
  assign wr_upper_bank = wr_half ^ wr_parity;

  // Permute results into bank order
  always @(*) begin
    wr_line_data = {HalfW{2'b00}};
    for (p = 0; p < 2 * Lanes; p = p + 1) begin
      for (wr_shift_index = 0; wr_shift_index < Shifts; wr_shift_index = wr_shift_index + 1) begin
        if (wr_shift == wr_shift_index[2:0]) begin
          if (((p >> wr_shift_index) & 1) != 0) begin
            wr_line_data[p*CoefW+:CoefW] = wr_v[squeeze(p, wr_shift_index)*CoefW+:CoefW];
          end else begin
            wr_line_data[p*CoefW+:CoefW] = wr_u[squeeze(p, wr_shift_index)*CoefW+:CoefW];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wreg_valid_reg <= 1'b0;
    end else begin
      wreg_valid_reg <= wr_valid;
    end
  end

  // A cross write puts u into one bank of the first buffer and v into the same bank of the second
  // Keep the two bank registers apart, because an indexed pair would be inferred as a memory.
  always @(posedge clk) begin
    wreg_buf_reg   <= wr_buf;
    wreg_cross_reg <= wr_cross;
    wreg_buf2_reg  <= wr_buf2;
    wreg_bank_reg  <= wr_upper_bank;
    if (wr_cross) begin
      wreg_addr0_reg <= wr_line;
      wreg_data0_reg <= wr_u;
      wreg_addr1_reg <= wr_line;
      wreg_data1_reg <= wr_v;
    end else if (wr_pair) begin
      wreg_addr0_reg <= wr_upper_bank ? wr_line2 : wr_line;
      wreg_data0_reg <= wr_upper_bank ? wr_v : wr_u;
      wreg_addr1_reg <= wr_upper_bank ? wr_line : wr_line2;
      wreg_data1_reg <= wr_upper_bank ? wr_u : wr_v;
    end else begin
      wreg_addr0_reg <= wr_line;
      wreg_addr1_reg <= wr_line;
      wreg_data0_reg <= wr_parity ? wr_line_data[HalfW+:HalfW] : wr_line_data[0+:HalfW];
      wreg_data1_reg <= wr_parity ? wr_line_data[0+:HalfW] : wr_line_data[HalfW+:HalfW];
    end
  end

  // Mark the banks that the butterflies write and read in this cycle
  always @(*) begin
    for (f = 0; f < Buffers; f = f + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        if (wreg_cross_reg) begin
          bank_write[2*f+h] = wreg_valid_reg && ((h != 0) == wreg_bank_reg) &&
                              ((wreg_buf_reg == f[1:0]) || (wreg_buf2_reg == f[1:0]));
        end else begin
          bank_write[2*f+h] = wreg_valid_reg && (wreg_buf_reg == f[1:0]);
        end
        if (rd_cross) begin
          bank_read[2*f+h] = rd_valid && ((h != 0) == rd_upper_bank) &&
                             ((rd_buf == f[1:0]) || (rd_buf2 == f[1:0]));
        end else begin
          bank_read[2*f+h] = rd_valid && (rd_buf == f[1:0]);
        end
      end
    end
  end

  // Steer each bank to its one user in this cycle
  always @(*) begin
    for (f = 0; f < Buffers; f = f + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        bank_en[2*f+h] = 1'b0;
        bank_we[2*f+h] = 1'b0;
        bank_addr[2*f+h] = {RowW{1'b0}};
        bank_wdata[2*f+h] = (h != 0) ? wreg_data1_reg : wreg_data0_reg;
        if (bank_write[2*f+h]) begin
          bank_en[2*f+h] = 1'b1;
          bank_we[2*f+h] = 1'b1;
          if (wreg_cross_reg) begin
            bank_addr[2*f+h]  = wreg_addr0_reg;
            bank_wdata[2*f+h] = (wreg_buf_reg == f[1:0]) ? wreg_data0_reg : wreg_data1_reg;
          end else begin
            bank_addr[2*f+h] = (h != 0) ? wreg_addr1_reg : wreg_addr0_reg;
          end
        end else if (fill_valid && (fill_buf == f[1:0])) begin
          bank_en[2*f+h] = 1'b1;
          bank_we[2*f+h] = 1'b1;
          bank_addr[2*f+h] = fill_line;
          bank_wdata[2*f+h] = ((h != 0) ^ fill_parity) ? fill_data[HalfW+:HalfW] : fill_data[0+:HalfW];
        end else if (bank_read[2*f+h]) begin
          bank_en[2*f+h]   = 1'b1;
          bank_addr[2*f+h] = (rd_pair && ((h != 0) != rd_upper_bank)) ? rd_line2 : rd_line;
        end else if (drain_valid && (drain_buf == f[1:0])) begin
          bank_en[2*f+h]   = 1'b1;
          bank_addr[2*f+h] = drain_line;
        end
      end
    end
  end

  // Instantiate two banks per buffer
  generate
    for (r = 0; r < Banks; r = r + 1) begin : g_bank
      gb_ram_sp #(
          .WIDTH (HalfW),
          .DEPTH (Rows),
          .ADDR_W(RowW)
      ) u_ram (
          .clk(clk),
          .en(bank_en[r]),
          .we(bank_we[r]),
          .addr(bank_addr[r]),
          .wdata(bank_wdata[r]),
          .rdata(bank_rdata[r])
      );
    end
  endgenerate

  // Remember how to unswap the read banks
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    rd_buf_reg   <= rd_buf;
    rd_cross_reg <= rd_cross;
    rd_buf2_reg  <= rd_buf2;
    rd_pair_reg  <= rd_pair;
    rd_swap_reg  <= rd_pair ? rd_upper_bank : rd_parity;
    rd_shift_reg <= rd_shift;
  end

  // Hold the drain selection so that the line stays on the output until the next drain read
  always @(posedge clk) begin
    if (drain_valid) begin
      drain_buf_reg  <= drain_buf;
      drain_swap_reg <= drain_parity;
    end
  end

  assign rd_bank0 = bank_rdata[{rd_buf_reg, 1'b0}];
  assign rd_bank1 = bank_rdata[{rd_buf_reg, 1'b1}];
  assign rd_cross_u = bank_rdata[{rd_buf_reg, rd_swap_reg}];
  assign rd_cross_v = bank_rdata[{rd_buf2_reg, rd_swap_reg}];
  assign drain_bank0 = bank_rdata[{drain_buf_reg, 1'b0}];
  assign drain_bank1 = bank_rdata[{drain_buf_reg, 1'b1}];
  assign drain_data = drain_swap_reg ? {drain_bank0, drain_bank1} : {drain_bank1, drain_bank0};

  // Permute the line into butterfly operands
  always @(*) begin
    rd_line_data = rd_swap_reg ? {rd_bank0, rd_bank1} : {rd_bank1, rd_bank0};
    next_u = rd_line_data[0+:HalfW];
    next_v = rd_line_data[HalfW+:HalfW];
    if (rd_cross_reg) begin
      next_u = rd_cross_u;
      next_v = rd_cross_v;
    end else if (!rd_pair_reg) begin
      for (b = 0; b < Lanes; b = b + 1) begin
        for (rd_shift_index = 0; rd_shift_index < Shifts; rd_shift_index = rd_shift_index + 1) begin
          if (rd_shift_reg == rd_shift_index[2:0]) begin
            next_u[b*CoefW+:CoefW] = rd_line_data[spread(b, rd_shift_index)*CoefW+:CoefW];
            next_v[b*CoefW+:CoefW] =
                rd_line_data[(spread(b, rd_shift_index)+(1<<rd_shift_index))*CoefW+:CoefW];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid_reg) begin
      rd_u <= next_u;
      rd_v <= next_v;
    end
  end

endmodule
