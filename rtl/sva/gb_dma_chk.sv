// DMA checker
`include "gb_defs.vh"

module gb_dma_chk #(
    parameter integer WORDS = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic [     `GB_DMC_W-1:0] cmd_data,
    input logic                      done_valid,
    input logic                      spad_wr_req_valid,
    input logic                      spad_wr_req_ready,
    input logic [    `GB_SLOT_W-1:0] spad_wr_req_slot,
    input logic [    `GB_LINE_W-1:0] spad_wr_req_wdata,
    input logic                      spad_rd_req_valid,
    input logic                      spad_rd_req_ready,
    input logic [    `GB_SLOT_W-1:0] spad_rd_req_slot,
    input logic                      spad_rd_rsp_valid,
    input logic                      desc_req_valid,
    input logic                      desc_req_ready,
    input logic [`GB_AXI_ADDR_W-1:0] desc_req_addr,
    input logic                      desc_rsp_valid,
    input logic                      stat_req_valid,
    input logic                      stat_req_ready,
    input logic [`GB_AXI_ADDR_W-1:0] stat_req_addr,
    input logic [`GB_AXI_DATA_W-1:0] stat_req_data,
    input logic                      stat_done_valid,
    input logic                      img_req_valid,
    input logic                      img_req_ready,
    input logic [`GB_AXI_ADDR_W-1:0] img_req_addr,
    input logic                      img_cancel,
    input logic                      img_busy,
    input logic                      img_beat_valid,
    input logic                      img_beat_last,
    input logic                      m_ct_arvalid,
    input logic                      m_ct_arready,
    input logic [  `GB_AXI_ID_W-1:0] m_ct_arid,
    input logic                      m_ct_rvalid,
    input logic                      m_ct_rready,
    input logic [  `GB_AXI_ID_W-1:0] m_ct_rid,
    input logic                      m_ct_rlast,
    input logic                      m_ct_wvalid,
    input logic [`GB_AXI_STRB_W-1:0] m_ct_wstrb,
    input logic [               2:0] rd_beat_valid,
    input logic [           3*7-1:0] rd_stored,
    input logic [               2:0] rd_meta_push,
    input logic [               2:0] rd_meta_room,
    input logic                      wr_capture_room,
    input logic [               6:0] wr_reserved,
    input logic                      ct_order_push,
    input logic                      ct_order_room,
    input logic [               2:0] done_push,
    input logic [               2:0] done_room,
    input logic                      wr_done_push,
    input logic                      wr_done_room,
    input logic                      beat_push,
    input logic                      beat_room
);

  import gb_chk_pkg::*;

  localparam integer OPEN_W = 16;
  localparam integer IMG_BEAT_W = 10;
  localparam logic [IMG_BEAT_W-1:0] IMG_LAST_BEAT = IMG_BEAT_W'(`GB_IMG_BEATS - 1);
  localparam logic [`GB_AXI_ID_W-1:0] ID_IMAGE = `GB_AXI_ID_W'(2);
  localparam integer IMG_OUT_W = 6;

  logic [        OPEN_W-1:0] cmd_open_reg;
  logic                      desc_open_reg;
  logic                      stat_open_reg;
  logic                      img_open_reg;
  logic [    IMG_BEAT_W-1:0] img_beat_reg;
  logic                      img_cancelled_reg;
  logic                      img_cancelled_old_reg;
  logic                      ar_held_reg;
  logic [     IMG_OUT_W-1:0] img_out_reg;
  logic                      img_start;
  logic                      ar_image_new;
  logic                      img_quiet;
  logic [               4:0] cmd_logn;
  // Only the offset within a 1 KiB block is checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`GB_AXI_ADDR_W-1:0] cmd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_logn = cmd_data[`GB_DMC_LOGN];
  assign cmd_addr = cmd_data[`GB_DMC_ADDR];

  // A request offered in the cycle of a cancel is not started
  assign img_start = img_req_valid && img_req_ready && !img_cancel;

  // An image burst presented on AR for the first time, and no image burst on AR or outstanding
  assign ar_image_new = m_ct_arvalid && !ar_held_reg && (m_ct_arid == ID_IMAGE);
  assign img_quiet = (img_out_reg == '0) && !(m_ct_arvalid && (m_ct_arid == ID_IMAGE));

  // Track commands and client requests in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open_reg <= '0;
      desc_open_reg <= 1'b0;
      stat_open_reg <= 1'b0;
      img_open_reg <= 1'b0;
      img_beat_reg <= '0;
      img_cancelled_reg <= 1'b0;
      img_cancelled_old_reg <= 1'b0;
      ar_held_reg <= 1'b0;
      img_out_reg <= '0;
    end else begin
      cmd_open_reg <= cmd_open_reg + OPEN_W'(cmd_valid && cmd_ready) - OPEN_W'(done_valid);
      if (desc_req_valid && desc_req_ready) begin
        desc_open_reg <= 1'b1;
      end else if (desc_rsp_valid) begin
        desc_open_reg <= 1'b0;
      end
      if (stat_req_valid && stat_req_ready) begin
        stat_open_reg <= 1'b1;
      end else if (stat_done_valid) begin
        stat_open_reg <= 1'b0;
      end
      // A cancelled read passes no further beat
      if (img_start) begin
        img_open_reg <= 1'b1;
      end else if ((img_beat_valid && img_beat_last) || img_cancel) begin
        img_open_reg <= 1'b0;
      end
      if (img_start) begin
        img_beat_reg <= '0;
      end else if (img_beat_valid) begin
        img_beat_reg <= img_beat_last ? '0 : img_beat_reg + 1'b1;
      end
      // Follow a cancel until the next read starts
      if (img_start) begin
        img_cancelled_reg <= 1'b0;
      end else if (img_cancel && img_busy) begin
        img_cancelled_reg <= 1'b1;
      end
      img_cancelled_old_reg <= img_cancelled_reg;
      // Count the image bursts that were taken on AR and have not returned RLAST
      ar_held_reg <= m_ct_arvalid && !m_ct_arready;
      img_out_reg <= img_out_reg + IMG_OUT_W'(m_ct_arvalid && m_ct_arready && (m_ct_arid == ID_IMAGE)) -
          IMG_OUT_W'(m_ct_rvalid && m_ct_rready && m_ct_rlast && (m_ct_rid == ID_IMAGE));
    end
  end

  // Every handshake idles in reset
  reset_idle :
  assert property (@(posedge clk)
    rst_n || (!cmd_ready && !done_valid && !spad_wr_req_valid && !spad_rd_req_valid &&
              !desc_req_ready && !desc_rsp_valid && !stat_req_ready && !stat_done_valid &&
              !img_req_ready && !img_beat_valid));

  // Commands held until taken
  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, cmd_valid, cmd_ready, cmd_data
  ));

  // Commands name a whole limb at a 1 KiB boundary on a real port
  cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cmd_valid || ((cmd_logn >= 5'(`GB_LOGN_MIN)) && (cmd_logn <= 5'(`GB_LOGN_MAX)) &&
                   (cmd_addr[9:0] == 10'd0) &&
                   ((cmd_data[`GB_DMC_OP] == `GB_DMOP_WRITE) || (cmd_data[`GB_DMC_PORT] != 2'd3))));

  // Completion only for a command taken
  done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !done_valid || (cmd_open_reg != '0));

  // Scratchpad requests held until granted
  spad_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_wr_req_valid, spad_wr_req_ready, {spad_wr_req_slot, spad_wr_req_wdata}
  ));

  spad_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, spad_rd_req_valid, spad_rd_req_ready, spad_rd_req_slot
  ));

  // Client requests held until taken
  desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, desc_req_valid, desc_req_ready, desc_req_addr
  ));

  stat_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, stat_req_valid, stat_req_ready, {stat_req_addr, stat_req_data}
  ));

  img_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, img_req_valid, img_req_ready, img_req_addr
  ));

  // One client request of each kind at a time, each answered once
  desc_one :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_rsp_valid || desc_open_reg);

  stat_one :
  assert property (@(posedge clk) disable iff (!rst_n) !stat_done_valid || stat_open_reg);

  img_one :
  assert property (@(posedge clk) disable iff (!rst_n) !img_beat_valid || img_open_reg);

  img_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    !img_beat_valid || (img_beat_last == (img_beat_reg == IMG_LAST_BEAT)));

  img_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(img_req_valid && img_req_ready) || !img_open_reg);

  img_taken_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(img_req_valid && img_req_ready) || !img_busy);

  // A request taken in the cycle of a cancel starts no read
  img_cancel_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (img_req_valid && img_req_ready && img_cancel) |=> !img_busy);

  // A cancel stops the issue of image bursts after its own cycle and the beats after its cycle
  img_cancel_stops_ar :
  assert property (@(posedge clk) disable iff (!rst_n) !(img_cancelled_old_reg && ar_image_new));

  img_cancel_drops_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !(img_cancelled_reg && img_beat_valid));

  // img_busy falls only once every image burst has returned its last beat, and then soon
  img_busy_ends_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(img_busy) |-> img_quiet);

  img_cancel_ends_soon :
  assert property (@(posedge clk) disable iff (!rst_n)
    (img_cancel && img_busy && img_quiet) ##1 img_quiet |-> ##1 (!img_busy || !img_cancelled_reg));

  img_cancel_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    (img_cancelled_reg && img_quiet) |-> ##2 (!img_busy || !img_cancelled_reg));

  // Write data carries full strobes
  w_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_ct_wvalid || (m_ct_wstrb == {`GB_AXI_STRB_W{1'b1}}));

  // Line buffers never overrun
  rd_words_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_stored[6:0] <= 7'(WORDS)) && (rd_stored[13:7] <= 7'(WORDS)) &&
    (rd_stored[20:14] <= 7'(WORDS)));

  rd_word_free_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rd_beat_valid[0] == 1'b0) || (rd_stored[6:0] < 7'(WORDS))) &&
    ((rd_beat_valid[1] == 1'b0) || (rd_stored[13:7] < 7'(WORDS))) &&
    ((rd_beat_valid[2] == 1'b0) || (rd_stored[20:14] < 7'(WORDS))));

  rd_meta_fits :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_meta_push & ~rd_meta_room) == 3'b000);

  wr_words_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_reserved <= 7'(WORDS));

  // A line read from the scratchpad lands only in a capture register that has drained
  wr_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n) !spad_rd_rsp_valid || wr_capture_room);

  // Queues fed without a ready never overflow
  ct_order_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !ct_order_push || ct_order_room);

  done_fits :
  assert property (@(posedge clk) disable iff (!rst_n) (done_push & ~done_room) == 3'b000);

  wr_done_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_done_push || wr_done_room);

  beat_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_push || beat_room);

