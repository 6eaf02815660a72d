// On-the-fly twiddle generator
`include "gb_defs.vh"

module gb_twid (
    input  wire                      clk,
    input  wire                      rst_n,
    // Seed derivation for one limb context
    input  wire                      prep_valid,
    output wire                      prep_ready,
    input  wire [               1:0] prep_ctx,
    input  wire [    `GB_COEF_W-1:0] prep_root,
    input  wire [    `GB_COEF_W-1:0] prep_q,
    input  wire [      `GB_MU_W-1:0] prep_mu,
    input  wire [    `GB_LOGN_W-1:0] prep_logn,
    output wire                      prep_done_valid,
    output wire [               1:0] prep_done_ctx,
    output wire                      prep_early_valid,
    output wire [               1:0] prep_early_ctx,
    // Scalar powers for continuing blocks, one per cycle
    input  wire                      stream_valid,
    input  wire [               1:0] stream_ctx,
    input  wire [              15:0] stream_exp,
    output wire                      stream_out_valid,
    output wire [    `GB_COEF_W-1:0] stream_out,
    // Scalar powers for the first window of a new block
    input  wire                      head_valid,
    input  wire [               1:0] head_ctx,
    input  wire [              15:0] head_exp,
    input  wire [               6:0] head_tag,
    output wire                      head_out_valid,
    output wire [    `GB_COEF_W-1:0] head_out,
    output wire [               6:0] head_out_tag,
    // Lane multiply, one twiddle vector per cycle
    input  wire                      lane_valid,
    input  wire [               1:0] lane_ctx,
    input  wire [               2:0] lane_shift,
    input  wire [    `GB_COEF_W-1:0] lane_scalar,
    output wire                      tw_out_valid,
    output wire [128*`GB_COEF_W-1:0] tw_out
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer LognW = `GB_LOGN_W;
  localparam integer Lanes = 128;
  localparam integer LaneBits = 7;
  localparam integer Contexts = 4;
  localparam integer Powers = 16;
  localparam integer PowLevels = 4;
  localparam integer Shifts = 8;
  localparam integer TagW = 7;
  localparam integer PairBits = LaneBits - 1;
  localparam integer SeedLeaves = 8;
  localparam integer SeedLevels = 3;
  localparam [PairBits-1:0] EarlyLast = 6'd7;

  // Chain states
  localparam [1:0] ChainIdle = 2'd0;
  localparam [1:0] ChainRun = 2'd1;
  localparam [1:0] ChainHold = 2'd2;

  // Per-context constants and seeds
  reg [CoefW-1:0] q_reg[0:Contexts-1];
  reg [MuW-1:0] mu_reg[0:Contexts-1];
  reg [LognW-1:0] logn_reg[0:Contexts-1];
  reg [Powers*CoefW-1:0] power_reg[0:Contexts-1];
  // Lane seeds of every context in one vector, because all 128 of a context are read at once
  reg [Contexts*Lanes*CoefW-1:0] lane_seed_reg;

  // Squaring chain
  reg [1:0] chain_state_reg;
  reg [1:0] chain_ctx_reg;
  reg [3:0] chain_index_reg;
  reg chain_issue_reg;
  reg [CoefW-1:0] chain_value_reg;

  // Lane seed fill
  reg fill_busy_reg;
  reg [1:0] fill_ctx_reg;
  reg [PairBits:0] fill_issue_reg;
  reg [PairBits-1:0] fill_write_reg;
  reg done_valid_reg;
  reg [1:0] done_ctx_reg;
  reg early_valid_reg;

  // Leaves of the two lane seed trees
  reg [SeedLeaves*CoefW-1:0] seed_base_reg;
  wire [LognW-1:0] seed_low = logn_reg[chain_ctx_reg] - LaneBits[LognW-1:0];
  // Only the seven powers from theta up are leaves
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Powers*CoefW-1:0] seed_powers = power_reg[chain_ctx_reg] >> ({27'd0, seed_low} * CoefW);
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane stage
  reg lane_valid_reg;
  reg [Lanes*CoefW-1:0] lane_pick_reg;
  reg [CoefW-1:0] lane_scalar_reg;
  reg [CoefW-1:0] lane_q_reg;
  reg [MuW-1:0] lane_mu_reg;

  wire chain_product_valid;
  wire [CoefW-1:0] chain_product;
  wire [3:0] chain_next;
  wire [LognW-1:0] chain_last;
  wire fill_start;
  wire fill_issue;
  wire [PairBits-1:0] fill_pair;
  wire [PairBits-1:0] fill_reversed;
  wire [SeedLeaves-1:0] fill_exp_even;
  wire [SeedLeaves-1:0] fill_exp_odd;
  wire seed_valid;
  wire [2*CoefW-1:0] seed_pow;
  // The stream tree keeps request order and needs no tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TagW-1:0] stream_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  // Every lane's valid equals lane 0's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Lanes-1:0] lane_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane seed tree tags are unused, each tree keeps its own order, and the odd tree's
  // valid equals the even tree's
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*TagW-1:0] seed_tag;
  wire seed_odd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [Lanes*CoefW-1:0] lane_ctx_seeds;
  reg [Lanes*CoefW-1:0] lane_pick;

  integer b;
  integer seed;
  integer ctx;
  integer shift;
  genvar g;

  // Accept a context when the chain is free
  assign prep_ready = (chain_state_reg == ChainIdle);
  assign chain_next = chain_index_reg + 4'd1;

  // Stop at psi^(2^(logn-1)), the highest power that an exponent below N uses
  assign chain_last = logn_reg[chain_ctx_reg] - 5'd2;
  assign fill_start = (chain_state_reg == ChainHold) && !fill_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_state_reg <= ChainIdle;
      chain_ctx_reg   <= 2'd0;
      chain_index_reg <= 4'd0;
      chain_issue_reg <= 1'b0;
    end else begin
      chain_issue_reg <= 1'b0;
      case (chain_state_reg)
        ChainIdle: begin
          if (prep_valid) begin
            chain_state_reg <= ChainRun;
            chain_ctx_reg   <= prep_ctx;
            chain_index_reg <= 4'd0;
            chain_issue_reg <= 1'b1;
          end
        end
        ChainRun: begin
          if (chain_product_valid) begin
            chain_index_reg <= chain_next;
            if ({1'b0, chain_index_reg} == chain_last) begin
              chain_state_reg <= ChainHold;
            end else begin
              chain_issue_reg <= 1'b1;
            end
          end
        end
        ChainHold: begin
          if (fill_start) begin
            chain_state_reg <= ChainIdle;
          end
        end
        default: chain_state_reg <= ChainIdle;
      endcase
    end
  end

  // Store constants and each new power of the root
  always @(posedge clk) begin
    if (prep_valid && prep_ready) begin
      q_reg[prep_ctx] <= prep_q;
      mu_reg[prep_ctx] <= prep_mu;
      logn_reg[prep_ctx] <= prep_logn;
      power_reg[prep_ctx][0+:CoefW] <= prep_root;
      chain_value_reg <= prep_root;
    end else if (chain_product_valid && (chain_state_reg == ChainRun)) begin
      power_reg[chain_ctx_reg][chain_next*CoefW+:CoefW] <= chain_product;
      chain_value_reg <= chain_product;
    end
  end

  // Square the latest power
  gb_modmul u_chain_modmul (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(chain_issue_reg),
      .in_a(chain_value_reg),
      .in_b(chain_value_reg),
      .in_q(q_reg[chain_ctx_reg]),
      .in_mu(mu_reg[chain_ctx_reg]),
      .out_valid(chain_product_valid),
      .out_r(chain_product)
  );

  // Issue two lane seeds per cycle, lanes 2p and 2p+1, lane g taking theta^bitrev7(g)
  // The reversed exponent of lane 2p+1 is that of lane 2p plus 64, so the odd tree takes the
  // same leaves with the top exponent bit set.
  assign fill_issue = fill_busy_reg && !fill_issue_reg[PairBits];
  assign fill_pair  = fill_issue_reg[PairBits-1:0];
  generate
    for (g = 0; g < PairBits; g = g + 1) begin : g_reverse
      assign fill_reversed[g] = fill_pair[PairBits-1-g];
    end
  endgenerate

  assign fill_exp_even = {2'b00, fill_reversed};
  assign fill_exp_odd  = {2'b01, fill_reversed};

  // Latch the leaves theta^(2^j), j below 7, which are psi^(2^(logn-7+j))
  always @(posedge clk) begin
    if (fill_start) begin
      seed_base_reg <= {{(CoefW - 1) {1'b0}}, 1'b1, seed_powers[0+:LaneBits*CoefW]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_busy_reg <= 1'b0;
      fill_ctx_reg <= 2'd0;
      fill_issue_reg <= {(PairBits + 1) {1'b0}};
      fill_write_reg <= {PairBits{1'b0}};
      done_valid_reg <= 1'b0;
      done_ctx_reg <= 2'd0;
      early_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= 1'b0;
      early_valid_reg <= seed_valid && (fill_write_reg == EarlyLast);
      if (fill_start) begin
        fill_busy_reg  <= 1'b1;
        fill_ctx_reg   <= chain_ctx_reg;
        fill_issue_reg <= {(PairBits + 1) {1'b0}};
        fill_write_reg <= {PairBits{1'b0}};
      end else begin
        if (fill_issue) begin
          fill_issue_reg <= fill_issue_reg + 1'b1;
        end
        if (seed_valid) begin
          fill_write_reg <= fill_write_reg + 1'b1;
          if (&fill_write_reg) begin
            fill_busy_reg  <= 1'b0;
            done_valid_reg <= 1'b1;
            done_ctx_reg   <= fill_ctx_reg;
          end
        end
      end
    end
  end

  // Write each pair of lane seeds as it leaves the trees
  always @(posedge clk) begin
    for (seed = 0; seed < Contexts * Lanes; seed = seed + 1) begin
      if (seed_valid && ({fill_ctx_reg, fill_write_reg} == seed[LaneBits+1:1])) begin
        lane_seed_reg[seed*CoefW+:CoefW] <= seed_pow[seed[0]*CoefW+:CoefW];
      end
    end
  end

  gb_twid_pow #(
      .LEAVES(SeedLeaves),
      .LEVELS(SeedLevels),
      .TAG_W (TagW)
  ) u_seed_even_pow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill_issue),
      .in_exp(fill_exp_even),
      .in_base(seed_base_reg),
      .in_q(q_reg[fill_ctx_reg]),
      .in_mu(mu_reg[fill_ctx_reg]),
      .in_tag({5'd0, fill_ctx_reg}),
      .out_valid(seed_valid),
      .out_pow(seed_pow[0+:CoefW]),
      .out_tag(seed_tag[0+:TagW])
  );

  gb_twid_pow #(
      .LEAVES(SeedLeaves),
      .LEVELS(SeedLevels),
      .TAG_W (TagW)
  ) u_seed_odd_pow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill_issue),
      .in_exp(fill_exp_odd),
      .in_base(seed_base_reg),
      .in_q(q_reg[fill_ctx_reg]),
      .in_mu(mu_reg[fill_ctx_reg]),
      .in_tag({5'd0, fill_ctx_reg}),
      .out_valid(seed_odd_valid),
      .out_pow(seed_pow[CoefW+:CoefW]),
      .out_tag(seed_tag[TagW+:TagW])
  );

  assign prep_done_valid = done_valid_reg;
  assign prep_done_ctx = done_ctx_reg;

  // Forward blocks may start once the first seeds are written, because stage k reads only
  // the first 2^(k-4) seeds and the rest arrive two per cycle long before they are read
  assign prep_early_valid = early_valid_reg;
  assign prep_early_ctx = fill_ctx_reg;

  // Form psi^exp for continuing blocks
  gb_twid_pow #(
      .LEAVES(Powers),
      .LEVELS(PowLevels),
      .TAG_W (TagW)
  ) u_stream_pow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stream_valid),
      .in_exp(stream_exp),
      .in_base(power_reg[stream_ctx]),
      .in_q(q_reg[stream_ctx]),
      .in_mu(mu_reg[stream_ctx]),
      .in_tag({5'd0, stream_ctx}),
      .out_valid(stream_out_valid),
      .out_pow(stream_out),
      .out_tag(stream_tag)
  );

  // Form psi^exp for the first window of new blocks
  gb_twid_pow #(
      .LEAVES(Powers),
      .LEVELS(PowLevels),
      .TAG_W (TagW)
  ) u_head_pow (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(head_valid),
      .in_exp(head_exp),
      .in_base(power_reg[head_ctx]),
      .in_q(q_reg[head_ctx]),
      .in_mu(mu_reg[head_ctx]),
      .in_tag(head_tag),
      .out_valid(head_out_valid),
      .out_pow(head_out),
      .out_tag(head_out_tag)
  );

  // Pick lane b's seed at index b >> shift
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= lane_valid;
    end
  end

  // Select the context's seeds, then each lane's seed by constant indices, to keep the muxes narrow
  always @(*) begin
    lane_ctx_seeds = lane_seed_reg[0+:Lanes*CoefW];
    for (ctx = 1; ctx < Contexts; ctx = ctx + 1) begin
      if (lane_ctx == ctx[1:0]) begin
        lane_ctx_seeds = lane_seed_reg[ctx*Lanes*CoefW+:Lanes*CoefW];
      end
    end
    lane_pick = lane_ctx_seeds;
    for (b = 0; b < Lanes; b = b + 1) begin
      for (shift = 1; shift < Shifts; shift = shift + 1) begin
        if (lane_shift == shift[2:0]) begin
          lane_pick[b*CoefW+:CoefW] = lane_ctx_seeds[(b>>shift)*CoefW+:CoefW];
        end
      end
    end
  end

  always @(posedge clk) begin
    lane_pick_reg <= lane_pick;
    lane_scalar_reg <= lane_scalar;
    lane_q_reg <= q_reg[lane_ctx];
    lane_mu_reg <= mu_reg[lane_ctx];
  end

  // Multiply every lane seed by the scalar
  generate
    for (g = 0; g < Lanes; g = g + 1) begin : g_lane
      gb_modmul u_lane_modmul (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(lane_valid_reg),
          .in_a(lane_pick_reg[g*CoefW+:CoefW]),
          .in_b(lane_scalar_reg),
          .in_q(lane_q_reg),
          .in_mu(lane_mu_reg),
          .out_valid(lane_out_valid[g]),
          .out_r(tw_out[g*CoefW+:CoefW])
      );
    end
  endgenerate

  assign tw_out_valid = lane_out_valid[0];

endmodule
