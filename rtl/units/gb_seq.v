// Job sequencer
`include "gb_defs.vh"

module gb_seq #(
    parameter integer KSR = 0,
    parameter integer SPAD_ROWS = `GB_SPAD_ROWS_FULL,
    parameter integer ONE_LIMB_RINGS = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_valid,
    output wire                      job_ready,
    input  wire [    `GB_DESC_W-1:0] job_desc,
    input  wire [               1:0] job_queue,
    input  wire [              31:0] job_index,
    output wire                      ctx_free,
    output wire [`GB_NUM_QUEUES-1:0] queue_busy,
    output wire                      cpl_valid,
    input  wire                      cpl_ready,
    output wire [               1:0] cpl_queue,
    output wire                      cpl_irq,
    output wire [    `GB_DESC_W-1:0] cpl_record,
    input  wire                      abort_valid,
    input  wire [               1:0] abort_queue,
    input  wire [              63:0] cycle,
    output wire                      dp_idle,
    output wire                      acq_valid,
    output wire [               2:0] acq_slot,
    input  wire                      acq_ok,
    input  wire                      acq_image,
    input  wire [     `GB_GEN_W-1:0] acq_gen,
    output wire                      rel_valid,
    output wire [               2:0] rel_slot,
    output wire                      rel_image,
    output wire                      prd_req_valid,
    input  wire                      prd_req_ready,
    output wire [               2:0] prd_req_slot,
    output wire                      prd_req_image,
    output wire [`GB_PRD_KIND_W-1:0] prd_req_kind,
    output wire [   `GB_BASIS_W-1:0] prd_req_index_a,
    output wire [   `GB_BASIS_W-1:0] prd_req_index_b,
    input  wire                      prd_rsp_valid,
    input  wire [`GB_PRD_DATA_W-1:0] prd_rsp_data,
    output wire                      ntt_cmd_valid,
    input  wire                      ntt_cmd_ready,
    output wire [    `GB_NTTC_W-1:0] ntt_cmd_data,
    input  wire                      ntt_done_valid,
    input  wire [     `GB_TAG_W-1:0] ntt_done_tag,
    output wire                      bconv_cmd_valid,
    input  wire                      bconv_cmd_ready,
    output wire [     `GB_BCC_W-1:0] bconv_cmd_data,
    input  wire                      bconv_done_valid,
    input  wire [     `GB_TAG_W-1:0] bconv_done_tag,
    output wire                      kmac_cmd_valid,
    input  wire                      kmac_cmd_ready,
    output wire [     `GB_KMC_W-1:0] kmac_cmd_data,
    input  wire                      kmac_done_valid,
    input  wire [     `GB_TAG_W-1:0] kmac_done_tag,
    output wire                      mdown_cmd_valid,
    input  wire                      mdown_cmd_ready,
    output wire [     `GB_MDC_W-1:0] mdown_cmd_data,
    input  wire                      mdown_done_valid,
    input  wire [     `GB_TAG_W-1:0] mdown_done_tag,
    output wire                      kexp_cmd_valid,
    input  wire                      kexp_cmd_ready,
    output wire [     `GB_KXC_W-1:0] kexp_cmd_data,
    input  wire                      kexp_done_valid,
    input  wire [     `GB_TAG_W-1:0] kexp_done_tag,
    output wire                      dma_cmd_valid,
    input  wire                      dma_cmd_ready,
    output wire [     `GB_DMC_W-1:0] dma_cmd_data,
    input  wire                      dma_done_valid,
    input  wire [     `GB_TAG_W-1:0] dma_done_tag,
    input  wire [               1:0] dma_done_resp,
    output wire                      auto_cmd_valid,
    input  wire                      auto_cmd_ready,
    output wire [     `GB_AUC_W-1:0] auto_cmd_data,
    input  wire                      auto_done_valid,
    input  wire [     `GB_TAG_W-1:0] auto_done_tag
);

  localparam integer SPAD_LINES = 12 * SPAD_ROWS;
  localparam integer TAG_CTX = `GB_TAG_W - 1;
  localparam [9:0] YOUNG_NTT_LIMIT = 10'd2;

  reg                         older_reg;
  reg  [                 1:0] region_valid_reg;
  reg  [                 7:0] region_start_reg    [0:1];
  reg  [                 7:0] region_grains_reg   [0:1];
  reg  [                 1:0] bank_held_reg;
  reg  [                 1:0] bank_of_reg;
  reg                         bank_last_reg;
  reg  [                 9:0] ntt_flight_reg;
  reg                         ntt_held_reg;
  reg                         ntt_held_sel_reg;
  reg  [                 1:0] prd_owner_valid_reg;
  reg  [                 1:0] prd_owner_reg;

  wire [                 1:0] busy;
  wire [                 3:0] queue;
  wire [                 1:0] accept;
  wire [                 1:0] order_block;
  wire [                 1:0] alloc_wait;
  wire [                 1:0] alloc_req;
  wire [                15:0] alloc_grains;
  wire [                 1:0] alloc_grant;
  wire [                37:0] free_lines;
  wire [                37:0] alloc_lines;
  wire [    2*`GB_SLOT_W-1:0] alloc_base;
  wire [                 1:0] region_free;
  wire [                 1:0] rel_req;
  wire [                 5:0] rel_slots;
  wire [                 1:0] rel_images;
  wire [                 1:0] cpl_req;
  wire [                 1:0] cpl_grant;
  wire [    2*`GB_DESC_W-1:0] cpl_records;
  wire [                 1:0] cpl_irqs;
  wire [                 1:0] prd_valid;
  wire [                 1:0] prd_grant;
  wire [                 5:0] prd_slots;
  wire [                 1:0] prd_images;
  wire [2*`GB_PRD_KIND_W-1:0] prd_kinds;
  wire [   2*`GB_BASIS_W-1:0] prd_index_a;
  wire [   2*`GB_BASIS_W-1:0] prd_index_b;

  wire [                 1:0] ntt_valid;
  wire [                 1:0] ntt_offer;
  wire [    2*`GB_NTTC_W-1:0] ntt_data;
  wire [                 1:0] ntt_fire;
  wire [                 1:0] bconv_valid;
  wire [     2*`GB_BCC_W-1:0] bconv_data;
  wire [                 1:0] bconv_fire;
  wire [                 1:0] kmac_valid;
  wire [     2*`GB_KMC_W-1:0] kmac_data;
  wire [                 1:0] kmac_fire;
  wire [                 1:0] mdown_valid;
  wire [     2*`GB_MDC_W-1:0] mdown_data;
  wire [                 1:0] mdown_fire;
  wire [                 1:0] kexp_valid;
  wire [     2*`GB_KXC_W-1:0] kexp_data;
  wire [                 1:0] kexp_fire;
  wire [                 1:0] dma_valid;
  wire [     2*`GB_DMC_W-1:0] dma_data;
  wire [                 1:0] dma_fire;
  wire [                 1:0] auto_valid;
  wire [     2*`GB_AUC_W-1:0] auto_data;
  wire [                 1:0] auto_fire;

  wire                        ntt_sel;
  wire                        bconv_sel;
  wire                        kmac_sel;
  wire                        mdown_sel;
  wire                        kexp_sel;
  wire                        dma_sel;
  wire                        auto_sel;
  wire                        prd_sel;
  wire                        cpl_sel;

  // Launch into the first free context
  assign ctx_free = !busy[0] || !busy[1];
  assign job_ready = rst_n && ctx_free;
  assign accept[0] = job_valid && job_ready && !busy[0];
  assign accept[1] = job_valid && job_ready && busy[0];
  assign acq_valid = job_valid && job_ready && ((job_desc[`GB_DESC_OPCODE] == `GB_OP_KS) ||
                                                ((KSR != 0) &&
                                                 (job_desc[`GB_DESC_OPCODE] == `GB_OP_ROT)));
  assign acq_slot = job_desc[`GB_DESC_SLOT];

  // Track which context holds the older job
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= 1'b0;
    end else if (accept[0]) begin
      older_reg <= busy[1];
    end else if (accept[1]) begin
      older_reg <= !busy[0];
    end else if (!busy[0]) begin
      older_reg <= 1'b1;
    end else if (!busy[1]) begin
      older_reg <= 1'b0;
    end
  end

  genvar q;
  generate
    for (q = 0; q < `GB_NUM_QUEUES; q = q + 1) begin : g_queue
      assign queue_busy[q] = (busy[0] && (queue[1:0] == q)) || (busy[1] && (queue[3:2] == q));
    end
  endgenerate

  assign order_block[0] = busy[1] && (queue[3:2] == queue[1:0]) && older_reg;
  assign order_block[1] = busy[0] && (queue[1:0] == queue[3:2]) && !older_reg;

  // Allocate regions without wrapping, older job first
  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_region
      // The last grain may be partial, so space is compared in lines
      wire [7:0] other_end = region_start_reg[1-c] + region_grains_reg[1-c];
      wire [18:0] other_end_lines = {3'd0, other_end, 8'd0};
      wire [18:0] above_used = (other_end_lines >= SPAD_LINES[18:0]) ? 19'd0 :
                               (SPAD_LINES[18:0] - other_end_lines);
      wire [18:0] above = region_valid_reg[1-c] ? above_used : SPAD_LINES[18:0];
      wire [18:0] below = region_valid_reg[1-c] ? {3'd0, region_start_reg[1-c], 8'd0} : 19'd0;
      wire fits_above = (alloc_lines[c*19+:19] <= above);
      assign free_lines[c*19+:19] = (above >= below) ? above : below;
      assign alloc_base[c*`GB_SLOT_W+:`GB_SLOT_W] = {
        (fits_above && region_valid_reg[1-c]) ? other_end : 8'd0, 8'd0
      };
      assign alloc_grant[c] = alloc_req[c] && !(alloc_wait[1-c] && (older_reg == (1 - c)));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      region_valid_reg <= 2'b00;
    end else begin
      if (alloc_grant[0]) begin
        region_valid_reg[0]  <= 1'b1;
        region_start_reg[0]  <= alloc_base[15:8];
        region_grains_reg[0] <= alloc_grains[7:0];
      end else if (region_free[0]) begin
        region_valid_reg[0] <= 1'b0;
      end
      if (alloc_grant[1]) begin
        region_valid_reg[1]  <= 1'b1;
        region_start_reg[1]  <= alloc_base[`GB_SLOT_W+8+:8];
        region_grains_reg[1] <= alloc_grains[15:8];
      end else if (region_free[1]) begin
        region_valid_reg[1] <= 1'b0;
      end
    end
  end

  // Return references one at a time
  assign rel_valid = rel_req[0] || rel_req[1];
  assign rel_slot  = rel_req[0] ? rel_slots[2:0] : rel_slots[5:3];
  assign rel_image = rel_req[0] ? rel_images[0] : rel_images[1];

  // Share the constant read port
  gb_seq_pick u_prd_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(prd_valid[0]),
      .valid1(prd_valid[1]),
      .ready (prd_req_ready),
      .valid (prd_req_valid),
      .select(prd_sel),
      .fire0 (prd_grant[0]),
      .fire1 (prd_grant[1])
  );

  assign prd_req_slot = prd_sel ? prd_slots[5:3] : prd_slots[2:0];
  assign prd_req_image = prd_sel ? prd_images[1] : prd_images[0];
  assign prd_req_kind = prd_sel ? prd_kinds[2*`GB_PRD_KIND_W-1:`GB_PRD_KIND_W] :
                                  prd_kinds[`GB_PRD_KIND_W-1:0];
  assign prd_req_index_a = prd_sel ? prd_index_a[2*`GB_BASIS_W-1:`GB_BASIS_W] :
                                     prd_index_a[`GB_BASIS_W-1:0];
  assign prd_req_index_b = prd_sel ? prd_index_b[2*`GB_BASIS_W-1:`GB_BASIS_W] :
                                     prd_index_b[`GB_BASIS_W-1:0];

  // Route each response to the requester accepted two cycles earlier
  always @(posedge clk) begin
    if (!rst_n) begin
      prd_owner_valid_reg <= 2'b00;
      prd_owner_reg       <= 2'b00;
    end else begin
      prd_owner_valid_reg <= {prd_owner_valid_reg[0], prd_req_valid && prd_req_ready};
      prd_owner_reg       <= {prd_owner_reg[0], prd_sel};
    end
  end

  // Post records, older job first
  gb_seq_pick u_cpl_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(cpl_req[0]),
      .valid1(cpl_req[1]),
      .ready (cpl_ready),
      .valid (cpl_valid),
      .select(cpl_sel),
      .fire0 (cpl_grant[0]),
      .fire1 (cpl_grant[1])
  );

  assign cpl_record = cpl_sel ? cpl_records[2*`GB_DESC_W-1:`GB_DESC_W] :
                                cpl_records[`GB_DESC_W-1:0];
  assign cpl_queue = cpl_sel ? queue[3:2] : queue[1:0];
  assign cpl_irq = cpl_sel ? cpl_irqs[1] : cpl_irqs[0];

  // Offer the younger job's transform only while fewer than two are in flight
  // gb_ntt runs its commands in order, so every younger transform queued ahead
  // of the older job's next one delays that job by a whole transform. Without
  // this limit the two jobs advance in step and their write-back tails meet.
  wire ntt_young_ok = (ntt_flight_reg < YOUNG_NTT_LIMIT);
  assign ntt_offer[0] = ntt_valid[0] && (!older_reg || ntt_young_ok ||
                                         (ntt_held_reg && !ntt_held_sel_reg));
  assign ntt_offer[1] = ntt_valid[1] && (older_reg || ntt_young_ok ||
                                         (ntt_held_reg && ntt_held_sel_reg));

  // Track the offer that gb_ntt has not taken, so it is never withdrawn
  always @(posedge clk) begin
    if (!rst_n) begin
      ntt_held_reg     <= 1'b0;
      ntt_held_sel_reg <= 1'b0;
    end else begin
      ntt_held_reg     <= ntt_cmd_valid && !ntt_cmd_ready;
      ntt_held_sel_reg <= ntt_sel;
    end
  end

  // Unit command ports
  gb_seq_pick u_ntt_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(ntt_offer[0]),
      .valid1(ntt_offer[1]),
      .ready (ntt_cmd_ready),
      .valid (ntt_cmd_valid),
      .select(ntt_sel),
      .fire0 (ntt_fire[0]),
      .fire1 (ntt_fire[1])
  );

  assign ntt_cmd_data = ntt_sel ? ntt_data[2*`GB_NTTC_W-1:`GB_NTTC_W] : ntt_data[`GB_NTTC_W-1:0];

  gb_seq_pick u_bconv_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(bconv_valid[0]),
      .valid1(bconv_valid[1]),
      .ready (bconv_cmd_ready),
      .valid (bconv_cmd_valid),
      .select(bconv_sel),
      .fire0 (bconv_fire[0]),
      .fire1 (bconv_fire[1])
  );

  // Give each context its own constant bank while a digit is open
  // The context's bank bit is replaced here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GB_BCC_W-1:0] bconv_pick = bconv_sel ? bconv_data[2*`GB_BCC_W-1:`GB_BCC_W] :
                                                bconv_data[`GB_BCC_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire bconv_setup = (bconv_pick[`GB_BCC_OP] == `GB_BCOP_SETUP);
  wire bconv_other_held = bconv_sel ? bank_held_reg[0] : bank_held_reg[1];
  wire bconv_other_bank = bconv_sel ? bank_of_reg[0] : bank_of_reg[1];
  wire bconv_new_bank = bconv_other_held ? !bconv_other_bank : !bank_last_reg;
  wire bconv_bank_now = bconv_setup ? bconv_new_bank :
                                      (bconv_sel ? bank_of_reg[1] : bank_of_reg[0]);

  // Keep the bank of a held offer. The other context can free its bank while
  // the offer waits, which would otherwise change the offered command.
  reg bconv_wait_reg;
  reg bconv_wait_bank_reg;
  wire bconv_bank = bconv_wait_reg ? bconv_wait_bank_reg : bconv_bank_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      bconv_wait_reg      <= 1'b0;
      bconv_wait_bank_reg <= 1'b0;
    end else begin
      bconv_wait_reg      <= bconv_cmd_valid && !bconv_cmd_ready;
      bconv_wait_bank_reg <= bconv_bank;
    end
  end

  // Only the kind field of the tag marks the end of a digit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GB_TAG_W-1:0] bconv_tag = bconv_pick[`GB_BCC_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] bconv_kind = bconv_tag[10:7];
  wire bconv_last = (bconv_kind == 4'd3) || (bconv_kind == 4'd5);

  assign bconv_cmd_data = {bconv_pick[`GB_BCC_W-1:15], bconv_bank, bconv_pick[13:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_held_reg <= 2'b00;
      bank_of_reg   <= 2'b00;
      bank_last_reg <= 1'b1;
    end else begin
      if (bconv_cmd_valid && bconv_cmd_ready) begin
        if (bconv_setup) begin
          bank_held_reg[bconv_sel] <= 1'b1;
          bank_of_reg[bconv_sel]   <= bconv_bank;
          bank_last_reg            <= bconv_bank;
        end else if (bconv_last) begin
          bank_held_reg[bconv_sel] <= 1'b0;
        end
      end
      if (!busy[0]) begin
        bank_held_reg[0] <= 1'b0;
      end
      if (!busy[1]) begin
        bank_held_reg[1] <= 1'b0;
      end
    end
  end

  gb_seq_pick u_kmac_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(kmac_valid[0]),
      .valid1(kmac_valid[1]),
      .ready (kmac_cmd_ready),
      .valid (kmac_cmd_valid),
      .select(kmac_sel),
      .fire0 (kmac_fire[0]),
      .fire1 (kmac_fire[1])
  );

  assign kmac_cmd_data = kmac_sel ? kmac_data[2*`GB_KMC_W-1:`GB_KMC_W] : kmac_data[`GB_KMC_W-1:0];

  gb_seq_pick u_mdown_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(mdown_valid[0]),
      .valid1(mdown_valid[1]),
      .ready (mdown_cmd_ready),
      .valid (mdown_cmd_valid),
      .select(mdown_sel),
      .fire0 (mdown_fire[0]),
      .fire1 (mdown_fire[1])
  );

  assign mdown_cmd_data = mdown_sel ? mdown_data[2*`GB_MDC_W-1:`GB_MDC_W] :
                                      mdown_data[`GB_MDC_W-1:0];

  gb_seq_pick u_kexp_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(kexp_valid[0]),
      .valid1(kexp_valid[1]),
      .ready (kexp_cmd_ready),
      .valid (kexp_cmd_valid),
      .select(kexp_sel),
      .fire0 (kexp_fire[0]),
      .fire1 (kexp_fire[1])
  );

  assign kexp_cmd_data = kexp_sel ? kexp_data[2*`GB_KXC_W-1:`GB_KXC_W] : kexp_data[`GB_KXC_W-1:0];

  gb_seq_pick u_dma_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(dma_valid[0]),
      .valid1(dma_valid[1]),
      .ready (dma_cmd_ready),
      .valid (dma_cmd_valid),
      .select(dma_sel),
      .fire0 (dma_fire[0]),
      .fire1 (dma_fire[1])
  );

  assign dma_cmd_data = dma_sel ? dma_data[2*`GB_DMC_W-1:`GB_DMC_W] : dma_data[`GB_DMC_W-1:0];

  gb_seq_pick u_auto_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .older (older_reg),
      .valid0(auto_valid[0]),
      .valid1(auto_valid[1]),
      .ready (auto_cmd_ready),
      .valid (auto_cmd_valid),
      .select(auto_sel),
      .fire0 (auto_fire[0]),
      .fire1 (auto_fire[1])
  );

  assign auto_cmd_data = auto_sel ? auto_data[2*`GB_AUC_W-1:`GB_AUC_W] : auto_data[`GB_AUC_W-1:0];

  // Count NTT commands in flight for the idle counter
  always @(posedge clk) begin
    if (!rst_n) begin
      ntt_flight_reg <= 10'd0;
    end else begin
      ntt_flight_reg <= ntt_flight_reg + {9'd0, ntt_cmd_valid && ntt_cmd_ready} -
                        {9'd0, ntt_done_valid};
    end
  end

  assign dp_idle = !ntt_cmd_valid && (ntt_flight_reg == 10'd0);

  // Job contexts
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      gb_seq_ctx #(
          .KSR           (KSR),
          .SPAD_ROWS     (SPAD_ROWS),
          .ONE_LIMB_RINGS(ONE_LIMB_RINGS),
          .CTX           (c)
      ) u_ctx (
          .clk             (clk),
          .rst_n           (rst_n),
          .accept          (accept[c]),
          .job_desc        (job_desc),
          .job_queue       (job_queue),
          .job_index       (job_index),
          .cycle           (cycle),
          .acq_ok          (acq_ok),
          .acq_image       (acq_image),
          .acq_gen         (acq_gen),
          .abort_valid     (abort_valid),
          .abort_queue     (abort_queue),
          .busy            (busy[c]),
          .queue_id        (queue[c*2+:2]),
          .order_block     (order_block[c]),
          .free_lines      (free_lines[c*19+:19]),
          .alloc_lines     (alloc_lines[c*19+:19]),
          .alloc_base      (alloc_base[c*`GB_SLOT_W+:`GB_SLOT_W]),
          .alloc_wait      (alloc_wait[c]),
          .alloc_req       (alloc_req[c]),
          .alloc_grains    (alloc_grains[c*8+:8]),
          .alloc_grant     (alloc_grant[c]),
          .region_free     (region_free[c]),
          .rel_req         (rel_req[c]),
          .rel_slot        (rel_slots[c*3+:3]),
          .rel_image       (rel_images[c]),
          .rel_grant       (rel_req[c] && ((c == 0) || !rel_req[0])),
          .cpl_req         (cpl_req[c]),
          .cpl_grant       (cpl_grant[c]),
          .cpl_record      (cpl_records[c*`GB_DESC_W+:`GB_DESC_W]),
          .cpl_irq         (cpl_irqs[c]),
          .prd_req_valid   (prd_valid[c]),
          .prd_req_ready   (prd_grant[c]),
          .prd_req_slot    (prd_slots[c*3+:3]),
          .prd_req_image   (prd_images[c]),
          .prd_req_kind    (prd_kinds[c*`GB_PRD_KIND_W+:`GB_PRD_KIND_W]),
          .prd_req_index_a (prd_index_a[c*`GB_BASIS_W+:`GB_BASIS_W]),
          .prd_req_index_b (prd_index_b[c*`GB_BASIS_W+:`GB_BASIS_W]),
          .prd_rsp_valid   (prd_rsp_valid && prd_owner_valid_reg[1] && (prd_owner_reg[1] == c)),
          .prd_rsp_data    (prd_rsp_data),
          .ntt_cmd_valid   (ntt_valid[c]),
          .ntt_cmd_data    (ntt_data[c*`GB_NTTC_W+:`GB_NTTC_W]),
          .ntt_issue       (ntt_fire[c]),
          .ntt_done_valid  (ntt_done_valid && (ntt_done_tag[TAG_CTX] == c)),
          .ntt_done_tag    (ntt_done_tag),
          .bconv_cmd_valid (bconv_valid[c]),
          .bconv_cmd_data  (bconv_data[c*`GB_BCC_W+:`GB_BCC_W]),
          .bconv_issue     (bconv_fire[c]),
          .bconv_done_valid(bconv_done_valid && (bconv_done_tag[TAG_CTX] == c)),
          .bconv_done_tag  (bconv_done_tag),
          .kmac_cmd_valid  (kmac_valid[c]),
          .kmac_cmd_data   (kmac_data[c*`GB_KMC_W+:`GB_KMC_W]),
          .kmac_issue      (kmac_fire[c]),
          .kmac_done_valid (kmac_done_valid && (kmac_done_tag[TAG_CTX] == c)),
          .kmac_done_tag   (kmac_done_tag),
          .mdown_cmd_valid (mdown_valid[c]),
          .mdown_cmd_data  (mdown_data[c*`GB_MDC_W+:`GB_MDC_W]),
          .mdown_issue     (mdown_fire[c]),
          .mdown_done_valid(mdown_done_valid && (mdown_done_tag[TAG_CTX] == c)),
          .mdown_done_tag  (mdown_done_tag),
          .kexp_cmd_valid  (kexp_valid[c]),
          .kexp_cmd_data   (kexp_data[c*`GB_KXC_W+:`GB_KXC_W]),
          .kexp_issue      (kexp_fire[c]),
          .kexp_done_valid (kexp_done_valid && (kexp_done_tag[TAG_CTX] == c)),
          .kexp_done_tag   (kexp_done_tag),
          .dma_cmd_valid   (dma_valid[c]),
          .dma_cmd_data    (dma_data[c*`GB_DMC_W+:`GB_DMC_W]),
          .dma_issue       (dma_fire[c]),
          .dma_done_valid  (dma_done_valid && (dma_done_tag[TAG_CTX] == c)),
          .dma_done_tag    (dma_done_tag),
          .dma_done_resp   (dma_done_resp),
          .auto_cmd_valid  (auto_valid[c]),
          .auto_cmd_data   (auto_data[c*`GB_AUC_W+:`GB_AUC_W]),
          .auto_issue      (auto_fire[c]),
          .auto_done_valid (auto_done_valid && (auto_done_tag[TAG_CTX] == c)),
          .auto_done_tag   (auto_done_tag)
      );
    end
  endgenerate

endmodule
