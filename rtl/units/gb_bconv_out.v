// Basis conversion output line buffer
`include "gb_defs.vh"

module gb_bconv_out #(
    parameter integer DEPTH  = 8,
    parameter integer ADDR_W = 3
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   in_valid,
    input  wire [                            1:0] in_quarter,
    input  wire [`GB_LINE_COEFS/4*`GB_COEF_W-1:0] in_data,
    input  wire [                 `GB_SLOT_W-1:0] in_slot,
    input  wire                                   in_last,
    output wire                                   wr_req_valid,
    input  wire                                   wr_req_ready,
    output wire [                 `GB_SLOT_W-1:0] wr_req_slot,
    output wire [                 `GB_LINE_W-1:0] wr_req_wdata,
    output wire                                   line_done,
    output wire                                   line_done_last
);

  localparam integer QUARTER_W = `GB_LINE_COEFS / 4 * `GB_COEF_W;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;
  reg [`GB_SLOT_W-1:0] slot_mem_reg[0:DEPTH-1];
  reg last_mem_reg[0:DEPTH-1];
  reg req_valid_reg;
  reg [`GB_SLOT_W-1:0] req_slot_reg;
  reg req_last_reg;

  wire line_in = in_valid && (in_quarter == 2'd3);
  wire grant = req_valid_reg && wr_req_ready;
  wire fetch = (count_reg != {(ADDR_W + 1) {1'b0}}) && (!req_valid_reg || grant);

  // Keep one RAM per quarter so each quarter is written on its own cycle
  genvar quarter;
  generate
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin : g_quarter
      gb_ram_1r1w #(
          .WIDTH (QUARTER_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (fetch),
          .rd_addr(rd_ptr_reg),
          .rd_data(wr_req_wdata[quarter*QUARTER_W+:QUARTER_W]),
          .wr_en  (in_valid && (in_quarter == quarter)),
          .wr_addr(wr_ptr_reg),
          .wr_data(in_data)
      );
    end
  endgenerate

  // Track complete lines
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (line_in) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (line_in && !fetch) begin
        count_reg <= count_reg + 1'b1;
      end else if (fetch && !line_in) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (line_in) begin
      slot_mem_reg[wr_ptr_reg] <= in_slot;
      last_mem_reg[wr_ptr_reg] <= in_last;
    end
  end

  // Present one line write at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (fetch) begin
      req_valid_reg <= 1'b1;
    end else if (grant) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      req_slot_reg <= slot_mem_reg[rd_ptr_reg];
      req_last_reg <= last_mem_reg[rd_ptr_reg];
    end
  end

  assign wr_req_valid   = rst_n && req_valid_reg;
  assign wr_req_slot    = req_slot_reg;
  assign line_done      = grant;
  assign line_done_last = req_last_reg;

endmodule
