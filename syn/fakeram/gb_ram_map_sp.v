// Single-port RAM on SRAM macros
module gb_ram_map_sp #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Largest array kept in flops, as the flow allows
  localparam integer FLOP_MAX_BITS = 4096;

  // Macro shape, by depth
  localparam integer MACRO_DEPTH = (DEPTH > 64) ? 256 : 64;
  localparam integer MACRO_WIDTH = 256;
  localparam integer MACRO_ADDR_W = (DEPTH > 64) ? 8 : 6;

  // Tiling
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam integer PAD_W = COLUMNS * MACRO_WIDTH;
  localparam integer FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

  genvar row;
  genvar column;
  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read or write one word, read data one cycle later
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [FULL_ADDR_W-1:0] full_addr = {{FULL_ADDR_W{1'b0}}, addr};
      wire [MACRO_ADDR_W-1:0] word = full_addr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] row_select = (ROWS > 1) ? full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [PAD_W-1:0] wdata_pad = {{PAD_W{1'b0}}, wdata};
      wire [PAD_W-1:0] row_data[0:ROWS-1];
      reg [ROW_W-1:0] rd_row_reg;

      // Remember the row read last, because an idle macro holds its output
      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_reg <= row_select;
        end
      end

      assign rdata = row_data[rd_row_reg][WIDTH-1:0];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_select == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] column_rd_data;

          assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

          if (MACRO_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (column_rd_data)
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (column_rd_data)
            );
          end
        end
      end
    end
  endgenerate

endmodule