endmodule

bind gb_dma gb_dma_chk u_gb_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .done_valid(done_valid),
    .spad_wr_req_valid(spad_wr_req_valid),
    .spad_wr_req_ready(spad_wr_req_ready),
    .spad_wr_req_slot(spad_wr_req_slot),
    .spad_wr_req_wdata(spad_wr_req_wdata),
    .spad_rd_req_valid(spad_rd_req_valid),
    .spad_rd_req_ready(spad_rd_req_ready),
    .spad_rd_req_slot(spad_rd_req_slot),
    .spad_rd_rsp_valid(spad_rd_rsp_valid),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_addr(desc_req_addr),
    .desc_rsp_valid(desc_rsp_valid),
    .stat_req_valid(stat_req_valid),
    .stat_req_ready(stat_req_ready),
    .stat_req_addr(stat_req_addr),
    .stat_req_data(stat_req_data),
    .stat_done_valid(stat_done_valid),
    .img_req_valid(img_req_valid),
    .img_req_ready(img_req_ready),
    .img_req_addr(img_req_addr),
    .img_cancel(img_cancel),
    .img_busy(img_busy),
    .img_beat_valid(img_beat_valid),
    .img_beat_last(img_beat_last),
    .m_ct_arvalid(m_ct_arvalid),
    .m_ct_arready(m_ct_arready),
    .m_ct_arid(m_ct_arid),
    .m_ct_rvalid(m_ct_rvalid),
    .m_ct_rready(m_ct_rready),
    .m_ct_rid(m_ct_rid),
    .m_ct_rlast(m_ct_rlast),
    .m_ct_wvalid(m_ct_wvalid),
    .m_ct_wstrb(m_ct_wstrb),
    .rd_beat_valid(rd_beat_valid),
    .rd_stored({g_rd[2].u_rd.stored_words, g_rd[1].u_rd.stored_words, g_rd[0].u_rd.stored_words}),
    .rd_meta_push({
      g_rd[2].u_rd.u_meta.push_valid, g_rd[1].u_rd.u_meta.push_valid, g_rd[0].u_rd.u_meta.push_valid
    }),
    .rd_meta_room({
      g_rd[2].u_rd.u_meta.push_ready, g_rd[1].u_rd.u_meta.push_ready, g_rd[0].u_rd.u_meta.push_ready
    }),
    .wr_capture_room(!u_wr.capture_full_reg[u_wr.capture_wr_reg] ||
                     ((u_wr.capture_rd_reg == u_wr.capture_wr_reg) && (u_wr.drain_left_reg <= 4'd1))),
    .wr_reserved(u_wr.reserved_reg),
    .ct_order_push(u_ct.u_order_q.push_valid),
    .ct_order_room(u_ct.u_order_q.push_ready),
    .done_push(u_spw.done_push),
    .done_room({
      u_spw.g_port[2].u_done_q.push_ready,
      u_spw.g_port[1].u_done_q.push_ready,
      u_spw.g_port[0].u_done_q.push_ready
    }),
    .wr_done_push(u_wr.u_done_q.push_valid),
    .wr_done_room(u_wr.u_done_q.push_ready),
    .beat_push(u_wr.u_beat_q.push_valid),
    .beat_room(u_wr.u_beat_q.push_ready)
);

bind gb_dma gb_axi_chk #(
    .READ_ONLY(0),
    .ID_W     (`GB_AXI_ID_W),
    .ADDR_W   (`GB_AXI_ADDR_W),
    .DATA_W   (`GB_AXI_DATA_W)
) u_ct_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_ct_awvalid),
    .awready(m_ct_awready),
    .awid   (m_ct_awid),
    .awaddr (m_ct_awaddr),
    .awlen  (m_ct_awlen),
    .awsize (m_ct_awsize),
    .awburst(m_ct_awburst),
    .awcache(m_ct_awcache),
    .awprot (m_ct_awprot),
    .wvalid (m_ct_wvalid),
    .wready (m_ct_wready),
    .wdata  (m_ct_wdata),
    .wstrb  (m_ct_wstrb),
    .wlast  (m_ct_wlast),
    .bvalid (m_ct_bvalid),
    .bready (m_ct_bready),
    .bid    (m_ct_bid),
    .bresp  (m_ct_bresp),
    .arvalid(m_ct_arvalid),
    .arready(m_ct_arready),
    .arid   (m_ct_arid),
    .araddr (m_ct_araddr),
    .arlen  (m_ct_arlen),
    .arsize (m_ct_arsize),
    .arburst(m_ct_arburst),
    .arcache(m_ct_arcache),
    .arprot (m_ct_arprot),
    .rvalid (m_ct_rvalid),
    .rready (m_ct_rready),
    .rid    (m_ct_rid),
    .rdata  (m_ct_rdata),
    .rresp  (m_ct_rresp),
    .rlast  (m_ct_rlast)
);

bind gb_dma gb_axi_chk #(
    .READ_ONLY(1),
    .ID_W     (`GB_AXI_ID_W),
    .ADDR_W   (`GB_AXI_ADDR_W),
    .DATA_W   (`GB_AXI_DATA_W)
) u_key0_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_key0_arvalid),
    .arready(m_key0_arready),
    .arid   (m_key0_arid),
    .araddr (m_key0_araddr),
    .arlen  (m_key0_arlen),
    .arsize (m_key0_arsize),
    .arburst(m_key0_arburst),
    .arcache(m_key0_arcache),
    .arprot (m_key0_arprot),
    .rvalid (m_key0_rvalid),
    .rready (m_key0_rready),
    .rid    (m_key0_rid),
    .rdata  (m_key0_rdata),
    .rresp  (m_key0_rresp),
    .rlast  (m_key0_rlast)
);

bind gb_dma gb_axi_chk #(
    .READ_ONLY(1),
    .ID_W     (`GB_AXI_ID_W),
    .ADDR_W   (`GB_AXI_ADDR_W),
    .DATA_W   (`GB_AXI_DATA_W)
) u_key1_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_key1_arvalid),
    .arready(m_key1_arready),
    .arid   (m_key1_arid),
    .araddr (m_key1_araddr),
    .arlen  (m_key1_arlen),
    .arsize (m_key1_arsize),
    .arburst(m_key1_arburst),
    .arcache(m_key1_arcache),
    .arprot (m_key1_arprot),
    .rvalid (m_key1_rvalid),
    .rready (m_key1_rready),
    .rid    (m_key1_rid),
    .rdata  (m_key1_rdata),
    .rresp  (m_key1_rresp),
    .rlast  (m_key1_rlast)
);
