// DMA ciphertext port
`include "gb_defs.vh"

module gb_dma_ct #(
    // Narrow the data only to lay the parent out at a reduced size. Every client keeps its
    // requests, IDs and burst counts, so only the data registers shrink.
    parameter integer BEAT_W = `GB_AXI_DATA_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      lrd_ar_valid,
    output wire                      lrd_ar_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] lrd_ar_addr,
    output wire                      lrd_beat_valid,
    output wire [        BEAT_W-1:0] lrd_beat_data,
    output wire [               1:0] lrd_beat_resp,
    input  wire                      lrd_beat_space,
    input  wire                      lwr_aw_valid,
    output wire                      lwr_aw_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] lwr_aw_addr,
    input  wire                      lwr_beat_valid,
    output wire                      lwr_beat_ready,
    input  wire [        BEAT_W-1:0] lwr_beat_data,
    input  wire                      lwr_beat_last,
    output wire                      lwr_b_valid,
    output wire [               1:0] lwr_b_resp,
    input  wire                      desc_req_valid,
    output wire                      desc_req_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] desc_req_addr,
    output wire                      desc_rsp_valid,
    output wire [        BEAT_W-1:0] desc_rsp_data,
    output wire [               1:0] desc_rsp_resp,
    input  wire                      stat_req_valid,
    output wire                      stat_req_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] stat_req_addr,
    input  wire [        BEAT_W-1:0] stat_req_data,
    output wire                      stat_done_valid,
    output wire [               1:0] stat_done_resp,
    input  wire                      img_req_valid,
    output wire                      img_req_ready,
    input  wire [`GB_AXI_ADDR_W-1:0] img_req_addr,
    input  wire                      img_cancel,
    output wire                      img_busy,
    output wire                      img_beat_valid,
    output wire [        BEAT_W-1:0] img_beat_data,
    output wire                      img_beat_last,
    output wire [               1:0] img_beat_resp,
    output wire                      m_ct_awvalid,
    input  wire                      m_ct_awready,
    output wire [  `GB_AXI_ID_W-1:0] m_ct_awid,
    output wire [`GB_AXI_ADDR_W-1:0] m_ct_awaddr,
    output wire [               7:0] m_ct_awlen,
    output wire [               2:0] m_ct_awsize,
    output wire [               1:0] m_ct_awburst,
    output wire [               3:0] m_ct_awcache,
    output wire [               2:0] m_ct_awprot,
    output wire                      m_ct_wvalid,
    input  wire                      m_ct_wready,
    output wire [        BEAT_W-1:0] m_ct_wdata,
    output wire [      BEAT_W/8-1:0] m_ct_wstrb,
    output wire                      m_ct_wlast,
    input  wire                      m_ct_bvalid,
    output wire                      m_ct_bready,
    input  wire [  `GB_AXI_ID_W-1:0] m_ct_bid,
    input  wire [               1:0] m_ct_bresp,
    output wire                      m_ct_arvalid,
    input  wire                      m_ct_arready,
    output wire [  `GB_AXI_ID_W-1:0] m_ct_arid,
    output wire [`GB_AXI_ADDR_W-1:0] m_ct_araddr,
    output wire [               7:0] m_ct_arlen,
    output wire [               2:0] m_ct_arsize,
    output wire [               1:0] m_ct_arburst,
    output wire [               3:0] m_ct_arcache,
    output wire [               2:0] m_ct_arprot,
    input  wire                      m_ct_rvalid,
    output wire                      m_ct_rready,
    input  wire [  `GB_AXI_ID_W-1:0] m_ct_rid,
    input  wire [        BEAT_W-1:0] m_ct_rdata,
    input  wire [               1:0] m_ct_rresp,
    input  wire                      m_ct_rlast
);

  localparam integer BEAT_STRB_W = BEAT_W / 8;
  localparam [`GB_AXI_ID_W-1:0] ID_LIMB = 5'd0;
  localparam [`GB_AXI_ID_W-1:0] ID_DESC = 5'd1;
  localparam [`GB_AXI_ID_W-1:0] ID_IMAGE = 5'd2;
  localparam [`GB_AXI_ID_W-1:0] ID_STATUS = 5'd1;
  localparam [7:0] LEN_FULL = `GB_AXI_BURST_BEATS - 1;
  localparam [7:0] LEN_SINGLE = 8'd0;
  localparam integer IMG_TAIL = `GB_IMG_BEATS % `GB_AXI_BURST_BEATS;
  localparam integer IMG_BURSTS = (`GB_IMG_BEATS + `GB_AXI_BURST_BEATS - 1) / `GB_AXI_BURST_BEATS;
  localparam integer LEN_IMG_TAIL_INT = (IMG_TAIL == 0) ? `GB_AXI_BURST_BEATS - 1 : IMG_TAIL - 1;
  localparam [7:0] LEN_IMG_TAIL = LEN_IMG_TAIL_INT[7:0];
  localparam integer IMG_BURST_W = 6;
  localparam integer IMG_BEAT_W = 10;
  localparam [IMG_BURST_W-1:0] IMG_BURSTS_ALL = IMG_BURSTS[IMG_BURST_W-1:0];
  localparam [IMG_BEAT_W-1:0] IMG_LAST_BEAT = `GB_IMG_BEATS - 1;
  localparam integer IMG_OUT_W = 6;
  localparam integer OUT_W = 6;
  localparam [OUT_W-1:0] OUT_LIMIT = `GB_AXI_OUTSTANDING;
  localparam [`GB_AXI_ADDR_W-1:0] BURST_STEP = 64'd1024;
  localparam integer ORDER_DEPTH = 32;
  localparam integer ORDER_ADDR_W = 5;

  // Read request state
  reg                       desc_busy_reg;
  reg                       desc_pending_reg;
  reg  [`GB_AXI_ADDR_W-1:0] desc_addr_reg;
  reg                       img_busy_reg;
  reg  [   IMG_BURST_W-1:0] img_left_reg;
  reg  [`GB_AXI_ADDR_W-1:0] img_addr_reg;
  reg  [    IMG_BEAT_W-1:0] img_beat_reg;
  reg  [     IMG_OUT_W-1:0] img_out_reg;
  reg                       img_drop_reg;
  wire                      img_start;
  wire                      img_issue;
  wire                      img_return;
  wire                      img_pending;

  wire [               2:0] ar_grant;
  wire                      ar_load;
  reg                       arvalid_reg;
  reg  [  `GB_AXI_ID_W-1:0] arid_reg;
  reg  [`GB_AXI_ADDR_W-1:0] araddr_reg;
  reg  [               7:0] arlen_reg;
  reg  [         OUT_W-1:0] rd_out_reg;
  wire                      r_fire;

  reg                       r_valid_reg;
  reg  [  `GB_AXI_ID_W-1:0] r_id_reg;
  reg                       r_last_reg;
  reg  [        BEAT_W-1:0] r_data_reg;
  reg  [               1:0] r_resp_reg;
  wire                      r_desc;
  wire                      r_image;

  // Write request state
  reg                       stat_busy_reg;
  reg                       stat_pending_reg;
  reg  [`GB_AXI_ADDR_W-1:0] stat_addr_reg;
  reg  [        BEAT_W-1:0] stat_data_reg;
  reg                       stat_done_reg;
  reg  [               1:0] stat_resp_reg;

  wire [               1:0] aw_grant;
  wire                      aw_load;
  reg                       awvalid_reg;
  reg                       aw_status_reg;
  reg  [`GB_AXI_ADDR_W-1:0] awaddr_reg;
  reg  [               7:0] awlen_reg;
  reg  [         OUT_W-1:0] wr_out_reg;
  wire                      aw_fire;
  wire                      b_fire;

  wire                      order_valid;
  wire                      order_status;
  wire                      order_pop;
  wire                      w_open;
  wire                      w_status;
  wire                      w_limb;
  reg                       wvalid_reg;
  reg  [        BEAT_W-1:0] wdata_reg;
  reg                       wlast_reg;

  assign r_fire  = m_ct_rvalid && m_ct_rready;
  assign aw_fire = m_ct_awvalid && m_ct_awready;
  assign b_fire  = m_ct_bvalid && m_ct_bready;

  // Take client requests, one of each kind at a time
  assign desc_req_ready = rst_n && !desc_busy_reg;
  assign img_req_ready  = rst_n && !img_busy_reg;
  assign stat_req_ready = rst_n && !stat_busy_reg;
  assign img_pending    = img_busy_reg && (img_left_reg != {IMG_BURST_W{1'b0}});

  // Grant the read address round robin over limb, descriptor and image
  gb_dma_rr #(
      .WIDTH  (3),
      .INDEX_W(2)
  ) u_ar_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({img_pending, desc_pending_reg, lrd_ar_valid}),
      .advance    (ar_load),
      .grant      (ar_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      // The one-hot grant is enough here
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ar_load = (!arvalid_reg || m_ct_arready) && (rd_out_reg != OUT_LIMIT) && (ar_grant != 3'b000);
  assign lrd_ar_ready = ar_load && ar_grant[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
      rd_out_reg  <= {OUT_W{1'b0}};
    end else begin
      if (ar_load) begin
        arvalid_reg <= 1'b1;
      end else if (m_ct_arready) begin
        arvalid_reg <= 1'b0;
      end
      rd_out_reg <= rd_out_reg + {{(OUT_W - 1) {1'b0}}, ar_load} -
          {{(OUT_W - 1) {1'b0}}, r_fire && m_ct_rlast};
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      if (ar_grant[1]) begin
        arid_reg   <= ID_DESC;
        araddr_reg <= desc_addr_reg;
        arlen_reg  <= LEN_SINGLE;
      end else if (ar_grant[2]) begin
        arid_reg <= ID_IMAGE;
        araddr_reg <= img_addr_reg;
        arlen_reg <= (img_left_reg == {{(IMG_BURST_W - 1) {1'b0}}, 1'b1}) ? LEN_IMG_TAIL : LEN_FULL;
      end else begin
        arid_reg   <= ID_LIMB;
        araddr_reg <= lrd_ar_addr;
        arlen_reg  <= LEN_FULL;
      end
    end
  end

  // Descriptor fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_busy_reg    <= 1'b0;
      desc_pending_reg <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        desc_busy_reg    <= 1'b1;
        desc_pending_reg <= 1'b1;
      end else begin
        if (ar_load && ar_grant[1]) begin
          desc_pending_reg <= 1'b0;
        end
        if (r_desc) begin
          desc_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (desc_req_valid && desc_req_ready) begin
      desc_addr_reg <= desc_req_addr;
    end
  end

  // Parameter image read
  // A request offered in the cycle of a cancel is not started.
  assign img_start  = img_req_valid && img_req_ready && !img_cancel;
  assign img_issue  = ar_load && ar_grant[2];
  assign img_return = r_image && r_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      img_busy_reg <= 1'b0;
      img_left_reg <= {IMG_BURST_W{1'b0}};
      img_beat_reg <= {IMG_BEAT_W{1'b0}};
      img_out_reg  <= {IMG_OUT_W{1'b0}};
      img_drop_reg <= 1'b0;
    end else begin
      if (img_start) begin
        img_busy_reg <= 1'b1;
        img_left_reg <= IMG_BURSTS_ALL;
        img_beat_reg <= {IMG_BEAT_W{1'b0}};
        img_drop_reg <= 1'b0;
      end else begin
        // Stop the issue at a cancel and drop the beats still to come
        if (img_cancel && img_busy_reg) begin
          img_left_reg <= {IMG_BURST_W{1'b0}};
          img_drop_reg <= 1'b1;
        end else if (img_issue) begin
          img_left_reg <= img_left_reg - 1'b1;
        end
        if (r_image) begin
          img_beat_reg <= (img_beat_reg == IMG_LAST_BEAT) ? {IMG_BEAT_W{1'b0}} : img_beat_reg + 1'b1;
        end
        // End a whole read at its last beat, a cancelled one once no burst is left or outstanding
        if (r_image && (img_beat_reg == IMG_LAST_BEAT)) begin
          img_busy_reg <= 1'b0;
        end
        if (img_drop_reg && (img_left_reg == {IMG_BURST_W{1'b0}}) &&
            (img_out_reg == {IMG_OUT_W{1'b0}})) begin
          img_busy_reg <= 1'b0;
        end
      end
      // Count the image bursts issued and not yet returned
      img_out_reg <= img_out_reg + {{(IMG_OUT_W - 1) {1'b0}}, img_issue} -
          {{(IMG_OUT_W - 1) {1'b0}}, img_return};
    end
  end

  always @(posedge clk) begin
    if (img_start) begin
      img_addr_reg <= img_req_addr;
    end else if (img_issue) begin
      img_addr_reg <= img_addr_reg + BURST_STEP;
    end
  end

  // Register read data, then route it by ID
  assign m_ct_rready = rst_n && lrd_beat_space;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_fire;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r_id_reg   <= m_ct_rid;
      r_last_reg <= m_ct_rlast;
      r_data_reg <= m_ct_rdata;
      r_resp_reg <= m_ct_rresp;
    end
  end

  assign r_desc         = r_valid_reg && (r_id_reg == ID_DESC);
  assign r_image        = r_valid_reg && (r_id_reg == ID_IMAGE);
  assign lrd_beat_valid = r_valid_reg && !r_desc && !r_image;
  assign lrd_beat_data  = r_data_reg;
  assign lrd_beat_resp  = r_resp_reg;
  assign desc_rsp_valid = rst_n && r_desc;
  assign desc_rsp_data  = r_data_reg;
  assign desc_rsp_resp  = r_resp_reg;
  assign img_beat_valid = rst_n && r_image && !img_drop_reg;
  assign img_beat_data  = r_data_reg;
  assign img_beat_resp  = r_resp_reg;
  assign img_beat_last  = (img_beat_reg == IMG_LAST_BEAT);
  assign img_busy       = img_busy_reg;

  // Status record write
  always @(posedge clk) begin
    if (!rst_n) begin
      stat_busy_reg    <= 1'b0;
      stat_pending_reg <= 1'b0;
      stat_done_reg    <= 1'b0;
    end else begin
      stat_done_reg <= b_fire && (m_ct_bid == ID_STATUS);
      if (stat_req_valid && stat_req_ready) begin
        stat_busy_reg    <= 1'b1;
        stat_pending_reg <= 1'b1;
      end else begin
        if (aw_load && aw_grant[1]) begin
          stat_pending_reg <= 1'b0;
        end
        if (b_fire && (m_ct_bid == ID_STATUS)) begin
          stat_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (stat_req_valid && stat_req_ready) begin
      stat_addr_reg <= stat_req_addr;
      stat_data_reg <= stat_req_data;
    end
    if (b_fire) begin
      stat_resp_reg <= m_ct_bresp;
    end
  end

  assign stat_done_valid = rst_n && stat_done_reg;
  assign stat_done_resp  = stat_resp_reg;

  // Grant the write address round robin over limb and status
  gb_dma_rr #(
      .WIDTH  (2),
      .INDEX_W(1)
  ) u_aw_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({stat_pending_reg, lwr_aw_valid}),
      .advance    (aw_load),
      .grant      (aw_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      // The one-hot grant is enough here
      .grant_index()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign aw_load = (!awvalid_reg || m_ct_awready) && (wr_out_reg != OUT_LIMIT) && (aw_grant != 2'b00);
  assign lwr_aw_ready = aw_load && aw_grant[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
      wr_out_reg  <= {OUT_W{1'b0}};
    end else begin
      if (aw_load) begin
        awvalid_reg <= 1'b1;
      end else if (m_ct_awready) begin
        awvalid_reg <= 1'b0;
      end
      wr_out_reg <= wr_out_reg + {{(OUT_W - 1) {1'b0}}, aw_load} - {{(OUT_W - 1) {1'b0}}, b_fire};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_status_reg <= aw_grant[1];
      awaddr_reg    <= aw_grant[1] ? stat_addr_reg : lwr_aw_addr;
      awlen_reg     <= aw_grant[1] ? LEN_SINGLE : LEN_FULL;
    end
  end

  // Keep W in AW order
  // A burst enters the order queue only once its address is taken, so W never leads AW.
  gb_fifo #(
      .WIDTH (1),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      // The outstanding limit bounds the queue to its depth
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (aw_status_reg),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_status),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed here
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_open = !wvalid_reg || m_ct_wready;
  assign w_status = w_open && order_valid && order_status;
  assign w_limb = w_open && order_valid && !order_status && lwr_beat_valid;
  assign order_pop = w_status || (w_limb && lwr_beat_last);
  assign lwr_beat_ready = w_limb;

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg <= 1'b0;
    end else if (w_status || w_limb) begin
      wvalid_reg <= 1'b1;
    end else if (m_ct_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_status) begin
      wdata_reg <= stat_data_reg;
      wlast_reg <= 1'b1;
    end else if (w_limb) begin
      wdata_reg <= lwr_beat_data;
      wlast_reg <= lwr_beat_last;
    end
  end

  // Route write responses by ID
  assign m_ct_bready = rst_n;
  assign lwr_b_valid = b_fire && (m_ct_bid != ID_STATUS);
  assign lwr_b_resp  = m_ct_bresp;

  // Drive the master
  assign m_ct_arvalid = rst_n && arvalid_reg;
  assign m_ct_arid    = arid_reg;
  assign m_ct_araddr  = araddr_reg;
  assign m_ct_arlen   = arlen_reg;
  assign m_ct_arsize  = 3'd6;
  assign m_ct_arburst = 2'b01;
  assign m_ct_arcache = 4'b0011;
  assign m_ct_arprot  = 3'b000;
  assign m_ct_awvalid = rst_n && awvalid_reg;
  assign m_ct_awid    = aw_status_reg ? ID_STATUS : ID_LIMB;
  assign m_ct_awaddr  = awaddr_reg;
  assign m_ct_awlen   = awlen_reg;
  assign m_ct_awsize  = 3'd6;
  assign m_ct_awburst = 2'b01;
  assign m_ct_awcache = 4'b0011;
  assign m_ct_awprot  = 3'b000;
  assign m_ct_wvalid  = rst_n && wvalid_reg;
  assign m_ct_wdata   = wdata_reg;
  assign m_ct_wstrb   = {BEAT_STRB_W{1'b1}};
  assign m_ct_wlast   = wlast_reg;

endmodule
