// DMA scratchpad write arbiter
`include "gb_defs.vh"

module gb_dma_spw #(
    parameter integer PORTS       = 3,
    parameter integer DONE_DEPTH  = 8,
    parameter integer DONE_ADDR_W = 3
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [           PORTS-1:0] line_valid,
    output wire [           PORTS-1:0] line_take,
    input  wire [PORTS*`GB_LINE_W-1:0] line_data,
    input  wire [PORTS*`GB_SLOT_W-1:0] line_slot,
    input  wire [           PORTS-1:0] line_last,
    input  wire [ PORTS*`GB_TAG_W-1:0] line_tag,
    input  wire [         PORTS*2-1:0] line_resp,
    output wire                        spad_wr_req_valid,
    input  wire                        spad_wr_req_ready,
    output wire [      `GB_SLOT_W-1:0] spad_wr_req_slot,
    output wire [      `GB_LINE_W-1:0] spad_wr_req_wdata,
    output wire [           PORTS-1:0] done_valid,
    input  wire [           PORTS-1:0] done_ready,
    output wire [ PORTS*`GB_TAG_W-1:0] done_tag,
    output wire [         PORTS*2-1:0] done_resp
);

  localparam integer PORT_W = 2;

  reg                      out_valid_reg;
  reg     [    PORT_W-1:0] out_port_reg;
  reg     [`GB_SLOT_W-1:0] out_slot_reg;
  reg     [`GB_LINE_W-1:0] out_data_reg;
  reg                      out_last_reg;
  reg     [ `GB_TAG_W-1:0] out_tag_reg;
  reg     [           1:0] out_resp_reg;

  wire    [     PORTS-1:0] done_push;
  wire    [     PORTS-1:0] grant;
  wire    [    PORT_W-1:0] grant_port;
  wire                     out_open;
  wire                     load;
  wire                     out_fire;

  reg     [`GB_SLOT_W-1:0] grant_slot;
  reg     [`GB_LINE_W-1:0] grant_data;
  reg                      grant_last;
  reg     [ `GB_TAG_W-1:0] grant_tag;
  reg     [           1:0] grant_resp;

  integer                  port;

  assign out_open = !out_valid_reg || spad_wr_req_ready;
  assign out_fire = out_valid_reg && spad_wr_req_ready;

  // Queue completions per port
  genvar lane;
  generate
    for (lane = 0; lane < PORTS; lane = lane + 1) begin : g_port
      assign done_push[lane] = out_fire && out_last_reg && (out_port_reg == lane);

      gb_fifo #(
          .WIDTH (`GB_TAG_W + 2),
          .DEPTH (DONE_DEPTH),
          .ADDR_W(DONE_ADDR_W)
      ) u_done_q (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(done_push[lane]),
          /* verilator lint_off PINCONNECTEMPTY */
          // The open-command limit per port keeps the queue from filling
          .push_ready(),
          /* verilator lint_on PINCONNECTEMPTY */
          .push_data ({out_tag_reg, out_resp_reg}),
          .pop_valid (done_valid[lane]),
          .pop_ready (done_ready[lane]),
          .pop_data  ({done_tag[lane*`GB_TAG_W+:`GB_TAG_W], done_resp[lane*2+:2]}),
          /* verilator lint_off PINCONNECTEMPTY */
          // Occupancy is not needed here
          .count     ()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  // Grant round robin over the ports
  gb_dma_rr #(
      .WIDTH  (PORTS),
      .INDEX_W(PORT_W)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (line_valid),
      .advance    (out_open),
      .grant      (grant),
      .grant_index(grant_port)
  );

  // Select the granted line
  always @(*) begin
    grant_slot = {`GB_SLOT_W{1'b0}};
    grant_data = 0;
    grant_last = 1'b0;
    grant_tag  = {`GB_TAG_W{1'b0}};
    grant_resp = 2'b00;
    for (port = 0; port < PORTS; port = port + 1) begin
      grant_slot = grant_slot | ({`GB_SLOT_W{grant[port]}} & line_slot[port*`GB_SLOT_W+:`GB_SLOT_W]);
      if (grant[port]) begin
        grant_data = grant_data | line_data[port*`GB_LINE_W+:`GB_LINE_W];
      end
      grant_last = grant_last | (grant[port] & line_last[port]);
      grant_tag  = grant_tag | ({`GB_TAG_W{grant[port]}} & line_tag[port*`GB_TAG_W+:`GB_TAG_W]);
      grant_resp = grant_resp | ({2{grant[port]}} & line_resp[port*2+:2]);
    end
  end

  assign load = out_open && (grant != {PORTS{1'b0}});
  assign line_take = load ? grant : {PORTS{1'b0}};

  // Hold the request until the scratchpad grants it
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_port_reg  <= {PORT_W{1'b0}};
      out_last_reg  <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
      out_port_reg  <= grant_port;
      out_last_reg  <= grant_last;
    end else if (spad_wr_req_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_slot_reg <= grant_slot;
      out_data_reg <= grant_data;
      out_tag_reg  <= grant_tag;
      out_resp_reg <= grant_resp;
    end
  end

  assign spad_wr_req_valid = rst_n && out_valid_reg;
  assign spad_wr_req_slot  = out_slot_reg;
  assign spad_wr_req_wdata = out_data_reg;

endmodule
