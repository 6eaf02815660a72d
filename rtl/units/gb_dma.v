// DMA engine
`include "gb_defs.vh"

module gb_dma #(
    // Narrow the AXI data, and the scratchpad lines with it, only to lay the engine out at a
    // reduced size. A line stays 18 beats, so the line and burst counts and the queues are
    // those of the full width.
    parameter integer BEAT_W = `GB_AXI_DATA_W,
    // Line buffer depth of every engine in beat pairs, reduced only for layout
    parameter integer WORDS = 64,
    parameter integer WORD_ADDR_W = 6
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        cmd_valid,
    output wire                                        cmd_ready,
    input  wire [                       `GB_DMC_W-1:0] cmd_data,
    output wire                                        done_valid,
    output wire [                       `GB_TAG_W-1:0] done_tag,
    output wire [                                 1:0] done_resp,
    output wire                                        spad_wr_req_valid,
    input  wire                                        spad_wr_req_ready,
    output wire [                      `GB_SLOT_W-1:0] spad_wr_req_slot,
    output wire [`GB_LINE_W/`GB_AXI_DATA_W*BEAT_W-1:0] spad_wr_req_wdata,
    output wire                                        spad_rd_req_valid,
    input  wire                                        spad_rd_req_ready,
    output wire [                      `GB_SLOT_W-1:0] spad_rd_req_slot,
    input  wire                                        spad_rd_rsp_valid,
    input  wire [`GB_LINE_W/`GB_AXI_DATA_W*BEAT_W-1:0] spad_rd_rsp_data,
    input  wire                                        desc_req_valid,
    output wire                                        desc_req_ready,
    input  wire [                  `GB_AXI_ADDR_W-1:0] desc_req_addr,
    output wire                                        desc_rsp_valid,
    output wire [                          BEAT_W-1:0] desc_rsp_data,
    output wire [                                 1:0] desc_rsp_resp,
    input  wire                                        stat_req_valid,
    output wire                                        stat_req_ready,
    input  wire [                  `GB_AXI_ADDR_W-1:0] stat_req_addr,
    input  wire [                          BEAT_W-1:0] stat_req_data,
    output wire                                        stat_done_valid,
    output wire [                                 1:0] stat_done_resp,
    input  wire                                        img_req_valid,
    output wire                                        img_req_ready,
    input  wire [                  `GB_AXI_ADDR_W-1:0] img_req_addr,
    input  wire                                        img_cancel,
    output wire                                        img_busy,
    output wire                                        img_beat_valid,
    output wire [                          BEAT_W-1:0] img_beat_data,
    output wire                                        img_beat_last,
    output wire [                                 1:0] img_beat_resp,
    output wire                                        m_ct_awvalid,
    input  wire                                        m_ct_awready,
    output wire [                    `GB_AXI_ID_W-1:0] m_ct_awid,
    output wire [                  `GB_AXI_ADDR_W-1:0] m_ct_awaddr,
    output wire [                                 7:0] m_ct_awlen,
    output wire [                                 2:0] m_ct_awsize,
    output wire [                                 1:0] m_ct_awburst,
    output wire [                                 3:0] m_ct_awcache,
    output wire [                                 2:0] m_ct_awprot,
    output wire                                        m_ct_wvalid,
    input  wire                                        m_ct_wready,
    output wire [                          BEAT_W-1:0] m_ct_wdata,
    output wire [                        BEAT_W/8-1:0] m_ct_wstrb,
    output wire                                        m_ct_wlast,
    input  wire                                        m_ct_bvalid,
    output wire                                        m_ct_bready,
    input  wire [                    `GB_AXI_ID_W-1:0] m_ct_bid,
    input  wire [                                 1:0] m_ct_bresp,
    output wire                                        m_ct_arvalid,
    input  wire                                        m_ct_arready,
    output wire [                    `GB_AXI_ID_W-1:0] m_ct_arid,
    output wire [                  `GB_AXI_ADDR_W-1:0] m_ct_araddr,
    output wire [                                 7:0] m_ct_arlen,
    output wire [                                 2:0] m_ct_arsize,
    output wire [                                 1:0] m_ct_arburst,
    output wire [                                 3:0] m_ct_arcache,
    output wire [                                 2:0] m_ct_arprot,
    input  wire                                        m_ct_rvalid,
    output wire                                        m_ct_rready,
    input  wire [                    `GB_AXI_ID_W-1:0] m_ct_rid,
    input  wire [                          BEAT_W-1:0] m_ct_rdata,
    input  wire [                                 1:0] m_ct_rresp,
    input  wire                                        m_ct_rlast,
    output wire                                        m_key0_arvalid,
    input  wire                                        m_key0_arready,
    output wire [                    `GB_AXI_ID_W-1:0] m_key0_arid,
    output wire [                  `GB_AXI_ADDR_W-1:0] m_key0_araddr,
    output wire [                                 7:0] m_key0_arlen,
    output wire [                                 2:0] m_key0_arsize,
    output wire [                                 1:0] m_key0_arburst,
    output wire [                                 3:0] m_key0_arcache,
    output wire [                                 2:0] m_key0_arprot,
    input  wire                                        m_key0_rvalid,
    output wire                                        m_key0_rready,
    input  wire [                    `GB_AXI_ID_W-1:0] m_key0_rid,
    input  wire [                          BEAT_W-1:0] m_key0_rdata,
    input  wire [                                 1:0] m_key0_rresp,
    input  wire                                        m_key0_rlast,
    output wire                                        m_key1_arvalid,
    input  wire                                        m_key1_arready,
    output wire [                    `GB_AXI_ID_W-1:0] m_key1_arid,
    output wire [                  `GB_AXI_ADDR_W-1:0] m_key1_araddr,
    output wire [                                 7:0] m_key1_arlen,
    output wire [                                 2:0] m_key1_arsize,
    output wire [                                 1:0] m_key1_arburst,
    output wire [                                 3:0] m_key1_arcache,
    output wire [                                 2:0] m_key1_arprot,
    input  wire                                        m_key1_rvalid,
    output wire                                        m_key1_rready,
    input  wire [                    `GB_AXI_ID_W-1:0] m_key1_rid,
    input  wire [                          BEAT_W-1:0] m_key1_rdata,
    input  wire [                                 1:0] m_key1_rresp,
    input  wire                                        m_key1_rlast
);

  localparam integer LINE_W = `GB_LINE_W / `GB_AXI_DATA_W * BEAT_W;
  localparam integer PORTS = 3;
  localparam integer PORT_CT = 0;
  localparam integer PORT_KEY0 = 1;
  localparam integer PORT_KEY1 = 2;
  localparam integer ORDER_DEPTH = 16;
  localparam integer ORDER_ADDR_W = 4;
  localparam integer ENGINES = 4;
  localparam integer ENGINE_WRITE = 3;
  localparam integer DONE_DEPTH = 8;
  localparam integer DONE_ADDR_W = 3;
  localparam integer OPEN_W = DONE_ADDR_W + 1;
  localparam [OPEN_W-1:0] OPEN_LIMIT = DONE_DEPTH[OPEN_W-1:0];

  // Command stage
  reg                             cmd_valid_reg;
  reg  [           `GB_DMC_W-1:0] cmd_data_reg;
  wire                            cmd_write;
  wire [                     1:0] cmd_port;
  wire [           `GB_TAG_W-1:0] cmd_tag;
  wire [          `GB_LOGN_W-1:0] cmd_logn;
  wire [          `GB_SLOT_W-1:0] cmd_slot;
  wire [      `GB_AXI_ADDR_W-1:0] cmd_addr;
  wire                            to_ct_write;
  wire                            to_key0;
  wire                            to_key1;
  wire                            to_ct_read;
  wire                            dispatch;
  wire                            order_ready;
  wire                            order_valid;
  wire                            order_write;
  wire                            order_pop;
  wire [               PORTS-1:0] rd_cmd_ready;
  wire                            wr_cmd_ready;
  wire [               PORTS-1:0] rd_cmd_valid;
  reg  [              OPEN_W-1:0] open_reg       [0:ENGINES-1];
  wire [             ENGINES-1:0] engine_room;
  wire [             ENGINES-1:0] engine_take;
  wire [             ENGINES-1:0] engine_done;

  // Engine links
  wire [               PORTS-1:0] rd_ar_valid;
  wire [               PORTS-1:0] rd_ar_ready;
  wire [PORTS*`GB_AXI_ADDR_W-1:0] rd_ar_addr;
  wire [               PORTS-1:0] rd_beat_valid;
  wire [        PORTS*BEAT_W-1:0] rd_beat_data;
  wire [             PORTS*2-1:0] rd_beat_resp;
  wire [               PORTS-1:0] rd_beat_space;
  wire [               PORTS-1:0] line_valid;
  wire [               PORTS-1:0] line_take;
  wire [        PORTS*LINE_W-1:0] line_data;
  wire [    PORTS*`GB_SLOT_W-1:0] line_slot;
  wire [               PORTS-1:0] line_last;
  wire [     PORTS*`GB_TAG_W-1:0] line_tag;
  wire [             PORTS*2-1:0] line_resp;
  wire [               PORTS-1:0] rd_done_valid;
  wire [               PORTS-1:0] rd_done_ready;
  wire [     PORTS*`GB_TAG_W-1:0] rd_done_tag;
  wire [             PORTS*2-1:0] rd_done_resp;

  wire                            wr_aw_valid;
  wire                            wr_aw_ready;
  wire [      `GB_AXI_ADDR_W-1:0] wr_aw_addr;
  wire                            wr_beat_valid;
  wire                            wr_beat_ready;
  wire [              BEAT_W-1:0] wr_beat_data;
  wire                            wr_beat_last;
  wire                            wr_b_valid;
  wire [                     1:0] wr_b_resp;
  wire                            wr_done_valid;
  wire                            wr_done_ready;
  wire [           `GB_TAG_W-1:0] wr_done_tag;
  wire [                     1:0] wr_done_resp;

  // Completion arbiter
  wire                            ct_done_valid;
  wire [           `GB_TAG_W-1:0] ct_done_tag;
  wire [                     1:0] ct_done_resp;
  wire [                     2:0] done_grant;
  reg                             done_valid_reg;
  reg  [           `GB_TAG_W-1:0] done_tag_reg;
  reg  [                     1:0] done_resp_reg;

  // Register the command
  assign cmd_ready = rst_n && (!cmd_valid_reg || dispatch);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
    end else if (cmd_ready) begin
      cmd_valid_reg <= cmd_valid;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      cmd_data_reg <= cmd_data;
    end
  end

  assign cmd_write = (cmd_data_reg[`GB_DMC_OP] == `GB_DMOP_WRITE);
  assign cmd_port = cmd_data_reg[`GB_DMC_PORT];
  assign cmd_tag = cmd_data_reg[`GB_DMC_TAG];
  assign cmd_logn = cmd_data_reg[`GB_DMC_LOGN];
  assign cmd_slot = cmd_data_reg[`GB_DMC_SLOT];
  assign cmd_addr = cmd_data_reg[`GB_DMC_ADDR];

  // Send each command to its engine, every write to the ciphertext port
  assign to_ct_write = cmd_write;
  assign to_key0 = !cmd_write && (cmd_port == `GB_PORT_KEY0);
  assign to_key1 = !cmd_write && (cmd_port == `GB_PORT_KEY1);
  assign to_ct_read = !cmd_write && !to_key0 && !to_key1;

  assign rd_cmd_valid[PORT_CT] = cmd_valid_reg && to_ct_read && order_ready && engine_room[PORT_CT];
  assign rd_cmd_valid[PORT_KEY0] = cmd_valid_reg && to_key0 && engine_room[PORT_KEY0];
  assign rd_cmd_valid[PORT_KEY1] = cmd_valid_reg && to_key1 && engine_room[PORT_KEY1];

  assign engine_take[PORT_CT] = to_ct_read && rd_cmd_ready[PORT_CT] && order_ready;
  assign engine_take[PORT_KEY0] = to_key0 && rd_cmd_ready[PORT_KEY0];
  assign engine_take[PORT_KEY1] = to_key1 && rd_cmd_ready[PORT_KEY1];
  assign engine_take[ENGINE_WRITE] = to_ct_write && wr_cmd_ready && order_ready;
  assign dispatch = cmd_valid_reg && ((engine_take & engine_room) != {ENGINES{1'b0}});

  // Limit the commands open per engine to its completion queue depth
  // Completions then always fit, so R and B never wait for the completion order.
  assign engine_done = {wr_done_ready, rd_done_ready};

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_open
      assign engine_room[engine] = (open_reg[engine] != OPEN_LIMIT);

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[engine] <= {OPEN_W{1'b0}};
        end else begin
          open_reg[engine] <= open_reg[engine] +
              {{(OPEN_W - 1) {1'b0}}, dispatch && engine_take[engine]} -
              {{(OPEN_W - 1) {1'b0}}, engine_done[engine]};
        end
      end
    end
  endgenerate

  // Keep ciphertext completions in command order across reads and writes
  gb_fifo #(
      .WIDTH (1),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dispatch && (to_ct_read || to_ct_write)),
      .push_ready(order_ready),
      .push_data (to_ct_write),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_write),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read engines
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_rd
      gb_dma_rd #(
          .BEAT_W     (BEAT_W),
          .WORDS      (WORDS),
          .WORD_ADDR_W(WORD_ADDR_W)
      ) u_rd (
          .clk       (clk),
          .rst_n     (rst_n),
          .cmd_valid (rd_cmd_valid[port]),
          .cmd_ready (rd_cmd_ready[port]),
          .cmd_tag   (cmd_tag),
          .cmd_logn  (cmd_logn),
          .cmd_slot  (cmd_slot),
          .cmd_addr  (cmd_addr),
          .ar_valid  (rd_ar_valid[port]),
          .ar_ready  (rd_ar_ready[port]),
          .ar_addr   (rd_ar_addr[port*`GB_AXI_ADDR_W+:`GB_AXI_ADDR_W]),
          .beat_valid(rd_beat_valid[port]),
          .beat_data (rd_beat_data[port*BEAT_W+:BEAT_W]),
          .beat_resp (rd_beat_resp[port*2+:2]),
          .beat_space(rd_beat_space[port]),
          .line_valid(line_valid[port]),
          .line_take (line_take[port]),
          .line_data (line_data[port*LINE_W+:LINE_W]),
          .line_slot (line_slot[port*`GB_SLOT_W+:`GB_SLOT_W]),
          .line_last (line_last[port]),
          .line_tag  (line_tag[port*`GB_TAG_W+:`GB_TAG_W]),
          .line_resp (line_resp[port*2+:2])
      );
    end
  endgenerate

  // Write engine
  gb_dma_wr #(
      .BEAT_W     (BEAT_W),
      .WORDS      (WORDS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid_reg && to_ct_write && order_ready && engine_room[ENGINE_WRITE]),
      .cmd_ready        (wr_cmd_ready),
      .cmd_tag          (cmd_tag),
      .cmd_logn         (cmd_logn),
      .cmd_slot         (cmd_slot),
      .cmd_addr         (cmd_addr),
      .aw_valid         (wr_aw_valid),
      .aw_ready         (wr_aw_ready),
      .aw_addr          (wr_aw_addr),
      .spad_rd_req_valid(spad_rd_req_valid),
      .spad_rd_req_ready(spad_rd_req_ready),
      .spad_rd_req_slot (spad_rd_req_slot),
      .spad_rd_rsp_valid(spad_rd_rsp_valid),
      .spad_rd_rsp_data (spad_rd_rsp_data),
      .beat_valid       (wr_beat_valid),
      .beat_ready       (wr_beat_ready),
      .beat_data        (wr_beat_data),
      .beat_last        (wr_beat_last),
      .b_valid          (wr_b_valid),
      .b_resp           (wr_b_resp),
      .done_valid       (wr_done_valid),
      .done_ready       (wr_done_ready),
      .done_tag         (wr_done_tag),
      .done_resp        (wr_done_resp)
  );

  // Scratchpad writes from the three read engines
  gb_dma_spw #(
      .LINE_W(LINE_W)
  ) u_spw (
      .clk              (clk),
      .rst_n            (rst_n),
      .line_valid       (line_valid),
      .line_take        (line_take),
      .line_data        (line_data),
      .line_slot        (line_slot),
      .line_last        (line_last),
      .line_tag         (line_tag),
      .line_resp        (line_resp),
      .spad_wr_req_valid(spad_wr_req_valid),
      .spad_wr_req_ready(spad_wr_req_ready),
      .spad_wr_req_slot (spad_wr_req_slot),
      .spad_wr_req_wdata(spad_wr_req_wdata),
      .done_valid       (rd_done_valid),
      .done_ready       (rd_done_ready),
      .done_tag         (rd_done_tag),
      .done_resp        (rd_done_resp)
  );

  // Ciphertext port
  gb_dma_ct #(
      .BEAT_W(BEAT_W)
  ) u_ct (
      .clk            (clk),
      .rst_n          (rst_n),
      .lrd_ar_valid   (rd_ar_valid[PORT_CT]),
      .lrd_ar_ready   (rd_ar_ready[PORT_CT]),
      .lrd_ar_addr    (rd_ar_addr[PORT_CT*`GB_AXI_ADDR_W+:`GB_AXI_ADDR_W]),
      .lrd_beat_valid (rd_beat_valid[PORT_CT]),
      .lrd_beat_data  (rd_beat_data[PORT_CT*BEAT_W+:BEAT_W]),
      .lrd_beat_resp  (rd_beat_resp[PORT_CT*2+:2]),
      .lrd_beat_space (rd_beat_space[PORT_CT]),
      .lwr_aw_valid   (wr_aw_valid),
      .lwr_aw_ready   (wr_aw_ready),
      .lwr_aw_addr    (wr_aw_addr),
      .lwr_beat_valid (wr_beat_valid),
      .lwr_beat_ready (wr_beat_ready),
      .lwr_beat_data  (wr_beat_data),
      .lwr_beat_last  (wr_beat_last),
      .lwr_b_valid    (wr_b_valid),
      .lwr_b_resp     (wr_b_resp),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req_addr  (desc_req_addr),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp_data  (desc_rsp_data),
      .desc_rsp_resp  (desc_rsp_resp),
      .stat_req_valid (stat_req_valid),
      .stat_req_ready (stat_req_ready),
      .stat_req_addr  (stat_req_addr),
      .stat_req_data  (stat_req_data),
      .stat_done_valid(stat_done_valid),
      .stat_done_resp (stat_done_resp),
      .img_req_valid  (img_req_valid),
      .img_req_ready  (img_req_ready),
      .img_req_addr   (img_req_addr),
      .img_cancel     (img_cancel),
      .img_busy       (img_busy),
      .img_beat_valid (img_beat_valid),
      .img_beat_data  (img_beat_data),
      .img_beat_last  (img_beat_last),
      .img_beat_resp  (img_beat_resp),
      .m_ct_awvalid   (m_ct_awvalid),
      .m_ct_awready   (m_ct_awready),
      .m_ct_awid      (m_ct_awid),
      .m_ct_awaddr    (m_ct_awaddr),
      .m_ct_awlen     (m_ct_awlen),
      .m_ct_awsize    (m_ct_awsize),
      .m_ct_awburst   (m_ct_awburst),
      .m_ct_awcache   (m_ct_awcache),
      .m_ct_awprot    (m_ct_awprot),
      .m_ct_wvalid    (m_ct_wvalid),
      .m_ct_wready    (m_ct_wready),
      .m_ct_wdata     (m_ct_wdata),
      .m_ct_wstrb     (m_ct_wstrb),
      .m_ct_wlast     (m_ct_wlast),
      .m_ct_bvalid    (m_ct_bvalid),
      .m_ct_bready    (m_ct_bready),
      .m_ct_bid       (m_ct_bid),
      .m_ct_bresp     (m_ct_bresp),
      .m_ct_arvalid   (m_ct_arvalid),
      .m_ct_arready   (m_ct_arready),
      .m_ct_arid      (m_ct_arid),
      .m_ct_araddr    (m_ct_araddr),
      .m_ct_arlen     (m_ct_arlen),
      .m_ct_arsize    (m_ct_arsize),
      .m_ct_arburst   (m_ct_arburst),
      .m_ct_arcache   (m_ct_arcache),
      .m_ct_arprot    (m_ct_arprot),
      .m_ct_rvalid    (m_ct_rvalid),
      .m_ct_rready    (m_ct_rready),
      .m_ct_rid       (m_ct_rid),
      .m_ct_rdata     (m_ct_rdata),
      .m_ct_rresp     (m_ct_rresp),
      .m_ct_rlast     (m_ct_rlast)
  );

  // Key ports
  gb_dma_key #(
      .BEAT_W(BEAT_W)
  ) u_key0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .lrd_ar_valid  (rd_ar_valid[PORT_KEY0]),
      .lrd_ar_ready  (rd_ar_ready[PORT_KEY0]),
      .lrd_ar_addr   (rd_ar_addr[PORT_KEY0*`GB_AXI_ADDR_W+:`GB_AXI_ADDR_W]),
      .lrd_beat_valid(rd_beat_valid[PORT_KEY0]),
      .lrd_beat_data (rd_beat_data[PORT_KEY0*BEAT_W+:BEAT_W]),
      .lrd_beat_resp (rd_beat_resp[PORT_KEY0*2+:2]),
      .lrd_beat_space(rd_beat_space[PORT_KEY0]),
      .m_arvalid     (m_key0_arvalid),
      .m_arready     (m_key0_arready),
      .m_arid        (m_key0_arid),
      .m_araddr      (m_key0_araddr),
      .m_arlen       (m_key0_arlen),
      .m_arsize      (m_key0_arsize),
      .m_arburst     (m_key0_arburst),
      .m_arcache     (m_key0_arcache),
      .m_arprot      (m_key0_arprot),
      .m_rvalid      (m_key0_rvalid),
      .m_rready      (m_key0_rready),
      .m_rid         (m_key0_rid),
      .m_rdata       (m_key0_rdata),
      .m_rresp       (m_key0_rresp),
      .m_rlast       (m_key0_rlast)
  );

  gb_dma_key #(
      .BEAT_W(BEAT_W)
  ) u_key1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .lrd_ar_valid  (rd_ar_valid[PORT_KEY1]),
      .lrd_ar_ready  (rd_ar_ready[PORT_KEY1]),
      .lrd_ar_addr   (rd_ar_addr[PORT_KEY1*`GB_AXI_ADDR_W+:`GB_AXI_ADDR_W]),
      .lrd_beat_valid(rd_beat_valid[PORT_KEY1]),
      .lrd_beat_data (rd_beat_data[PORT_KEY1*BEAT_W+:BEAT_W]),
      .lrd_beat_resp (rd_beat_resp[PORT_KEY1*2+:2]),
      .lrd_beat_space(rd_beat_space[PORT_KEY1]),
      .m_arvalid     (m_key1_arvalid),
      .m_arready     (m_key1_arready),
      .m_arid        (m_key1_arid),
      .m_araddr      (m_key1_araddr),
      .m_arlen       (m_key1_arlen),
      .m_arsize      (m_key1_arsize),
      .m_arburst     (m_key1_arburst),
      .m_arcache     (m_key1_arcache),
      .m_arprot      (m_key1_arprot),
      .m_rvalid      (m_key1_rvalid),
      .m_rready      (m_key1_rready),
      .m_rid         (m_key1_rid),
      .m_rdata       (m_key1_rdata),
      .m_rresp       (m_key1_rresp),
      .m_rlast       (m_key1_rlast)
  );

  // Merge ciphertext reads and writes in command order
  assign ct_done_valid = order_valid && (order_write ? wr_done_valid : rd_done_valid[PORT_CT]);
  assign ct_done_tag   = order_write ? wr_done_tag : rd_done_tag[PORT_CT*`GB_TAG_W+:`GB_TAG_W];
  assign ct_done_resp  = order_write ? wr_done_resp : rd_done_resp[PORT_CT*2+:2];

  // Report one completion per cycle, round robin over the ports
  gb_dma_rr #(
      .WIDTH  (PORTS),
      .INDEX_W(2)
  ) u_done_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({rd_done_valid[PORT_KEY1], rd_done_valid[PORT_KEY0], ct_done_valid}),
      .advance    (1'b1),
      .grant      (done_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      // The one-hot grant is enough here
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign order_pop = done_grant[0];
  assign wr_done_ready = done_grant[0] && order_write;
  assign rd_done_ready[PORT_CT] = done_grant[0] && !order_write;
  assign rd_done_ready[PORT_KEY0] = done_grant[1];
  assign rd_done_ready[PORT_KEY1] = done_grant[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= (done_grant != 3'b000);
    end
  end

  always @(posedge clk) begin
    if (done_grant[0]) begin
      done_tag_reg  <= ct_done_tag;
      done_resp_reg <= ct_done_resp;
    end else if (done_grant[1]) begin
      done_tag_reg  <= rd_done_tag[PORT_KEY0*`GB_TAG_W+:`GB_TAG_W];
      done_resp_reg <= rd_done_resp[PORT_KEY0*2+:2];
    end else if (done_grant[2]) begin
      done_tag_reg  <= rd_done_tag[PORT_KEY1*`GB_TAG_W+:`GB_TAG_W];
      done_resp_reg <= rd_done_resp[PORT_KEY1*2+:2];
    end
  end

  assign done_valid = rst_n && done_valid_reg;
  assign done_tag   = done_tag_reg;
  assign done_resp  = done_resp_reg;

endmodule
