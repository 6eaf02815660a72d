// AXI4 master protocol checker
module gb_axi_chk #(
    parameter integer READ_ONLY  = 0,
    parameter integer ID_W       = 5,
    parameter integer ADDR_W     = 64,
    parameter integer DATA_W     = 512,
    parameter integer MAX_BURSTS = 32,
    parameter integer MAX_BEATS  = 16,
    parameter integer SIZE       = 6
) (
    input logic                clk,
    input logic                rst_n,
    // A read-only master leaves the write channels unconnected
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                awvalid = 1'b0,
    input logic                awready = 1'b0,
    input logic [    ID_W-1:0] awid = '0,
    input logic [  ADDR_W-1:0] awaddr = '0,
    input logic [         7:0] awlen = '0,
    input logic [         2:0] awsize = '0,
    input logic [         1:0] awburst = '0,
    input logic [         3:0] awcache = '0,
    input logic [         2:0] awprot = '0,
    input logic                wvalid = 1'b0,
    input logic                wready = 1'b0,
    input logic [  DATA_W-1:0] wdata = '0,
    input logic [DATA_W/8-1:0] wstrb = '0,
    input logic                wlast = 1'b0,
    input logic                bvalid = 1'b0,
    input logic                bready = 1'b0,
    input logic [    ID_W-1:0] bid = '0,
    input logic [         1:0] bresp = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  import gb_chk_pkg::*;

  localparam integer IDS = 1 << ID_W;
  localparam integer COUNT_W = $clog2(MAX_BURSTS + 2) + 1;
  localparam integer QUEUE_DEPTH = 2 * MAX_BURSTS;
  localparam integer QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic               ar_fire;
  logic               r_fire;
  logic [COUNT_W-1:0] rd_total_reg;
  logic [COUNT_W-1:0] rd_count_reg [IDS];
  logic [       12:0] ar_end;
  logic [COUNT_W-1:0] r_id_count;

  // Count read bursts, in total and per ID
  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign r_id_count = rd_count_reg[rid];
  assign ar_end = {1'b0, araddr[11:0]} + (13'(arlen) + 13'd1) * (13'd1 << SIZE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total_reg <= '0;
      for (int id = 0; id < IDS; id++) begin
        rd_count_reg[id] <= '0;
      end
    end else begin
      rd_total_reg <= rd_total_reg + COUNT_W'(ar_fire) - COUNT_W'(r_fire && rlast);
      for (int id = 0; id < IDS; id++) begin
        rd_count_reg[id] <= rd_count_reg[id] + COUNT_W'(ar_fire && (arid == ID_W'(id))) -
            COUNT_W'(r_fire && rlast && (rid == ID_W'(id)));
      end
    end
  end

  // Read address held until taken
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, arvalid, arready, {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ));

  // Read bursts are INCR, full width, at most the burst length, inside one 4 KiB page
  ar_burst_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    !arvalid || ((arburst == BURST_INCR) && (arsize == 3'(SIZE)) && (32'(arlen) < MAX_BEATS) &&
                 (araddr[SIZE-1:0] == '0) && (ar_end <= 13'd4096)));

  // Read bursts outstanding stay within the limit
  rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rd_total_reg) <= MAX_BURSTS);

  // Read data only for an issued burst
  r_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !rvalid || (r_id_count != '0));

  // Read data held until taken
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, rvalid, rready, {rid, rdata, rresp, rlast}
  ));

  // Master handshakes idle in reset
  reset_idle_read :
  assert property (@(posedge clk) rst_n || (!arvalid && !rready));

  if (READ_ONLY == 0) begin : g_write
    logic               aw_fire;
    logic               w_fire;
    logic               b_fire;
    logic [COUNT_W-1:0] wr_total_reg;
    logic [COUNT_W-1:0] wr_done_reg     [        IDS];
    logic [   ID_W-1:0] queue_id_reg    [QUEUE_DEPTH];
    logic [        7:0] queue_len_reg   [QUEUE_DEPTH];
    logic [QUEUE_W-1:0] queue_head_reg;
    logic [QUEUE_W-1:0] queue_tail_reg;
    logic [  QUEUE_W:0] queue_count_reg;
    logic [        7:0] beat_reg;
    logic               w_burst_known;
    logic [        7:0] w_len;
    logic [   ID_W-1:0] w_id;
    logic               w_burst_end;
    logic [       12:0] aw_end;
    logic [COUNT_W-1:0] b_id_count;

    assign aw_fire = awvalid && awready;
    assign w_fire = wvalid && wready;
    assign b_fire = bvalid && bready;
    assign b_id_count = wr_done_reg[bid];
    assign aw_end = {1'b0, awaddr[11:0]} + (13'(awlen) + 13'd1) * (13'd1 << SIZE);

    // Current W burst, from the address queue or an address taken in the same cycle
    assign w_burst_known = (queue_count_reg != '0) || aw_fire;
    assign w_len = (queue_count_reg != '0) ? queue_len_reg[queue_head_reg] : awlen;
    assign w_id = (queue_count_reg != '0) ? queue_id_reg[queue_head_reg] : awid;
    assign w_burst_end = w_fire && (beat_reg == w_len);

    // Queue write addresses until their data is sent
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_head_reg  <= '0;
        queue_tail_reg  <= '0;
        queue_count_reg <= '0;
        beat_reg        <= '0;
        wr_total_reg    <= '0;
        for (int id = 0; id < IDS; id++) begin
          wr_done_reg[id] <= '0;
        end
      end else begin
        if (aw_fire) begin
          queue_id_reg[queue_tail_reg]  <= awid;
          queue_len_reg[queue_tail_reg] <= awlen;
          queue_tail_reg                <= queue_tail_reg + 1'b1;
        end
        if (w_burst_end) begin
          queue_head_reg <= queue_head_reg + 1'b1;
        end
        queue_count_reg <= queue_count_reg + (QUEUE_W + 1)'(aw_fire) - (QUEUE_W + 1)'(w_burst_end);
        if (w_fire) begin
          beat_reg <= w_burst_end ? 8'd0 : beat_reg + 8'd1;
        end
        wr_total_reg <= wr_total_reg + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
        for (int id = 0; id < IDS; id++) begin
          wr_done_reg[id] <= wr_done_reg[id] + COUNT_W'(w_burst_end && (w_id == ID_W'(id))) -
              COUNT_W'(b_fire && (bid == ID_W'(id)));
        end
      end
    end

    // Write address held until taken
    aw_held :
    assert property (@(posedge clk) disable iff (!rst_n) p_held(
        rst_n, awvalid, awready, {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
    ));

    // Write bursts are INCR, full width, at most the burst length, inside one 4 KiB page
    aw_burst_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      !awvalid || ((awburst == BURST_INCR) && (awsize == 3'(SIZE)) && (32'(awlen) < MAX_BEATS) &&
                   (awaddr[SIZE-1:0] == '0) && (aw_end <= 13'd4096)));

    // Write data held until taken
    w_held :
    assert property (@(posedge clk) disable iff (!rst_n) p_held(
        rst_n, wvalid, wready, {wdata, wstrb, wlast}
    ));

    // Write data follows its address, never ahead of it
    w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) !wvalid || w_burst_known);

    // WLAST marks exactly the last beat of the burst
    w_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      !wvalid || !w_burst_known || (wlast == (beat_reg == w_len)));

    // Write bursts outstanding stay within the limit
    wr_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wr_total_reg) <= MAX_BURSTS);

    // Write response only for a burst whose data is complete
    b_issued :
    assert property (@(posedge clk) disable iff (!rst_n) !bvalid || (b_id_count != '0));

    // Write response held until taken
    b_held :
    assert property (@(posedge clk) disable iff (!rst_n) p_held(
        rst_n, bvalid, bready, {bid, bresp}
    ));

    // Master handshakes idle in reset
    reset_idle_write :
    assert property (@(posedge clk) rst_n || (!awvalid && !wvalid && !bready));
  end

endmodule
