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
    input logic [           1:0] md_c_ok,
    // Ciphertext write channel and the DMA write path
    input logic                  ct_wready,
    input logic                  ct_wvalid,
    input logic                  ct_w_open,
    input logic                  ct_order_valid,
    input logic                  ct_awvalid,
    input logic                  ct_aw_full,
    input logic                  wr_beat_valid,
    input logic                  wr_aw_valid,
    input logic                  wr_buffered,
    input logic                  wr_draining,
    input logic                  wr_reading,
    input logic                  wr_granting,
    input logic                  wr_lines_queued,
    input logic                  dma_held,
    input logic                  dma_held_write,
    input logic [           1:0] dma_held_port,
    // Key read channels, bit p - 1 for key port p
    input logic [           1:0] key_rvalid,
    input logic [           1:0] key_rready,
    input logic [           1:0] key_bursts_out,
    input logic [           1:0] key_arvalid,
    input logic [           1:0] key_ar_want,
    input logic [           1:0] key_cmd_queued,
    // Per context DMA generator state
    input logic [           1:0] dg_have,
    input logic [           3:0] dg_part,
    input logic [           1:0] dg_wr_all,
    input logic [           1:0] dg_write_ok,
    input logic [           1:0] dg_comb_ok,
    input logic [           1:0] dg_wr_room,
    input logic [           1:0] dg_stop_tail,
    input logic [           1:0] dg_kb_all,
    input logic [           1:0] dg_kb_ring_ok,
    input logic [           1:0] dg_kb_prep,
    input logic [           1:0] dg_kb_next1,
    input logic [           3:0] dg_kb_room,
    input logic [           1:0] dg_stop_key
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

  longint unsigned cycle_count;
  longint unsigned empty_count;
  longint unsigned wait_count    [    2] [  Waits];
  longint unsigned pair_count    [Waits] [  Waits];
  int unsigned     target_issued [    2];
  int unsigned     kmac_issued   [    2];
  int unsigned     pre_issued    [    2];
  wait_e           cause         [    2];

  longint unsigned issue_at      [    6] [   Tags];
  kind_e           issue_kind    [    6] [   Tags];
  longint unsigned unit_last_done[    6];
  longint unsigned kind_count    [Kinds];
  longint unsigned kind_sum      [Kinds];
  longint unsigned kind_service  [Kinds];
  longint unsigned kind_min      [Kinds];
  longint unsigned kind_max      [Kinds];
  longint unsigned kind_bucket   [Kinds] [Buckets];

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
  assign kmac_fire  = kmac_cmd_valid && kmac_cmd_ready;
  assign mdown_fire = mdown_cmd_valid && mdown_cmd_ready;
  logic [`GB_TAG_W-1:0] bconv_fire_tag;
  logic [`GB_TAG_W-1:0] kmac_fire_tag;
  logic [`GB_TAG_W-1:0] mdown_fire_tag;
  logic bconv_fire_ctx;
  logic kmac_fire_ctx;
  logic mdown_fire_ctx;

  assign bconv_fire_tag = bconv_cmd_data[`GB_BCC_TAG];
  assign kmac_fire_tag  = kmac_cmd_data[`GB_KMC_TAG];
  assign mdown_fire_tag = mdown_cmd_data[`GB_MDC_TAG];
  assign bconv_fire_ctx = bconv_fire_tag[TagCtx];
  assign kmac_fire_ctx  = kmac_fire_tag[TagCtx];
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
    done = {
      dma_done_valid,
      kexp_done_valid,
      mdown_done_valid,
      kmac_done_valid,
      bconv_done_valid,
      ntt_done_valid
    };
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
          issue_at[u][fire_tag[u]]   <= cycle_count;
          issue_kind[u][fire_tag[u]] <= fire_kind[u];
        end
      end
    end
  end

  // Lost AXI slots by cause
  // A write slot is lost when the memory raises WREADY and no beat is offered, and is charged
  // to the state of the cycle before, which decided that the W register stays empty. A key
  // read slot is lost when read data waits for RREADY or no read data is on the port. The
  // testbench adds each up per rotation, with the butterfly idle cycles of the older job by
  // what its next transform waits for.
  import "DPI-C" function void gb_tb_slot_lost(
    input int    channel,
    input string cause
  );

  localparam logic [1:0] PartKey = 2'd0;
  localparam logic [1:0] PartTail = 2'd2;

  string write_cause_reg;

  // Pick the context whose transfers are charged, the older one when both run
  function automatic int charged_ctx();
    if (running[0] && running[1]) return int'(older);
    return running[1] ? 1 : 0;
  endfunction

  // Why no write beat reaches the W register in this cycle
  function automatic string write_cause();
    int c;
    c = charged_ctx();
    if (!ct_w_open) return "W register holds a beat";
    if (wr_beat_valid) begin
      if (ct_awvalid) return "AW waits for AWREADY";
      if (ct_aw_full) return "outstanding-write limit";
      if (wr_aw_valid) return "AW issue";
      return "W waits for its AW";
    end
    if (wr_buffered) return "beat from the buffer to the W queue";
    if (wr_draining) return "line drains into the buffer";
    if (wr_reading) return "line read in flight";
    if (wr_granting) return "line read waits for a scratchpad grant";
    if (wr_lines_queued) return "line read held by the line limits";
    if (ct_order_valid || wr_aw_valid) return "limb write without data";
    if (dma_held && dma_held_write) return "write in gb_dma's command register";
    if (dma_held) return "no write queued, a read in gb_dma's command register";
    if (!running[c]) return "no write queued, no job";
    if (dg_have[c] && (dg_part[2*c+:2] == PartTail)) return "write offered by gb_seq, not taken";
    if (dg_wr_all[c]) return "no write queued, every write of the pass issued";
    if (dg_stop_tail[c]) return "no write queued, tail stopped";
    if (!dg_write_ok[c]) return "no write queued, write-back waits for reads";
    if (!dg_comb_ok[c]) return "no write queued, COMBINE of the limb not complete";
    if (!dg_wr_room[c]) return "no write queued, two writes outstanding in gb_seq";
    if (dg_have[c]) return "no write queued, gb_seq builds another transfer";
    return "no write queued, other";
  endfunction

  // Why key port p offers no read slot that is used in this cycle
  function automatic string key_cause(input int p);
    int c;
    c = charged_ctx();
    if (key_rvalid[p]) return "RREADY low";
    if (key_bursts_out[p]) return "bursts in flight";
    if (key_arvalid[p]) return "AR waits for ARREADY";
    if (key_ar_want[p]) return "AR issue";
    if (key_cmd_queued[p]) return "read queued without a burst";
    if (dma_held && !dma_held_write && (dma_held_port == 2'(p + 1))) begin
      return "read in gb_dma's command register";
    end
    if (!running[c]) return "no read queued, no job";
    if (dg_have[c] && (dg_part[2*c+:2] == PartKey))
      return "key b read offered by gb_seq, not taken";
    if (dg_kb_all[c]) return "no read queued, every key b read of the pass issued";
    if (dg_stop_key[c]) return "no read queued, key part stopped";
    if (!dg_kb_ring_ok[c]) return "no read queued, key b ring full";
    if (!dg_kb_room[2*c+int'(dg_kb_next1[c])]) begin
      return (int'(dg_kb_next1[c]) == p) ? "no read queued, open-read limit" :
          "no read queued, open-read limit of the other port";
    end
    if (int'(dg_kb_next1[c]) != p) return "no read queued, next key b read on the other port";
    if (dg_have[c]) return "no read queued, gb_seq builds another transfer";
    if (!dg_kb_prep[c]) return "no read queued, key b address being formed";
    return "no read queued, other";
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_cause_reg <= "reset";
    end else begin
      write_cause_reg <= write_cause();
      if (ct_wready && !ct_wvalid) gb_tb_slot_lost(0, write_cause_reg);
      for (int p = 0; p < 2; p++) begin
        if (!(key_rvalid[p] && key_rready[p])) gb_tb_slot_lost(p + 1, key_cause(p));
      end
      if (ntt_empty) gb_tb_slot_lost(3, wait_name(cause[older]));
    end
  end

  // Name a wait cause
  function automatic string wait_name(input wait_e w);
    case (w)
      WaitNoJob: return "no job in the context";
      WaitEnd: return "no transform left in the job";
      WaitBuild: return "command being built";
      WaitOffer: return "offered, not yet taken";
      WaitInput: return "input limb fetch";
      WaitDigit: return "ping-pong half, conversion of digit j-2";
      WaitTarget: return "gb_bconv output limb, TARGET issued";
      WaitYSources: return "gb_bconv YSTEP waits for INTT'd digit limbs";
      WaitYSteps: return "gb_bconv TARGET waits for YSTEPs to complete";
      WaitRing: return "target ring full, gb_kmac busy or offered";
      WaitRingX: return "target ring full, key inner product waits for an x limb";
      WaitRingDigit: return "target ring full, key inner product waits for the previous digit";
      WaitRingKeyB: return "target ring full, key inner product waits for key b";
      WaitRingKeyA: return "target ring full, key inner product waits for key a";
      WaitBconvPort: return "gb_bconv offer not taken";
      WaitBconvBuild: return "gb_bconv command being built";
      WaitKmac: return "last digit's key inner product, issued";
      WaitKmacX: return "key inner product waits for its x limb";
      WaitKmacDigit: return "key inner product waits for the previous digit";
      WaitKeyB: return "key inner product waits for key b";
      WaitKeyA: return "key inner product waits for key a";
      WaitKmacPort: return "gb_kmac offer not taken or being built";
      WaitAcc0: return "ModDown conversion of acc0";
      WaitPre: return "gb_mdown PRE, issued";
      WaitPreC: return "gb_mdown PRE waits for its c limb";
      WaitPreKmac: return "gb_mdown PRE waits for the key inner product";
      WaitPrePort: return "gb_mdown offer not taken or being built";
      default: return "unknown";
    endcase
  endfunction

  // Print both tables once the simulation ends
  final begin
    string wait_names[Waits];
    string kind_names[Kinds];
    wait_names[WaitNoJob] = wait_name(WaitNoJob);
    wait_names[WaitEnd] = wait_name(WaitEnd);
    wait_names[WaitBuild] = wait_name(WaitBuild);
    wait_names[WaitOffer] = wait_name(WaitOffer);
    wait_names[WaitInput] = wait_name(WaitInput);
    wait_names[WaitDigit] = wait_name(WaitDigit);
    wait_names[WaitTarget] = wait_name(WaitTarget);
    wait_names[WaitYSources] = wait_name(WaitYSources);
    wait_names[WaitYSteps] = wait_name(WaitYSteps);
    wait_names[WaitRing] = wait_name(WaitRing);
    wait_names[WaitRingX] = wait_name(WaitRingX);
    wait_names[WaitRingDigit] = wait_name(WaitRingDigit);
    wait_names[WaitRingKeyB] = wait_name(WaitRingKeyB);
    wait_names[WaitRingKeyA] = wait_name(WaitRingKeyA);
    wait_names[WaitBconvPort] = wait_name(WaitBconvPort);
    wait_names[WaitBconvBuild] = wait_name(WaitBconvBuild);
    wait_names[WaitKmac] = wait_name(WaitKmac);
    wait_names[WaitKmacX] = wait_name(WaitKmacX);
    wait_names[WaitKmacDigit] = wait_name(WaitKmacDigit);
    wait_names[WaitKeyB] = wait_name(WaitKeyB);
    wait_names[WaitKeyA] = wait_name(WaitKeyA);
    wait_names[WaitKmacPort] = wait_name(WaitKmacPort);
    wait_names[WaitAcc0] = wait_name(WaitAcc0);
    wait_names[WaitPre] = wait_name(WaitPre);
    wait_names[WaitPreC] = wait_name(WaitPreC);
    wait_names[WaitPreKmac] = wait_name(WaitPreKmac);
    wait_names[WaitPrePort] = wait_name(WaitPrePort);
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
      $display("gb_perf: gb_ntt holds no command in %0d of %0d cycles", empty_count, cycle_count);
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
    .clk(clk),
    .rst_n(rst_n),
    .older(u_seq.older_reg),
    .ntt_empty(u_ntt.ctx_valid_reg == 4'd0),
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
    .running({u_seq.g_ctx[1].u_ctx.running, u_seq.g_ctx[0].u_ctx.running}),
    .back_start({u_seq.g_ctx[1].u_ctx.back_start, u_seq.g_ctx[0].u_ctx.back_start}),
    .front_start({u_seq.g_ctx[1].u_ctx.front_start, u_seq.g_ctx[0].u_ctx.front_start}),
    .ntt_have({u_seq.g_ctx[1].u_ctx.u_ntt_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_ntt_gen.have_reg}),
    .ntt_offer({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.cmd_valid, u_seq.g_ctx[0].u_ctx.u_ntt_gen.cmd_valid
    }),
    .ntt_end({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.phase_reg == 3'd5,
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.phase_reg == 3'd5
    }),
    .ntt_cond_in({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd0,
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd0
    }),
    .ntt_cond_tr({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd1,
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd1
    }),
    .ntt_cond_p({
      u_seq.g_ctx[1].u_ctx.u_ntt_gen.cond_reg == 2'd2,
      u_seq.g_ctx[0].u_ctx.u_ntt_gen.cond_reg == 2'd2
    }),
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
    .bc_have({
      u_seq.g_ctx[1].u_ctx.u_bconv_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_bconv_gen.have_reg
    }),
    .bc_offer({
      u_seq.g_ctx[1].u_ctx.u_bconv_gen.cmd_valid, u_seq.g_ctx[0].u_ctx.u_bconv_gen.cmd_valid
    }),
    .bc_cond_y({
      u_seq.g_ctx[1].u_ctx.u_bconv_gen.cond_reg == 2'd1,
      u_seq.g_ctx[0].u_ctx.u_bconv_gen.cond_reg == 2'd1
    }),
    .bc_cond_t({
      u_seq.g_ctx[1].u_ctx.u_bconv_gen.cond_reg == 2'd2,
      u_seq.g_ctx[0].u_ctx.u_bconv_gen.cond_reg == 2'd2
    }),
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
    .km_have({u_seq.g_ctx[1].u_ctx.u_kmac_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_kmac_gen.have_reg}),
    .km_offer({
      u_seq.g_ctx[1].u_ctx.u_kmac_gen.cmd_valid, u_seq.g_ctx[0].u_ctx.u_kmac_gen.cmd_valid
    }),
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
    .md_have({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_mdown_gen.have_reg
    }),
    .md_offer({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.cmd_valid, u_seq.g_ctx[0].u_ctx.u_mdown_gen.cmd_valid
    }),
    .md_kmac_ok({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.kmac_done >= u_seq.g_ctx[1].u_ctx.u_mdown_gen.th_reg,
      u_seq.g_ctx[0].u_ctx.u_mdown_gen.kmac_done >= u_seq.g_ctx[0].u_ctx.u_mdown_gen.th_reg
    }),
    .md_c_ok({
      u_seq.g_ctx[1].u_ctx.u_mdown_gen.c_full[u_seq.g_ctx[1].u_ctx.u_mdown_gen.cslot_reg],
      u_seq.g_ctx[0].u_ctx.u_mdown_gen.c_full[u_seq.g_ctx[0].u_ctx.u_mdown_gen.cslot_reg]
    }),
    .ct_wready(m_ct_wready),
    .ct_wvalid(m_ct_wvalid),
    .ct_w_open(u_dma.u_ct.w_open),
    .ct_order_valid(u_dma.u_ct.order_valid && !u_dma.u_ct.order_status),
    .ct_awvalid(u_dma.u_ct.awvalid_reg && !u_dma.u_ct.aw_status_reg),
    .ct_aw_full(u_dma.u_ct.wr_out_reg == 6'd`GB_AXI_OUTSTANDING),
    .wr_beat_valid(u_dma.wr_beat_valid),
    .wr_aw_valid(u_dma.wr_aw_valid),
    .wr_buffered(u_dma.u_wr.stage_valid_reg || (u_dma.u_wr.fill_word_reg != u_dma.u_wr.read_word_reg)),
    .wr_draining(u_dma.u_wr.drain || (u_dma.u_wr.capture_full_reg != 2'b00)),
    .wr_reading(u_dma.u_wr.pending_reg != 2'd0),
    .wr_granting(u_dma.u_wr.req_valid_reg),
    .wr_lines_queued(u_dma.u_wr.line_q_valid),
    .dma_held(u_dma.cmd_valid_reg),
    .dma_held_write(u_dma.cmd_write),
    .dma_held_port(u_dma.cmd_port),
    .key_rvalid({m_key1_rvalid, m_key0_rvalid}),
    .key_rready({m_key1_rready, m_key0_rready}),
    .key_bursts_out({u_dma.u_key1.rd_out_reg != 6'd0, u_dma.u_key0.rd_out_reg != 6'd0}),
    .key_arvalid({u_dma.u_key1.arvalid_reg, u_dma.u_key0.arvalid_reg}),
    .key_ar_want({u_dma.rd_ar_valid[2], u_dma.rd_ar_valid[1]}),
    .key_cmd_queued({u_dma.g_rd[2].u_rd.track_valid, u_dma.g_rd[1].u_rd.track_valid}),
    .dg_have({u_seq.g_ctx[1].u_ctx.u_dma_gen.have_reg, u_seq.g_ctx[0].u_ctx.u_dma_gen.have_reg}),
    .dg_part({u_seq.g_ctx[1].u_ctx.u_dma_gen.part_reg, u_seq.g_ctx[0].u_ctx.u_dma_gen.part_reg}),
    .dg_wr_all({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.wr_done_reg, u_seq.g_ctx[0].u_ctx.u_dma_gen.wr_done_reg
    }),
    .dg_write_ok({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.write_ok, u_seq.g_ctx[0].u_ctx.u_dma_gen.write_ok
    }),
    .dg_comb_ok({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.comb_done > {3'd0, u_seq.g_ctx[1].u_ctx.u_dma_gen.wr_reg},
      u_seq.g_ctx[0].u_ctx.u_dma_gen.comb_done > {3'd0, u_seq.g_ctx[0].u_ctx.u_dma_gen.wr_reg}
    }),
    .dg_wr_room({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.wr_open < 3'd2, u_seq.g_ctx[0].u_ctx.u_dma_gen.wr_open < 3'd2
    }),
    .dg_stop_tail({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.stop_tail, u_seq.g_ctx[0].u_ctx.u_dma_gen.stop_tail
    }),
    .dg_kb_all({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.walk_done, u_seq.g_ctx[0].u_ctx.u_dma_gen.walk_done
    }),
    .dg_kb_ring_ok({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.kb_ahead < {4'd0, u_seq.g_ctx[1].u_ctx.u_dma_gen.kb_depth},
      u_seq.g_ctx[0].u_ctx.u_dma_gen.kb_ahead < {4'd0, u_seq.g_ctx[0].u_ctx.u_dma_gen.kb_depth}
    }),
    .dg_kb_prep({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.kb_prep_reg[1], u_seq.g_ctx[0].u_ctx.u_dma_gen.kb_prep_reg[1]
    }),
    .dg_kb_next1({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.kb_reg[0], u_seq.g_ctx[0].u_ctx.u_dma_gen.kb_reg[0]
    }),
    .dg_kb_room({
      u_seq.g_ctx[1].u_ctx.u_dma_gen.open_key1 < 4'(`GB_SEQ_RD_OPEN),
      u_seq.g_ctx[1].u_ctx.u_dma_gen.open_key0 < 4'(`GB_SEQ_RD_OPEN),
      u_seq.g_ctx[0].u_ctx.u_dma_gen.open_key1 < 4'(`GB_SEQ_RD_OPEN),
      u_seq.g_ctx[0].u_ctx.u_dma_gen.open_key0 < 4'(`GB_SEQ_RD_OPEN)
    }),
    .dg_stop_key({u_seq.g_ctx[1].u_ctx.u_dma_gen.stop_key, u_seq.g_ctx[0].u_ctx.u_dma_gen.stop_key})
);
