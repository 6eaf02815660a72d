// Two-port RAM on register-file macros
module gb_ram_map_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // Largest array kept in flops, as the flow allows
  localparam integer FLOP_MAX_BITS = 4096;

  // Macro shape, by depth
  localparam integer MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam integer MACRO_WIDTH = (DEPTH > 32) ? 64 : 46;
  localparam integer MACRO_ADDR_W = (DEPTH > 64) ? 7 : (DEPTH > 32) ? 6 : 5;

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
      reg [WIDTH-1:0] rd_data_reg;

      // Read old data on a same-address collision
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [FULL_ADDR_W-1:0] rd_full_addr = {{FULL_ADDR_W{1'b0}}, rd_addr};
      wire [FULL_ADDR_W-1:0] wr_full_addr = {{FULL_ADDR_W{1'b0}}, wr_addr};
      wire [MACRO_ADDR_W-1:0] rd_word = rd_full_addr[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] wr_word = wr_full_addr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] rd_row = (ROWS > 1) ? rd_full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [ROW_W-1:0] wr_row = (ROWS > 1) ? wr_full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [PAD_W-1:0] wr_pad = {{PAD_W{1'b0}}, wr_data};
      wire [PAD_W-1:0] row_data[0:ROWS-1];
      reg [ROW_W-1:0] rd_row_reg;

      // Remember the row read last, because an idle macro holds its output
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      assign rd_data = row_data[rd_row_reg][WIDTH-1:0];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en = rd_en && (rd_row == row);
        wire row_wr_en = wr_en && (wr_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] column_rd_data;

          assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(column_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (wr_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(column_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (wr_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(column_rd_data),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (wr_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end
    end
  endgenerate

endmodule
