// AXI4-Lite slave protocol checker
module gb_axil_chk #(
    parameter integer ADDR_W  = 12,
    parameter integer DATA_W  = 32,
    parameter integer COUNT_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         2:0] awprot,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp
);

  import gb_chk_pkg::*;

  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               ar_fire;
  logic               r_fire;
  logic [COUNT_W-1:0] aw_open_reg;
  logic [COUNT_W-1:0] w_open_reg;
  logic [COUNT_W-1:0] ar_open_reg;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Count requests not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_reg <= '0;
      w_open_reg  <= '0;
      ar_open_reg <= '0;
    end else begin
      aw_open_reg <= aw_open_reg + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_open_reg  <= w_open_reg + COUNT_W'(w_fire) - COUNT_W'(b_fire);
      ar_open_reg <= ar_open_reg + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
    end
  end

  // Requests held until taken
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, awvalid, awready, {awaddr, awprot}
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, wvalid, wready, {wdata, wstrb}
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, arvalid, arready, {araddr, arprot}
  ));

  // Responses held until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(rst_n, bvalid, bready, bresp));

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, rvalid, rready, {rdata, rresp}
  ));

  // One write response per address and data pair
  b_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bvalid || ((aw_open_reg != '0) && (w_open_reg != '0)));

  // One read response per address
  r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !rvalid || (ar_open_reg != '0));

  // Slave handshakes idle in reset
  reset_idle :
  assert property (@(posedge clk) rst_n || (!awready && !wready && !arready && !bvalid && !rvalid));

endmodule
