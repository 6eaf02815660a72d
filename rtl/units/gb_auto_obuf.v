// Automorphism output line buffer
`include "gb_defs.vh"

module gb_auto_obuf #(
    parameter integer DEPTH  = 16,
    parameter integer ADDR_W = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`GB_LINE_W-1:0] in_data,
    input  wire [`GB_SLOT_W-1:0] in_slot,
    input  wire                  in_last,
    output wire                  wr_req_valid,
    input  wire                  wr_req_ready,
    output wire [`GB_SLOT_W-1:0] wr_req_slot,
    output wire [`GB_LINE_W-1:0] wr_req_wdata,
    output wire                  line_done,
    output wire                  line_done_last,
    output wire                  entry_free
);

  localparam integer SLOT_W = `GB_SLOT_W;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;
  reg [SLOT_W-1:0] slot_mem_reg[0:DEPTH-1];
  reg last_mem_reg[0:DEPTH-1];
  reg req_valid_reg;
  reg [SLOT_W-1:0] req_slot_reg;
  reg req_last_reg;

  wire grant = req_valid_reg && wr_req_ready;
  wire fetch = (count_reg != {(ADDR_W + 1) {1'b0}}) && (!req_valid_reg || grant);

  // Hold lines between the network and the write port
  gb_ram_1r1w #(
      .WIDTH (`GB_LINE_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(wr_req_wdata),
      .wr_en  (in_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(in_data)
  );

  // Track occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (in_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (in_valid && !fetch) begin
        count_reg <= count_reg + 1'b1;
      end else if (fetch && !in_valid) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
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

  assign wr_req_valid   = req_valid_reg;
  assign wr_req_slot    = req_slot_reg;
  assign line_done      = grant;
  assign line_done_last = req_last_reg;
  assign entry_free     = fetch;

endmodule
