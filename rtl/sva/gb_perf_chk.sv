// Datapath wait checker
`include "gb_defs.vh"

module gb_perf_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  older,
    input logic                  ntt_empty,
    // Unit command and completion ports
    input logic                  ntt_cmd_valid,
    input logic                  ntt_cmd_ready,
    input logic [`GB_NTTC_W-1:0] ntt_cmd_data,
    input logic                  ntt_done_valid,
    input logic [ `GB_TAG_W-1:0] ntt_done_tag,
    input logic                  bconv_cmd_valid,
    input logic                  bconv_cmd_ready,
    input logic [ `GB_BCC_W-1:0] bconv_cmd_data,
    input logic                  bconv_done_valid,
    input logic [ `GB_TAG_W-1:0] bconv_done_tag,
    input logic                  kmac_cmd_valid,
    input logic                  kmac_cmd_ready,
    input logic [ `GB_KMC_W-1:0] kmac_cmd_data,
    input logic                  kmac_done_valid,
    input logic [ `GB_TAG_W-1:0] kmac_done_tag,
    input logic                  mdown_cmd_valid,
    input logic                  mdown_cmd_ready,
    input logic [ `GB_MDC_W-1:0] mdown_cmd_data,
    input logic                  mdown_done_valid,
    input logic [ `GB_TAG_W-1:0] mdown_done_tag,
    input logic                  kexp_cmd_valid,
    input logic                  kexp_cmd_ready,
    input logic [ `GB_KXC_W-1:0] kexp_cmd_data,
    input logic                  kexp_done_valid,
    input logic [ `GB_TAG_W-1:0] kexp_done_tag,
    input logic                  dma_cmd_valid,
    input logic                  dma_cmd_ready,
    input logic [ `GB_DMC_W-1:0] dma_cmd_data,
    input logic                  dma_done_valid,
    input logic [ `GB_TAG_W-1:0] dma_done_tag,
    // Per context, bit c for context c
    input logic [           1:0] running,
    input logic [           1:0] back_start,
    input logic [           1:0] front_start,
    input logic [           1:0] ntt_have,
    input logic [           1:0] ntt_offer,
    input logic [           1:0] ntt_end,
    input logic [           1:0] ntt_cond_in,
    input logic [           1:0] ntt_cond_tr,
    input logic [           1:0] ntt_cond_p,
    input logic [           1:0] ntt_in_ok,
    input logic [           1:0] ntt_digit_ok,
    input logic [           1:0] ntt_kmac_ok,
    input logic [          19:0] ntt_th,
    input logic [           1:0] bc_have,
    input logic [           1:0] bc_offer,
    input logic [           1:0] bc_cond_y,
    input logic [           1:0] bc_cond_t,
    input logic [           1:0] bc_y_ok,
    input logic [           1:0] bc_ring_ok,
    input logic [           1:0] km_have,
    input logic [           1:0] km_offer,
    input logic [           1:0] km_x_ok,
    input logic [           1:0] km_digit_ok,
    input logic [           1:0] km_b_ok,
    input logic [           1:0] km_a_ok,
    input logic [           1:0] md_have,
    input logic [           1:0] md_offer,
    input logic [           1:0] md_kmac_ok,
    input logic [           1:0] md_c_ok
);

  localparam int Tags = 1 << `GB_TAG_W;
  localparam int TagCtx = `GB_TAG_W - 1;

  // Wait causes of one context's next transform
  typedef enum logic [4:0] {
    WaitNoJob,
    WaitEnd,
    WaitBuild,
    WaitOffer,
    WaitInput,
    WaitDigit,
    WaitTarget,
    WaitYSources,
    WaitYSteps,
    WaitRing,
    WaitRingX,
    WaitRingDigit,
    WaitRingKeyB,
    WaitRingKeyA,
    WaitBconvPort,
    WaitBconvBuild,
    WaitKmac,
    WaitKmacX,
    WaitKmacDigit,
    WaitKeyB,
    WaitKeyA,
    WaitKmacPort,
    WaitAcc0,
    WaitPre,
    WaitPreC,
    WaitPreKmac,
    WaitPrePort,
    Waits
  } wait_e;

  // Unit command kinds for the latency table
  typedef enum logic [3:0] {
    KindIntt,
    KindNtt,
    KindMdIntt,
    KindSetup,
    KindYstep,
    KindTarget,
    KindKmac,
    KindPre,
    KindCombine,
    KindKexp,
    KindInput,
    KindKeyB,
    KindC,
    KindWrite,
    Kinds
  } kind_e;

  localparam int Buckets = 8;

  longint unsigned       cycle_count;
  longint unsigned       empty_count;
  longint unsigned       wait_count      [2][Waits];
  longint unsigned       pair_count      [Waits][Waits];
  int unsigned           target_issued   [2];
  int unsigned           kmac_issued     [2];
  int unsigned           pre_issued      [2];
  wait_e                 cause           [2];

  longint unsigned       issue_at        [6][Tags];
  kind_e                 issue_kind      [6][Tags];
  longint unsigned       unit_last_done  [6];
  longint unsigned       kind_count      [Kinds];
  longint unsigned       kind_sum        [Kinds];
  longint unsigned       kind_service    [Kinds];
  longint unsigned       kind_min        [Kinds];
  longint unsigned       kind_max        [Kinds];
  longint unsigned       kind_bucket     [Kinds][Buckets];

  // Classify what one context's next transform waits for
  function automatic wait_e classify(input int c);
    int unsigned need;
    need = int'(ntt_th[10*c+:10]);
    if (!running[c]) return WaitNoJob;
    if (ntt_end[c]) return WaitEnd;
    if (!ntt_have[c]) return WaitBuild;
    if (ntt_offer[c]) return WaitOffer;
    if (ntt_cond_in[c]) return ntt_in_ok[c] ? WaitDigit : WaitInput;
    if (ntt_cond_tr[c]) begin
      if (target_issued[c] >= need) return WaitTarget;
      if (!bc_have[c]) return WaitBconvBuild;
      if (bc_offer[c]) return WaitBconvPort;
      if (bc_cond_y[c]) return WaitYSources;
      if (bc_cond_t[c] && !bc_y_ok[c]) return WaitYSteps;
      if (bc_cond_t[c] && !bc_ring_ok[c]) begin
        if (!km_have[c] || km_offer[c]) return WaitRing;
        if (!km_x_ok[c]) return WaitRingX;
        if (!km_digit_ok[c]) return WaitRingDigit;
        if (!km_b_ok[c]) return WaitRingKeyB;
        if (!km_a_ok[c]) return WaitRingKeyA;
        return WaitRing;
      end
      return WaitBconvBuild;
    end
    if (ntt_cond_p[c]) begin
      if (ntt_kmac_ok[c]) return WaitAcc0;
      if (kmac_issued[c] >= need) return WaitKmac;
      if (!km_have[c]) return WaitKmacPort;
      if (km_offer[c]) return WaitKmacPort;
      if (!km_x_ok[c]) return WaitKmacX;
      if (!km_digit_ok[c]) return WaitKmacDigit;
      if (!km_b_ok[c]) return WaitKeyB;
      if (!km_a_ok[c]) return WaitKeyA;
      return WaitKmacPort;
    end
    if (pre_issued[c] >= need) return WaitPre;
    if (!md_have[c] || md_offer[c]) return WaitPrePort;
    if (!md_kmac_ok[c]) return WaitPreKmac;
    if (!md_c_ok[c]) return WaitPreC;
    return WaitPrePort;
  endfunction

  // Charge every cycle without a transform in gb_ntt
  always_comb begin
    cause[0] = classify(0);
    cause[1] = classify(1);
  end

  logic bconv_fire;
  logic kmac_fire;
  logic mdown_fire;

  assign bconv_fire = bconv_cmd_valid && bconv_cmd_ready;
  assign kmac_fire = kmac_cmd_valid && kmac_cmd_ready;
  assign mdown_fire = mdown_cmd_valid && mdown_cmd_ready;
  logic [`GB_TAG_W-1:0] bconv_fire_tag;
  logic [`GB_TAG_W-1:0] kmac_fire_tag;
  logic [`GB_TAG_W-1:0] mdown_fire_tag;
  logic bconv_fire_ctx;
  logic kmac_fire_ctx;
  logic mdown_fire_ctx;

  assign bconv_fire_tag = bconv_cmd_data[`GB_BCC_TAG];
  assign kmac_fire_tag = kmac_cmd_data[`GB_KMC_TAG];
  assign mdown_fire_tag = mdown_cmd_data[`GB_MDC_TAG];
  assign bconv_fire_ctx = bconv_fire_tag[TagCtx];
  assign kmac_fire_ctx = kmac_fire_tag[TagCtx];
  assign mdown_fire_ctx = mdown_fire_tag[TagCtx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= 0;
      empty_count <= 0;
      for (int c = 0; c < 2; c++) begin
        target_issued[c] <= 0;
        kmac_issued[c] <= 0;
        pre_issued[c] <= 0;
        for (int w = 0; w < Waits; w++) begin
          wait_count[c][w] <= 0;
        end
      end
      for (int a = 0; a < Waits; a++) begin
        for (int b = 0; b < Waits; b++) begin
          pair_count[a][b] <= 0;
        end
      end
    end else begin
      cycle_count <= cycle_count + 1;
      if (ntt_empty) begin
        empty_count <= empty_count + 1;
        wait_count[0][cause[older]] <= wait_count[0][cause[older]] + 1;
        wait_count[1][cause[!older]] <= wait_count[1][cause[!older]] + 1;
        pair_count[cause[older]][cause[!older]] <= pair_count[cause[older]][cause[!older]] + 1;
      end
      for (int c = 0; c < 2; c++) begin
        if (back_start[c]) begin
          target_issued[c] <= 0;
          pre_issued[c] <= 0;
        end else begin
          if (bconv_fire && (bconv_fire_ctx == 1'(c)) &&
              (bconv_cmd_data[`GB_BCC_OP] == `GB_BCOP_TARGET)) begin
            target_issued[c] <= target_issued[c] + 1;
          end
          if (mdown_fire && (mdown_fire_ctx == 1'(c)) &&
              (mdown_cmd_data[`GB_MDC_OP] == `GB_MDOP_PRE)) begin
            pre_issued[c] <= pre_issued[c] + 1;
          end
        end
        if (front_start[c]) begin
          kmac_issued[c] <= 0;
        end else if (kmac_fire && (kmac_fire_ctx == 1'(c))) begin
          kmac_issued[c] <= kmac_issued[c] + 1;
        end
      end
    end
  end

  // Time each unit command from issue to completion
  function automatic int bucket_of(input longint unsigned cycles);
    int b;
    b = 0;
    while ((b < Buckets - 1) && (cycles >= (64 << b))) b++;
    return b;
  endfunction

  function automatic kind_e dma_kind(input logic [`GB_TAG_W-1:0] tag);
    case (tag[10:7])
      4'd0: return KindInput;
      4'd1: return KindKeyB;
      4'd2: return KindC;
      default: return KindWrite;
    endcase
  endfunction

  logic [5:0] fire;
  logic [5:0] done;
  logic [`GB_TAG_W-1:0] fire_tag[6];
  logic [`GB_TAG_W-1:0] done_tag[6];
  kind_e fire_kind[6];

  always_comb begin
    fire[0] = ntt_cmd_valid && ntt_cmd_ready;
    fire[1] = bconv_fire;
    fire[2] = kmac_fire;
    fire[3] = mdown_fire;
    fire[4] = kexp_cmd_valid && kexp_cmd_ready;
    fire[5] = dma_cmd_valid && dma_cmd_ready;
    done = {dma_done_valid, kexp_done_valid, mdown_done_valid, kmac_done_valid,
            bconv_done_valid, ntt_done_valid};
    fire_tag[0] = ntt_cmd_data[`GB_NTTC_TAG];
    fire_tag[1] = bconv_cmd_data[`GB_BCC_TAG];
    fire_tag[2] = kmac_cmd_data[`GB_KMC_TAG];
    fire_tag[3] = mdown_cmd_data[`GB_MDC_TAG];
    fire_tag[4] = kexp_cmd_data[`GB_KXC_TAG];
    fire_tag[5] = dma_cmd_data[`GB_DMC_TAG];
    done_tag[0] = ntt_done_tag;
    done_tag[1] = bconv_done_tag;
    done_tag[2] = kmac_done_tag;
    done_tag[3] = mdown_done_tag;
    done_tag[4] = kexp_done_tag;
    done_tag[5] = dma_done_tag;
    fire_kind[0] = (fire_tag[0][10:7] == 4'd0) ? KindIntt :
                   (fire_tag[0][10:7] == 4'd1) ? KindNtt : KindMdIntt;
    fire_kind[1] = (bconv_cmd_data[`GB_BCC_OP] == `GB_BCOP_SETUP) ? KindSetup :
                   (bconv_cmd_data[`GB_BCC_OP] == `GB_BCOP_YSTEP) ? KindYstep : KindTarget;
    fire_kind[2] = KindKmac;
    fire_kind[3] = (mdown_cmd_data[`GB_MDC_OP] == `GB_MDOP_PRE) ? KindPre : KindCombine;
    fire_kind[4] = KindKexp;
    fire_kind[5] = dma_kind(fire_tag[5]);
  end

  always_ff @(posedge clk) begin : timing
    kind_e k;
    longint unsigned start;
    longint unsigned latency;
    longint unsigned from;
    if (!rst_n) begin
      for (int i = 0; i < Kinds; i++) begin
        kind_count[i] <= 0;
        kind_sum[i] <= 0;
        kind_service[i] <= 0;
        kind_min[i] <= ~64'd0;
        kind_max[i] <= 0;
        for (int b = 0; b < Buckets; b++) begin
          kind_bucket[i][b] <= 0;
        end
      end
      for (int u = 0; u < 6; u++) begin
        unit_last_done[u] <= 0;
      end
    end else begin
      for (int u = 0; u < 6; u++) begin
        if (done[u]) begin
          k = issue_kind[u][done_tag[u]];
          start = issue_at[u][done_tag[u]];
          latency = cycle_count - start;
          from = (unit_last_done[u] > start) ? unit_last_done[u] : start;
          kind_count[k] <= kind_count[k] + 1;
          kind_sum[k] <= kind_sum[k] + latency;
          kind_service[k] <= kind_service[k] + (cycle_count - from);
          kind_bucket[k][bucket_of(latency)] <= kind_bucket[k][bucket_of(latency)] + 1;
          if (latency < kind_min[k]) kind_min[k] <= latency;
          if (latency > kind_max[k]) kind_max[k] <= latency;
          unit_last_done[u] <= cycle_count;
        end
        if (fire[u]) begin
          issue_at[u][fire_tag[u]] <= cycle_count;
          issue_kind[u][fire_tag[u]] <= fire_kind[u];
        end
      end
    end
  end

  // Print both tables once the simulation ends
  final begin
    string wait_names[Waits];
    string kind_names[Kinds];
    wait_names[WaitNoJob] = "no job in the context";
    wait_names[WaitEnd] = "no transform left in the job";
    wait_names[WaitBuild] = "command being built";
    wait_names[WaitOffer] = "offered, not yet taken";
    wait_names[WaitInput] = "input limb fetch";
    wait_names[WaitDigit] = "ping-pong half, conversion of digit j-2";
    wait_names[WaitTarget] = "gb_bconv output limb, TARGET issued";
    wait_names[WaitYSources] = "gb_bconv YSTEP waits for INTT'd digit limbs";
    wait_names[WaitYSteps] = "gb_bconv TARGET waits for YSTEPs to complete";
    wait_names[WaitRing] = "target ring full, gb_kmac busy or offered";
    wait_names[WaitRingX] = "target ring full, key inner product waits for an x limb";
    wait_names[WaitRingDigit] = "target ring full, key inner product waits for the previous digit";
    wait_names[WaitRingKeyB] = "target ring full, key inner product waits for key b";
    wait_names[WaitRingKeyA] = "target ring full, key inner product waits for key a";
    wait_names[WaitBconvPort] = "gb_bconv offer not taken";
    wait_names[WaitBconvBuild] = "gb_bconv command being built";
    wait_names[WaitKmac] = "last digit's key inner product, issued";
    wait_names[WaitKmacX] = "key inner product waits for its x limb";
    wait_names[WaitKmacDigit] = "key inner product waits for the previous digit";
    wait_names[WaitKeyB] = "key inner product waits for key b";
    wait_names[WaitKeyA] = "key inner product waits for key a";
    wait_names[WaitKmacPort] = "gb_kmac offer not taken or being built";
    wait_names[WaitAcc0] = "ModDown conversion of acc0";
    wait_names[WaitPre] = "gb_mdown PRE, issued";
    wait_names[WaitPreC] = "gb_mdown PRE waits for its c limb";
    wait_names[WaitPreKmac] = "gb_mdown PRE waits for the key inner product";
    wait_names[WaitPrePort] = "gb_mdown offer not taken or being built";
    kind_names[KindIntt] = "gb_ntt ModUp INTT";
    kind_names[KindNtt] = "gb_ntt target NTT";
    kind_names[KindMdIntt] = "gb_ntt ModDown INTT";
    kind_names[KindSetup] = "gb_bconv SETUP";
    kind_names[KindYstep] = "gb_bconv YSTEP";
    kind_names[KindTarget] = "gb_bconv TARGET";
    kind_names[KindKmac] = "gb_kmac";
    kind_names[KindPre] = "gb_mdown PRE";
    kind_names[KindCombine] = "gb_mdown COMBINE";
    kind_names[KindKexp] = "gb_kexp";
    kind_names[KindInput] = "gb_dma input";
    kind_names[KindKeyB] = "gb_dma key b";
    kind_names[KindC] = "gb_dma c";
    kind_names[KindWrite] = "gb_dma write-back";
    if (cycle_count != 0) begin
      $display("gb_perf: gb_ntt holds no command in %0d of %0d cycles", empty_count,
               cycle_count);
      for (int w = 0; w < Waits; w++) begin
        if ((wait_count[0][w] != 0) || (wait_count[1][w] != 0)) begin
          $display("gb_perf   older %9d  younger %9d  %s", wait_count[0][w], wait_count[1][w],
                   wait_names[w]);
        end
      end
      for (int a = 0; a < Waits; a++) begin
        for (int b = 0; b < Waits; b++) begin
          if (pair_count[a][b] * 100 >= empty_count) begin
            $display("gb_perf   pair %9d  older: %s / younger: %s", pair_count[a][b],
                     wait_names[a], wait_names[b]);
          end
        end
      end
      $display("gb_perf: command latency, issue to completion (service from the later of issue",
               " and the unit's previous completion)");
      for (int k = 0; k < Kinds; k++) begin
        if (kind_count[k] != 0) begin
          $display(
              "gb_perf   %-20s %6d  mean %6d  service %6d  min %6d  max %6d  <64..>=4096: %0d %0d %0d %0d %0d %0d %0d %0d",
              kind_names[k], kind_count[k], kind_sum[k] / kind_count[k],
              kind_service[k] / kind_count[k], kind_min[k], kind_max[k], kind_bucket[k][0],
              kind_bucket[k][1], kind_bucket[k][2], kind_bucket[k][3], kind_bucket[k][4],
              kind_bucket[k][5], kind_bucket[k][6], kind_bucket[k][7]);
        end
      end
    end
  end

endmodule

bind gb_top gb_perf_chk u_gb_perf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .older           (u_seq.older_reg),
    .ntt_empty       (u_ntt.u_ctx.ctx_valid_reg == 4'd0),
    .ntt_cmd_valid   (ntt_cmd_valid),
    .ntt_cmd_ready   (ntt_cmd_ready),
    .ntt_cmd_data    (ntt_cmd_data),
    .ntt_done_valid  (ntt_done_valid),
    .ntt_done_tag    (ntt_done_tag),
    .bconv_cmd_valid (bconv_cmd_valid),
    .bconv_cmd_ready (bconv_cmd_ready),
    .bconv_cmd_data  (bconv_cmd_data),
    .bconv_done_valid(bconv_done_valid),
    .bconv_done_tag  (bconv_done_tag),
    .kmac_cmd_valid  (kmac_cmd_valid),
    .kmac_cmd_ready  (kmac_cmd_ready),
    .kmac_cmd_data   (kmac_cmd_data),
    .kmac_done_valid (kmac_done_valid),
    .kmac_done_tag   (kmac_done_tag),
    .mdown_cmd_valid (mdown_cmd_valid),
    .mdown_cmd_ready (mdown_cmd_ready),
    .mdown_cmd_data  (mdown_cmd_data),
    .mdown_done_valid(mdown_done_valid),
    .mdown_done_tag  (mdown_done_tag),
    .kexp_cmd_valid  (kexp_cmd_valid),
    .kexp_cmd_ready  (kexp_cmd_ready),
    .kexp_cmd_data   (kexp_cmd_data),
    .kexp_done_valid (kexp_done_valid),
    .kexp_done_tag   (kexp_done_tag),
    .dma_cmd_valid   (dma_cmd_valid),
    .dma_cmd_ready   (dma_cmd_ready),
    .dma_cmd_data    (dma_cmd_data),
    .dma_done_valid  (dma_done_valid),
    .dma_done_tag    (dma_done_tag),
    .running({u_seq.g_ctx[1].u_ctx.running, u_seq.g_ctx[0].u_ctx.running}),
    .back_start({u_seq.g_ctx[1].u_ctx.back_start, u_seq.g_ctx[0].u_ctx.back_start}),
    .front_start({u_seq.g_ctx[1].u_ctx.front_start, u_seq.g_ctx[0].u_ctx.front_start}),
    .ntt_have({u_seq.g_ctx[1].u_ctx.u_ntt_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_ntt_gen.have_reg}),
    .ntt_offer({u_seq.g_ctx[1].u_ctx.u_ntt_gen.cmd_valid,
                u_seq.g_ctx[0].u_ctx.u_ntt_gen.cmd_valid}),
    .ntt_end({u_seq.g_ctx[1].u_ctx.u_ntt_gen.phase_reg == 3'd5,
              u_seq.g_ctx[0].u_ctx.u_ntt_gen.phase_reg == 3'd5}),
    .ntt_cond_in({u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd0,
                  u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd0}),
    .ntt_cond_tr({u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd1,
                  u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd1}),
    .ntt_cond_p({u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd2,
                 u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd2}),
    .ntt_in_ok({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.in_ok[u_seq.g_ctx[1].u_ctx.u_ntt_gen.in_index_reg],
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.in_ok[u_seq.g_ctx[0].u_ctx.u_ntt_gen.in_index_reg]
    }),
    .ntt_digit_ok({
      {7'd0, u_seq.g_ctx[1].u_ctx.u_ntt_gen.bc_digit_done} >=
          u_seq.g_ctx[1].u_ctx.u_ntt_gen.th_a_reg,
      {7'd0, u_seq.g_ctx[0].u_ctx.u_ntt_gen.bc_digit_done} >=
          u_seq.g_ctx[0].u_ctx.u_ntt_gen.th_a_reg
    }),
    .ntt_kmac_ok({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.kmac_done >= u_seq.g_ctx[1].u_ctx.u_ntt_gen.th_a_reg,
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.kmac_done >= u_seq.g_ctx[0].u_ctx.u_ntt_gen.th_a_reg
    }),
    .ntt_th({u_seq.g_ctx[1].u_ctx.u_ntt_gen.th_a_reg, u_seq.g_ctx[0].u_ctx.u_ntt_gen.th_a_reg}),
    .bc_have({u_seq.g_ctx[1].u_ctx.u_bconv_gen.have_reg,
              u_seq.g_ctx[0].u_ctx.u_bconv_gen.have_reg}),
    .bc_offer({u_seq.g_ctx[1].u_ctx.u_bconv_gen.cmd_valid,
               u_seq.g_ctx[0].u_ctx.u_bconv_gen.cmd_valid}),
    .bc_cond_y({u_seq.g_ctx[1].u_ctx.u_bconv_gen.cond_reg == 2'd1,
                u_seq.g_ctx[0].u_ctx.u_bconv_gen.cond_reg == 2'd1}),
    .bc_cond_t({u_seq.g_ctx[1].u_ctx.u_bconv_gen.cond_reg == 2'd2,
                u_seq.g_ctx[0].u_ctx.u_bconv_gen.cond_reg == 2'd2}),
    .bc_y_ok({
      u_seq.g_ctx[1].u_ctx.u_bconv_gen.y_done >= u_seq.g_ctx[1].u_ctx.u_bconv_gen.th_a_reg,
      u_seq.g_ctx[0].u_ctx.u_bconv_gen.y_done >= u_seq.g_ctx[0].u_ctx.u_bconv_gen.th_a_reg
    }),
    .bc_ring_ok({
      (u_seq.g_ctx[1].u_ctx.u_bconv_gen.tr_use_done +
       {6'd0, u_seq.g_ctx[1].u_ctx.u_bconv_gen.ring_depth}) >=
          u_seq.g_ctx[1].u_ctx.u_bconv_gen.th_b_reg,
      (u_seq.g_ctx[0].u_ctx.u_bconv_gen.tr_use_done +
       {6'd0, u_seq.g_ctx[0].u_ctx.u_bconv_gen.ring_depth}) >=
          u_seq.g_ctx[0].u_ctx.u_bconv_gen.th_b_reg
    }),
    .km_have({u_seq.g_ctx[1].u_ctx.u_kmac_gen.have_reg,
              u_seq.g_ctx[0].u_ctx.u_kmac_gen.have_reg}),
    .km_offer({u_seq.g_ctx[1].u_ctx.u_kmac_gen.cmd_valid,
               u_seq.g_ctx[0].u_ctx.u_kmac_gen.cmd_valid}),
    .km_x_ok({u_seq.g_ctx[1].u_ctx.u_kmac_gen.x_ok, u_seq.g_ctx[0].u_ctx.u_kmac_gen.x_ok}),
    .km_digit_ok({
      u_seq.g_ctx[1].u_ctx.u_kmac_gen.kmac_done >= u_seq.g_ctx[1].u_ctx.u_kmac_gen.digit_th_reg,
      u_seq.g_ctx[0].u_ctx.u_kmac_gen.kmac_done >= u_seq.g_ctx[0].u_ctx.u_kmac_gen.digit_th_reg
    }),
    .km_b_ok({
      u_seq.g_ctx[1].u_ctx.u_kmac_gen.kb_full[u_seq.g_ctx[1].u_ctx.u_kmac_gen.ring_slot_reg],
      u_seq.g_ctx[0].u_ctx.u_kmac_gen.kb_full[u_seq.g_ctx[0].u_ctx.u_kmac_gen.ring_slot_reg]
    }),
    .km_a_ok({
      u_seq.g_ctx[1].u_ctx.u_kmac_gen.ka_full[u_seq.g_ctx[1].u_ctx.u_kmac_gen.ka_slot_reg],
      u_seq.g_ctx[0].u_ctx.u_kmac_gen.ka_full[u_seq.g_ctx[0].u_ctx.u_kmac_gen.ka_slot_reg]
    }),
    .md_have({u_seq.g_ctx[1].u_ctx.u_mdown_gen.have_reg,
              u_seq.g_ctx[0].u_ctx.u_mdown_gen.have_reg}),
    .md_offer({u_seq.g_ctx[1].u_ctx.u_mdown_gen.cmd_valid,
               u_seq.g_ctx[0].u_ctx.u_mdown_gen.cmd_valid}),
    .md_kmac_ok({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.kmac_done >= u_seq.g_ctx[1].u_ctx.u_mdown_gen.th_reg,
      u_seq.g_ctx[0].u_ctx.u_mdown_gen.kmac_done >= u_seq.g_ctx[0].u_ctx.u_mdown_gen.th_reg
    }),
    .md_c_ok({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.c_full[u_seq.g_ctx[1].u_ctx.u_mdown_gen.cslot_reg],
      u_seq.g_ctx[0].u_ctx.u_mdown_gen.c_full[u_seq.g_ctx[0].u_ctx.u_mdown_gen.cslot_reg]
    })
);
