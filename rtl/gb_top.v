// Goby-FHE top level
`include "gb_defs.vh"

module gb_top #(
    parameter integer KSR = 0,
    parameter integer SPAD_ROWS = `GB_SPAD_ROWS_FULL,
    parameter integer ONE_LIMB_RINGS = 0
) (
    input wire clk,
    input wire rst_n,
    output wire irq,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`GB_LITE_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`GB_LITE_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`GB_LITE_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`GB_LITE_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire m_ct_awvalid,
    input wire m_ct_awready,
    output wire [`GB_AXI_ID_W-1:0] m_ct_awid,
    output wire [`GB_AXI_ADDR_W-1:0] m_ct_awaddr,
    output wire [7:0] m_ct_awlen,
    output wire [2:0] m_ct_awsize,
    output wire [1:0] m_ct_awburst,
    output wire [3:0] m_ct_awcache,
    output wire [2:0] m_ct_awprot,
    output wire m_ct_wvalid,
    input wire m_ct_wready,
    output wire [`GB_AXI_DATA_W-1:0] m_ct_wdata,
    output wire [`GB_AXI_STRB_W-1:0] m_ct_wstrb,
    output wire m_ct_wlast,
    input wire m_ct_bvalid,
    output wire m_ct_bready,
    input wire [`GB_AXI_ID_W-1:0] m_ct_bid,
    input wire [1:0] m_ct_bresp,
    output wire m_ct_arvalid,
    input wire m_ct_arready,
    output wire [`GB_AXI_ID_W-1:0] m_ct_arid,
    output wire [`GB_AXI_ADDR_W-1:0] m_ct_araddr,
    output wire [7:0] m_ct_arlen,
    output wire [2:0] m_ct_arsize,
    output wire [1:0] m_ct_arburst,
    output wire [3:0] m_ct_arcache,
    output wire [2:0] m_ct_arprot,
    input wire m_ct_rvalid,
    output wire m_ct_rready,
    input wire [`GB_AXI_ID_W-1:0] m_ct_rid,
    input wire [`GB_AXI_DATA_W-1:0] m_ct_rdata,
    input wire [1:0] m_ct_rresp,
    input wire m_ct_rlast,
    output wire m_key0_arvalid,
    input wire m_key0_arready,
    output wire [`GB_AXI_ID_W-1:0] m_key0_arid,
    output wire [`GB_AXI_ADDR_W-1:0] m_key0_araddr,
    output wire [7:0] m_key0_arlen,
    output wire [2:0] m_key0_arsize,
    output wire [1:0] m_key0_arburst,
    output wire [3:0] m_key0_arcache,
    output wire [2:0] m_key0_arprot,
    input wire m_key0_rvalid,
    output wire m_key0_rready,
    input wire [`GB_AXI_ID_W-1:0] m_key0_rid,
    input wire [`GB_AXI_DATA_W-1:0] m_key0_rdata,
    input wire [1:0] m_key0_rresp,
    input wire m_key0_rlast,
    output wire m_key1_arvalid,
    input wire m_key1_arready,
    output wire [`GB_AXI_ID_W-1:0] m_key1_arid,
    output wire [`GB_AXI_ADDR_W-1:0] m_key1_araddr,
    output wire [7:0] m_key1_arlen,
    output wire [2:0] m_key1_arsize,
    output wire [1:0] m_key1_arburst,
    output wire [3:0] m_key1_arcache,
    output wire [2:0] m_key1_arprot,
    input wire m_key1_rvalid,
    output wire m_key1_rready,
    input wire [`GB_AXI_ID_W-1:0] m_key1_rid,
    input wire [`GB_AXI_DATA_W-1:0] m_key1_rdata,
    input wire [1:0] m_key1_rresp,
    input wire m_key1_rlast
);

  localparam [`GB_LINE_W-1:0] LINE_ZERO = {`GB_LINE_COEFS{`GB_COEF_W'd0}};

  // Scratchpad requester ports, requester r at [r*W +: W]
  wire [           `GB_SPAD_NUM_REQ-1:0] spad_req_valid;
  wire [           `GB_SPAD_NUM_REQ-1:0] spad_req_write;
  wire [`GB_SPAD_NUM_REQ*`GB_SLOT_W-1:0] spad_req_slot;
  wire [`GB_SPAD_NUM_REQ*`GB_LINE_W-1:0] spad_req_wdata;
  // Write requesters get no read data, and the automorphism requesters are idle in the KS build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           `GB_SPAD_NUM_REQ-1:0] spad_req_ready;
  wire [           `GB_SPAD_NUM_REQ-1:0] spad_rsp_valid;
  wire [`GB_SPAD_NUM_REQ*`GB_LINE_W-1:0] spad_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit command ports
  wire                                   ntt_cmd_valid;
  wire                                   ntt_cmd_ready;
  wire [                 `GB_NTTC_W-1:0] ntt_cmd_data;
  wire                                   ntt_done_valid;
  wire [                  `GB_TAG_W-1:0] ntt_done_tag;
  wire                                   bconv_cmd_valid;
  wire                                   bconv_cmd_ready;
  wire [                  `GB_BCC_W-1:0] bconv_cmd_data;
  wire                                   bconv_done_valid;
  wire [                  `GB_TAG_W-1:0] bconv_done_tag;
  wire                                   kmac_cmd_valid;
  wire                                   kmac_cmd_ready;
  wire [                  `GB_KMC_W-1:0] kmac_cmd_data;
  wire                                   kmac_done_valid;
  wire [                  `GB_TAG_W-1:0] kmac_done_tag;
  wire                                   mdown_cmd_valid;
  wire                                   mdown_cmd_ready;
  wire [                  `GB_MDC_W-1:0] mdown_cmd_data;
  wire                                   mdown_done_valid;
  wire [                  `GB_TAG_W-1:0] mdown_done_tag;
  wire                                   kexp_cmd_valid;
  wire                                   kexp_cmd_ready;
  wire [                  `GB_KXC_W-1:0] kexp_cmd_data;
  wire                                   kexp_done_valid;
  wire [                  `GB_TAG_W-1:0] kexp_done_tag;
  wire                                   dma_cmd_valid;
  wire                                   dma_cmd_ready;
  wire [                  `GB_DMC_W-1:0] dma_cmd_data;
  wire                                   dma_done_valid;
  wire [                  `GB_TAG_W-1:0] dma_done_tag;
  // The KS build has no automorphism unit to take these
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   auto_cmd_valid;
  wire [                  `GB_AUC_W-1:0] auto_cmd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                   auto_cmd_ready;
  wire                                   auto_done_valid;
  wire [                  `GB_TAG_W-1:0] auto_done_tag;
  wire [                            1:0] dma_done_resp;

  // Control between gb_cmd, gb_seq and gb_param
  wire                                   job_valid;
  wire                                   job_ready;
  wire [                 `GB_DESC_W-1:0] job_desc;
  wire [                            1:0] job_queue;
  wire [                           31:0] job_index;
  wire                                   ctx_free;
  wire [             `GB_NUM_QUEUES-1:0] queue_busy;
  wire                                   cpl_valid;
  wire                                   cpl_ready;
  wire [                            1:0] cpl_queue;
  wire                                   cpl_irq;
  wire [                 `GB_DESC_W-1:0] cpl_record;
  wire                                   abort_valid;
  wire [                            1:0] abort_queue;
  wire                                   load_valid;
  wire                                   load_ready;
  wire [                            1:0] load_queue;
  wire [                            2:0] load_slot;
  wire [                           63:0] load_addr;
  wire                                   load_done_valid;
  wire [                            1:0] load_done_queue;
  wire [                   `GB_ST_W-1:0] load_done_status;
  wire [                           31:0] load_done_detail;
  wire [                            2:0] load_done_slot;
  wire [                  `GB_GEN_W-1:0] load_done_gen;
  wire [           `GB_NUM_SLOTS*64-1:0] slot_state;
  wire                                   ntt_busy;
  wire                                   dp_idle;
  wire [                           63:0] cycle;
  wire                                   acq_valid;
  wire [                            2:0] acq_slot;
  wire                                   acq_ok;
  wire                                   acq_image;
  wire [                  `GB_GEN_W-1:0] acq_gen;
  wire                                   rel_valid;
  wire [                            2:0] rel_slot;
  wire                                   rel_image;
  wire                                   seq_prd_req_valid;
  wire                                   seq_prd_req_ready;
  wire [                            2:0] seq_prd_req_slot;
  wire                                   seq_prd_req_image;
  wire [             `GB_PRD_KIND_W-1:0] seq_prd_req_kind;
  wire [                `GB_BASIS_W-1:0] seq_prd_req_index_a;
  wire [                `GB_BASIS_W-1:0] seq_prd_req_index_b;
  wire                                   seq_prd_rsp_valid;
  wire [             `GB_PRD_DATA_W-1:0] seq_prd_rsp_data;
  wire                                   bconv_prd_req_valid;
  wire                                   bconv_prd_req_ready;
  wire [                            2:0] bconv_prd_req_slot;
  wire                                   bconv_prd_req_image;
  wire [             `GB_PRD_KIND_W-1:0] bconv_prd_req_kind;
  wire [                `GB_BASIS_W-1:0] bconv_prd_req_index_a;
  wire [                `GB_BASIS_W-1:0] bconv_prd_req_index_b;
  wire                                   bconv_prd_rsp_valid;
  wire [             `GB_PRD_DATA_W-1:0] bconv_prd_rsp_data;

  // DMA side clients
  wire                                   desc_req_valid;
  wire                                   desc_req_ready;
  wire [             `GB_AXI_ADDR_W-1:0] desc_req_addr;
  wire                                   desc_rsp_valid;
  wire [             `GB_AXI_DATA_W-1:0] desc_rsp_data;
  wire [                            1:0] desc_rsp_resp;
  wire                                   stat_req_valid;
  wire                                   stat_req_ready;
  wire [             `GB_AXI_ADDR_W-1:0] stat_req_addr;
  wire [             `GB_AXI_DATA_W-1:0] stat_req_data;
  wire                                   stat_done_valid;
  wire [                            1:0] stat_done_resp;
  wire                                   img_req_valid;
  wire                                   img_req_ready;
  wire [             `GB_AXI_ADDR_W-1:0] img_req_addr;
  wire                                   img_cancel;
  wire                                   img_busy;
  wire                                   img_beat_valid;
  wire [             `GB_AXI_DATA_W-1:0] img_beat_data;
  wire                                   img_beat_last;
  wire [                            1:0] img_beat_resp;

  // Mark the write requesters
  assign spad_req_write = (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_NTT_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_BCONV_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_KMAC_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_MDOWN_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_DMA_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_KEXP_WR) |
                          (`GB_SPAD_NUM_REQ'd1 << `GB_SREQ_AUTO_WR);

  // Zero the write data of read requesters
  assign spad_req_wdata[`GB_SREQ_NTT_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
  assign spad_req_wdata[`GB_SREQ_BCONV_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
  assign spad_req_wdata[`GB_SREQ_KMAC_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
  assign spad_req_wdata[`GB_SREQ_MDOWN_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
  assign spad_req_wdata[`GB_SREQ_DMA_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
  assign spad_req_wdata[`GB_SREQ_AUTO_RD*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;

  // Automorphism unit of the KSR build
  generate
    if (KSR != 0) begin : g_auto
      gb_auto u_auto (
          .clk              (clk),
          .rst_n            (rst_n),
          .cmd_valid        (auto_cmd_valid),
          .cmd_ready        (auto_cmd_ready),
          .cmd_data         (auto_cmd_data),
          .done_valid       (auto_done_valid),
          .done_tag         (auto_done_tag),
          .spad_rd_req_valid(spad_req_valid[`GB_SREQ_AUTO_RD]),
          .spad_rd_req_ready(spad_req_ready[`GB_SREQ_AUTO_RD]),
          .spad_rd_req_slot (spad_req_slot[`GB_SREQ_AUTO_RD*`GB_SLOT_W+:`GB_SLOT_W]),
          .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_AUTO_RD]),
          .spad_rd_rsp_data (spad_rsp_data[`GB_SREQ_AUTO_RD*`GB_LINE_W+:`GB_LINE_W]),
          .spad_wr_req_valid(spad_req_valid[`GB_SREQ_AUTO_WR]),
          .spad_wr_req_ready(spad_req_ready[`GB_SREQ_AUTO_WR]),
          .spad_wr_req_slot (spad_req_slot[`GB_SREQ_AUTO_WR*`GB_SLOT_W+:`GB_SLOT_W]),
          .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_AUTO_WR*`GB_LINE_W+:`GB_LINE_W])
      );
    end else begin : g_no_auto
      assign auto_cmd_ready = 1'b0;
      assign auto_done_valid = 1'b0;
      assign auto_done_tag = {`GB_TAG_W{1'b0}};
      assign spad_req_valid[`GB_SREQ_AUTO_RD] = 1'b0;
      assign spad_req_slot[`GB_SREQ_AUTO_RD*`GB_SLOT_W+:`GB_SLOT_W] = {`GB_SLOT_W{1'b0}};
      assign spad_req_valid[`GB_SREQ_AUTO_WR] = 1'b0;
      assign spad_req_slot[`GB_SREQ_AUTO_WR*`GB_SLOT_W+:`GB_SLOT_W] = {`GB_SLOT_W{1'b0}};
      assign spad_req_wdata[`GB_SREQ_AUTO_WR*`GB_LINE_W+:`GB_LINE_W] = LINE_ZERO;
    end
  endgenerate

  gb_cmd #(
      .KSR      (KSR),
      .SPAD_ROWS(SPAD_ROWS)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr(desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data(desc_rsp_data),
      .desc_rsp_resp(desc_rsp_resp),
      .stat_req_valid(stat_req_valid),
      .stat_req_ready(stat_req_ready),
      .stat_req_addr(stat_req_addr),
      .stat_req_data(stat_req_data),
      .stat_done_valid(stat_done_valid),
      .stat_done_resp(stat_done_resp),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_queue(job_queue),
      .job_index(job_index),
      .ctx_free(ctx_free),
      .queue_busy(queue_busy),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_queue(cpl_queue),
      .cpl_irq(cpl_irq),
      .cpl_record(cpl_record),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_queue(load_queue),
      .load_slot(load_slot),
      .load_addr(load_addr),
      .load_done_valid(load_done_valid),
      .load_done_queue(load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(load_done_detail),
      .load_done_slot(load_done_slot),
      .load_done_gen(load_done_gen),
      .slot_state(slot_state),
      .ntt_busy(ntt_busy),
      .dp_idle(dp_idle),
      .cycle(cycle)
  );

  gb_param u_param (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_queue(load_queue),
      .load_slot(load_slot),
      .load_addr(load_addr),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .load_done_valid(load_done_valid),
      .load_done_queue(load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(load_done_detail),
      .load_done_slot(load_done_slot),
      .load_done_gen(load_done_gen),
      .img_req_valid(img_req_valid),
      .img_req_ready(img_req_ready),
      .img_req_addr(img_req_addr),
      .img_cancel(img_cancel),
      .img_busy(img_busy),
      .img_beat_valid(img_beat_valid),
      .img_beat_data(img_beat_data),
      .img_beat_last(img_beat_last),
      .img_beat_resp(img_beat_resp),
      .acq_valid(acq_valid),
      .acq_slot(acq_slot),
      .acq_ok(acq_ok),
      .acq_image(acq_image),
      .acq_gen(acq_gen),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .rel_image(rel_image),
      .seq_prd_req_valid(seq_prd_req_valid),
      .seq_prd_req_ready(seq_prd_req_ready),
      .seq_prd_req_slot(seq_prd_req_slot),
      .seq_prd_req_image(seq_prd_req_image),
      .seq_prd_req_kind(seq_prd_req_kind),
      .seq_prd_req_index_a(seq_prd_req_index_a),
      .seq_prd_req_index_b(seq_prd_req_index_b),
      .seq_prd_rsp_valid(seq_prd_rsp_valid),
      .seq_prd_rsp_data(seq_prd_rsp_data),
      .bconv_prd_req_valid(bconv_prd_req_valid),
      .bconv_prd_req_ready(bconv_prd_req_ready),
      .bconv_prd_req_slot(bconv_prd_req_slot),
      .bconv_prd_req_image(bconv_prd_req_image),
      .bconv_prd_req_kind(bconv_prd_req_kind),
      .bconv_prd_req_index_a(bconv_prd_req_index_a),
      .bconv_prd_req_index_b(bconv_prd_req_index_b),
      .bconv_prd_rsp_valid(bconv_prd_rsp_valid),
      .bconv_prd_rsp_data(bconv_prd_rsp_data),
      .slot_state(slot_state)
  );

  gb_seq #(
      .KSR           (KSR),
      .SPAD_ROWS     (SPAD_ROWS),
      .ONE_LIMB_RINGS(ONE_LIMB_RINGS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_queue(job_queue),
      .job_index(job_index),
      .ctx_free(ctx_free),
      .queue_busy(queue_busy),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_queue(cpl_queue),
      .cpl_irq(cpl_irq),
      .cpl_record(cpl_record),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .cycle(cycle),
      .dp_idle(dp_idle),
      .acq_valid(acq_valid),
      .acq_slot(acq_slot),
      .acq_ok(acq_ok),
      .acq_image(acq_image),
      .acq_gen(acq_gen),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .rel_image(rel_image),
      .prd_req_valid(seq_prd_req_valid),
      .prd_req_ready(seq_prd_req_ready),
      .prd_req_slot(seq_prd_req_slot),
      .prd_req_image(seq_prd_req_image),
      .prd_req_kind(seq_prd_req_kind),
      .prd_req_index_a(seq_prd_req_index_a),
      .prd_req_index_b(seq_prd_req_index_b),
      .prd_rsp_valid(seq_prd_rsp_valid),
      .prd_rsp_data(seq_prd_rsp_data),
      .ntt_cmd_valid(ntt_cmd_valid),
      .ntt_cmd_ready(ntt_cmd_ready),
      .ntt_cmd_data(ntt_cmd_data),
      .ntt_done_valid(ntt_done_valid),
      .ntt_done_tag(ntt_done_tag),
      .bconv_cmd_valid(bconv_cmd_valid),
      .bconv_cmd_ready(bconv_cmd_ready),
      .bconv_cmd_data(bconv_cmd_data),
      .bconv_done_valid(bconv_done_valid),
      .bconv_done_tag(bconv_done_tag),
      .kmac_cmd_valid(kmac_cmd_valid),
      .kmac_cmd_ready(kmac_cmd_ready),
      .kmac_cmd_data(kmac_cmd_data),
      .kmac_done_valid(kmac_done_valid),
      .kmac_done_tag(kmac_done_tag),
      .mdown_cmd_valid(mdown_cmd_valid),
      .mdown_cmd_ready(mdown_cmd_ready),
      .mdown_cmd_data(mdown_cmd_data),
      .mdown_done_valid(mdown_done_valid),
      .mdown_done_tag(mdown_done_tag),
      .kexp_cmd_valid(kexp_cmd_valid),
      .kexp_cmd_ready(kexp_cmd_ready),
      .kexp_cmd_data(kexp_cmd_data),
      .kexp_done_valid(kexp_done_valid),
      .kexp_done_tag(kexp_done_tag),
      .dma_cmd_valid(dma_cmd_valid),
      .dma_cmd_ready(dma_cmd_ready),
      .dma_cmd_data(dma_cmd_data),
      .dma_done_valid(dma_done_valid),
      .dma_done_tag(dma_done_tag),
      .dma_done_resp(dma_done_resp),
      .auto_cmd_valid(auto_cmd_valid),
      .auto_cmd_ready(auto_cmd_ready),
      .auto_cmd_data(auto_cmd_data),
      .auto_done_valid(auto_done_valid),
      .auto_done_tag(auto_done_tag)
  );

  gb_ntt u_ntt (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ntt_cmd_valid),
      .cmd_ready(ntt_cmd_ready),
      .cmd_data(ntt_cmd_data),
      .done_valid(ntt_done_valid),
      .done_tag(ntt_done_tag),
      .spad_rd_req_valid(spad_req_valid[`GB_SREQ_NTT_RD]),
      .spad_rd_req_ready(spad_req_ready[`GB_SREQ_NTT_RD]),
      .spad_rd_req_slot(spad_req_slot[`GB_SREQ_NTT_RD*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_NTT_RD]),
      .spad_rd_rsp_data(spad_rsp_data[`GB_SREQ_NTT_RD*`GB_LINE_W+:`GB_LINE_W]),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_NTT_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_NTT_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_NTT_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_NTT_WR*`GB_LINE_W+:`GB_LINE_W]),
      .busy(ntt_busy)
  );

  gb_bconv u_bconv (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(bconv_cmd_valid),
      .cmd_ready(bconv_cmd_ready),
      .cmd_data(bconv_cmd_data),
      .done_valid(bconv_done_valid),
      .done_tag(bconv_done_tag),
      .spad_rd_req_valid(spad_req_valid[`GB_SREQ_BCONV_RD]),
      .spad_rd_req_ready(spad_req_ready[`GB_SREQ_BCONV_RD]),
      .spad_rd_req_slot(spad_req_slot[`GB_SREQ_BCONV_RD*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_BCONV_RD]),
      .spad_rd_rsp_data(spad_rsp_data[`GB_SREQ_BCONV_RD*`GB_LINE_W+:`GB_LINE_W]),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_BCONV_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_BCONV_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_BCONV_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_BCONV_WR*`GB_LINE_W+:`GB_LINE_W]),
      .prd_req_valid(bconv_prd_req_valid),
      .prd_req_ready(bconv_prd_req_ready),
      .prd_req_slot(bconv_prd_req_slot),
      .prd_req_image(bconv_prd_req_image),
      .prd_req_kind(bconv_prd_req_kind),
      .prd_req_index_a(bconv_prd_req_index_a),
      .prd_req_index_b(bconv_prd_req_index_b),
      .prd_rsp_valid(bconv_prd_rsp_valid),
      .prd_rsp_data(bconv_prd_rsp_data)
  );

  gb_kmac u_kmac (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(kmac_cmd_valid),
      .cmd_ready(kmac_cmd_ready),
      .cmd_data(kmac_cmd_data),
      .done_valid(kmac_done_valid),
      .done_tag(kmac_done_tag),
      .spad_rd_req_valid(spad_req_valid[`GB_SREQ_KMAC_RD]),
      .spad_rd_req_ready(spad_req_ready[`GB_SREQ_KMAC_RD]),
      .spad_rd_req_slot(spad_req_slot[`GB_SREQ_KMAC_RD*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_KMAC_RD]),
      .spad_rd_rsp_data(spad_rsp_data[`GB_SREQ_KMAC_RD*`GB_LINE_W+:`GB_LINE_W]),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_KMAC_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_KMAC_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_KMAC_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_KMAC_WR*`GB_LINE_W+:`GB_LINE_W])
  );

  gb_mdown u_mdown (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(mdown_cmd_valid),
      .cmd_ready(mdown_cmd_ready),
      .cmd_data(mdown_cmd_data),
      .done_valid(mdown_done_valid),
      .done_tag(mdown_done_tag),
      .spad_rd_req_valid(spad_req_valid[`GB_SREQ_MDOWN_RD]),
      .spad_rd_req_ready(spad_req_ready[`GB_SREQ_MDOWN_RD]),
      .spad_rd_req_slot(spad_req_slot[`GB_SREQ_MDOWN_RD*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_MDOWN_RD]),
      .spad_rd_rsp_data(spad_rsp_data[`GB_SREQ_MDOWN_RD*`GB_LINE_W+:`GB_LINE_W]),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_MDOWN_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_MDOWN_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_MDOWN_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_MDOWN_WR*`GB_LINE_W+:`GB_LINE_W])
  );

  gb_kexp u_kexp (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(kexp_cmd_valid),
      .cmd_ready(kexp_cmd_ready),
      .cmd_data(kexp_cmd_data),
      .done_valid(kexp_done_valid),
      .done_tag(kexp_done_tag),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_KEXP_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_KEXP_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_KEXP_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_KEXP_WR*`GB_LINE_W+:`GB_LINE_W])
  );

  gb_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(dma_cmd_valid),
      .cmd_ready(dma_cmd_ready),
      .cmd_data(dma_cmd_data),
      .done_valid(dma_done_valid),
      .done_tag(dma_done_tag),
      .done_resp(dma_done_resp),
      .spad_wr_req_valid(spad_req_valid[`GB_SREQ_DMA_WR]),
      .spad_wr_req_ready(spad_req_ready[`GB_SREQ_DMA_WR]),
      .spad_wr_req_slot(spad_req_slot[`GB_SREQ_DMA_WR*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_wr_req_wdata(spad_req_wdata[`GB_SREQ_DMA_WR*`GB_LINE_W+:`GB_LINE_W]),
      .spad_rd_req_valid(spad_req_valid[`GB_SREQ_DMA_RD]),
      .spad_rd_req_ready(spad_req_ready[`GB_SREQ_DMA_RD]),
      .spad_rd_req_slot(spad_req_slot[`GB_SREQ_DMA_RD*`GB_SLOT_W+:`GB_SLOT_W]),
      .spad_rd_rsp_valid(spad_rsp_valid[`GB_SREQ_DMA_RD]),
      .spad_rd_rsp_data(spad_rsp_data[`GB_SREQ_DMA_RD*`GB_LINE_W+:`GB_LINE_W]),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr(desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data(desc_rsp_data),
      .desc_rsp_resp(desc_rsp_resp),
      .stat_req_valid(stat_req_valid),
      .stat_req_ready(stat_req_ready),
      .stat_req_addr(stat_req_addr),
      .stat_req_data(stat_req_data),
      .stat_done_valid(stat_done_valid),
      .stat_done_resp(stat_done_resp),
      .img_req_valid(img_req_valid),
      .img_req_ready(img_req_ready),
      .img_req_addr(img_req_addr),
      .img_cancel(img_cancel),
      .img_busy(img_busy),
      .img_beat_valid(img_beat_valid),
      .img_beat_data(img_beat_data),
      .img_beat_last(img_beat_last),
      .img_beat_resp(img_beat_resp),
      .m_ct_awvalid(m_ct_awvalid),
      .m_ct_awready(m_ct_awready),
      .m_ct_awid(m_ct_awid),
      .m_ct_awaddr(m_ct_awaddr),
      .m_ct_awlen(m_ct_awlen),
      .m_ct_awsize(m_ct_awsize),
      .m_ct_awburst(m_ct_awburst),
      .m_ct_awcache(m_ct_awcache),
      .m_ct_awprot(m_ct_awprot),
      .m_ct_wvalid(m_ct_wvalid),
      .m_ct_wready(m_ct_wready),
      .m_ct_wdata(m_ct_wdata),
      .m_ct_wstrb(m_ct_wstrb),
      .m_ct_wlast(m_ct_wlast),
      .m_ct_bvalid(m_ct_bvalid),
      .m_ct_bready(m_ct_bready),
      .m_ct_bid(m_ct_bid),
      .m_ct_bresp(m_ct_bresp),
      .m_ct_arvalid(m_ct_arvalid),
      .m_ct_arready(m_ct_arready),
      .m_ct_arid(m_ct_arid),
      .m_ct_araddr(m_ct_araddr),
      .m_ct_arlen(m_ct_arlen),
      .m_ct_arsize(m_ct_arsize),
      .m_ct_arburst(m_ct_arburst),
      .m_ct_arcache(m_ct_arcache),
      .m_ct_arprot(m_ct_arprot),
      .m_ct_rvalid(m_ct_rvalid),
      .m_ct_rready(m_ct_rready),
      .m_ct_rid(m_ct_rid),
      .m_ct_rdata(m_ct_rdata),
      .m_ct_rresp(m_ct_rresp),
      .m_ct_rlast(m_ct_rlast),
      .m_key0_arvalid(m_key0_arvalid),
      .m_key0_arready(m_key0_arready),
      .m_key0_arid(m_key0_arid),
      .m_key0_araddr(m_key0_araddr),
      .m_key0_arlen(m_key0_arlen),
      .m_key0_arsize(m_key0_arsize),
      .m_key0_arburst(m_key0_arburst),
      .m_key0_arcache(m_key0_arcache),
      .m_key0_arprot(m_key0_arprot),
      .m_key0_rvalid(m_key0_rvalid),
      .m_key0_rready(m_key0_rready),
      .m_key0_rid(m_key0_rid),
      .m_key0_rdata(m_key0_rdata),
      .m_key0_rresp(m_key0_rresp),
      .m_key0_rlast(m_key0_rlast),
      .m_key1_arvalid(m_key1_arvalid),
      .m_key1_arready(m_key1_arready),
      .m_key1_arid(m_key1_arid),
      .m_key1_araddr(m_key1_araddr),
      .m_key1_arlen(m_key1_arlen),
      .m_key1_arsize(m_key1_arsize),
      .m_key1_arburst(m_key1_arburst),
      .m_key1_arcache(m_key1_arcache),
      .m_key1_arprot(m_key1_arprot),
      .m_key1_rvalid(m_key1_rvalid),
      .m_key1_rready(m_key1_rready),
      .m_key1_rid(m_key1_rid),
      .m_key1_rdata(m_key1_rdata),
      .m_key1_rresp(m_key1_rresp),
      .m_key1_rlast(m_key1_rlast)
  );

  gb_spad #(
      .ROWS(SPAD_ROWS)
  ) u_spad (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(spad_req_valid),
      .req_ready(spad_req_ready),
      .req_write(spad_req_write),
      .req_slot(spad_req_slot),
      .req_wdata(spad_req_wdata),
      .rsp_valid(spad_rsp_valid),
      .rsp_data(spad_rsp_data)
  );

endmodule
