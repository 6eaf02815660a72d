// DMA limb burst generator
`include "gb_defs.vh"

module gb_dma_bgen #(
    parameter integer QUEUE_DEPTH  = 4,
    parameter integer QUEUE_ADDR_W = 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      push_valid,
    output wire                      push_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] push_addr,
    input  wire [    `GB_LOGN_W-1:0] push_logn,
    output wire                      req_valid,
    input  wire                      req_ready,
    output wire [`GB_AXI_ADDR_W-1:0] req_addr
);

  localparam integer ENTRY_W = `GB_AXI_ADDR_W + `GB_LOGN_W;
  localparam integer BURST_COUNT_W = 9;
  localparam [`GB_AXI_ADDR_W-1:0] BURST_STEP = 64'd1024;

  wire                      queue_valid;
  wire                      queue_ready;
  wire [       ENTRY_W-1:0] queue_data;
  wire [`GB_AXI_ADDR_W-1:0] queue_addr;
  wire [    `GB_LOGN_W-1:0] queue_logn;
  reg  [ BURST_COUNT_W-1:0] queue_last_burst;

  reg                       active_reg;
  reg  [`GB_AXI_ADDR_W-1:0] addr_reg;
  reg  [ BURST_COUNT_W-1:0] left_reg;

  wire                      issue;
  wire                      last_issue;
  wire                      load;

  // Queue commands
  gb_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data ({push_logn, push_addr}),
      .pop_valid (queue_valid),
      .pop_ready (queue_ready),
      .pop_data  (queue_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign queue_addr = queue_data[`GB_AXI_ADDR_W-1:0];
  assign queue_logn = queue_data[ENTRY_W-1:`GB_AXI_ADDR_W];

  // Count 1 KiB bursts per limb, 4.5 N bytes
  always @(*) begin
    case (queue_logn)
      5'd13:   queue_last_burst = 9'd35;
      5'd14:   queue_last_burst = 9'd71;
      5'd15:   queue_last_burst = 9'd143;
      5'd16:   queue_last_burst = 9'd287;
      default: queue_last_burst = 9'd17;
    endcase
  end

  assign issue = active_reg && req_ready;
  assign last_issue = issue && (left_reg == {BURST_COUNT_W{1'b0}});
  assign load = queue_valid && (!active_reg || last_issue);
  assign queue_ready = load;

  // Step through the bursts of the head limb
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      left_reg   <= {BURST_COUNT_W{1'b0}};
    end else if (load) begin
      active_reg <= 1'b1;
      left_reg   <= queue_last_burst;
    end else if (issue) begin
      active_reg <= !last_issue;
      left_reg   <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      addr_reg <= queue_addr;
    end else if (issue) begin
      addr_reg <= addr_reg + BURST_STEP;
    end
  end

  assign req_valid = active_reg;
  assign req_addr  = addr_reg;

endmodule
