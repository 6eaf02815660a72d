// NTT first-window twiddle powers
`include "gb_defs.vh"

module gb_ntt_lead #(
    parameter integer AGE_SCALAR = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Fill engine: the block it takes next and the buffer it starts
    input  wire                    fill_start,
    input  wire [             1:0] fill_buf,
    input  wire                    fill_pair,
    input  wire [             1:0] fill_partner,
    input  wire                    pick_found,
    input  wire [             1:0] pick_ctx,
    input  wire                    pick_phase_b,
    input  wire [             3:0] pick_index,
    // Buffers and contexts
    input  wire [             3:0] buf_waiting,
    input  wire [             7:0] buf_ctx,
    input  wire [             3:0] buf_phase_b,
    input  wire [            15:0] buf_index,
    input  wire [             3:0] ctx_ready,
    input  wire [             3:0] ctx_inverse,
    input  wire [4*`GB_LOGN_W-1:0] ctx_logn,
    // Power requests to gb_twid
    output wire                    head_valid,
    output wire [             1:0] head_ctx,
    output wire [            15:0] head_exp,
    output wire [             6:0] head_tag,
    input  wire                    head_out_valid,
    input  wire [  `GB_COEF_W-1:0] head_out,
    input  wire [             6:0] head_out_tag,
    // A buffer may bind once its powers will be in place
    input  wire [             1:0] query_buf,
    output wire                    query_ready,
    input  wire [             1:0] query_partner_buf,
    output wire                    query_partner_ready,
    // First-window power of a token
    input  wire [             1:0] read_buf,
    input  wire [             3:0] read_win,
    output wire [  `GB_COEF_W-1:0] read_power
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer LognW = `GB_LOGN_W;
  localparam integer Buffers = 4;
  localparam integer Sets = Buffers + 1;

  // Cycles from the first request to the earliest binding that finds every power in place
  localparam integer PowLat = 1 + 4 * `GB_MODMUL_LAT;
  localparam integer LeadCycles = PowLat - 1 - AGE_SCALAR;
  localparam [4:0] LeadWait = LeadCycles[4:0];

  // Cycles until the last power of a set has landed
  localparam integer FlightCycles = 16 + PowLat + 1;
  localparam [5:0] LeadFlight = FlightCycles[5:0];

  reg                 lead_busy_reg;
  reg     [      2:0] lead_set_reg;
  reg     [      3:0] lead_win_reg;
  reg     [      1:0] lead_ctx_reg;
  reg                 lead_phase_b_reg;
  reg     [      3:0] lead_index_reg;
  reg     [ Sets-1:0] set_armed_reg;
  reg     [      4:0] set_wait_reg     [   0:Sets-1];
  reg     [      5:0] set_flight_reg   [   0:Sets-1];
  reg     [      1:0] set_ctx_reg      [   0:Sets-1];
  reg     [ Sets-1:0] set_phase_b_reg;
  reg     [      3:0] set_index_reg    [   0:Sets-1];
  reg     [CoefW-1:0] set_power_reg    [0:Sets*16-1];
  reg     [      2:0] buf_set_reg      [0:Buffers-1];
  reg     [      2:0] spare_set_reg;

  reg                 lack_found;
  reg     [      1:0] lack_buf;
  wire                spare_matches;
  wire                spare_start;
  wire                lead_start;
  wire    [      2:0] lack_set;
  wire    [LognW-1:0] lead_logn;
  wire    [      3:0] lead_stage;
  // The exponent unit also returns the stage line, which the powers do not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      3:0] lead_line;
  wire    [LognW-1:0] column_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  integer             c;
  integer             f;
  integer             scan;

  // Find a filled block whose powers are missing
  always @(*) begin
    lack_found = 1'b0;
    lack_buf   = 2'd0;
    for (scan = Buffers - 1; scan >= 0; scan = scan - 1) begin
      if (buf_waiting[scan] && !set_armed_reg[buf_set_reg[scan]] &&
          (set_flight_reg[buf_set_reg[scan]] == 6'd0) && ctx_ready[buf_ctx[2*scan+:2]]) begin
        lack_found = 1'b1;
        lack_buf   = scan[1:0];
      end
    end
  end

  assign lack_set = buf_set_reg[lack_buf];

  // Otherwise prepare the spare set for the block that the fill engine takes next
  assign spare_matches = set_armed_reg[spare_set_reg] && (set_ctx_reg[spare_set_reg] == pick_ctx) &&
                         (set_phase_b_reg[spare_set_reg] == pick_phase_b) &&
                         (set_index_reg[spare_set_reg] == pick_index);
  assign spare_start = pick_found && ctx_ready[pick_ctx] && !spare_matches && !fill_start &&
                       (set_flight_reg[spare_set_reg] == 6'd0);
  assign lead_start = !lead_busy_reg && (lack_found || spare_start);

  // Start forward blocks at stage 0 and inverse ones at their last stage
  assign lead_logn = ctx_logn[LognW*lead_ctx_reg+:LognW];
  assign column_wide = lead_logn - 5'd13;
  assign lead_stage = !ctx_inverse[lead_ctx_reg] ? 4'd0 : (lead_phase_b_reg ? 4'd11 : column_wide[3:0]);

  gb_ntt_exp u_exp (
      .phase_b(lead_phase_b_reg),
      .stage(lead_stage),
      .win(lead_win_reg),
      .index(lead_index_reg),
      .logn(lead_logn),
      .line(lead_line),
      .exp(head_exp)
  );

  assign head_valid = lead_busy_reg;
  assign head_ctx   = lead_ctx_reg;
  assign head_tag   = {lead_set_reg, lead_win_reg};

  // Issue the sixteen powers of one block
  always @(posedge clk) begin
    if (!rst_n) begin
      lead_busy_reg <= 1'b0;
      lead_win_reg  <= 4'd0;
    end else if (lead_start) begin
      lead_busy_reg <= 1'b1;
      lead_win_reg  <= 4'd0;
    end else if (lead_busy_reg) begin
      lead_win_reg <= lead_win_reg + 4'd1;
      if (lead_win_reg == 4'd15) begin
        lead_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lead_start) begin
      if (lack_found) begin
        lead_set_reg <= lack_set;
        lead_ctx_reg <= buf_ctx[2*lack_buf+:2];
        lead_phase_b_reg <= buf_phase_b[lack_buf];
        lead_index_reg <= buf_index[4*lack_buf+:4];
      end else begin
        lead_set_reg <= spare_set_reg;
        lead_ctx_reg <= pick_ctx;
        lead_phase_b_reg <= pick_phase_b;
        lead_index_reg <= pick_index;
      end
    end
  end

  // Arm a set when its powers start and hand the spare to each buffer as its fill starts
  always @(posedge clk) begin
    if (!rst_n) begin
      set_armed_reg <= {Sets{1'b0}};
      spare_set_reg <= 3'd4;
      for (c = 0; c < Sets; c = c + 1) begin
        set_wait_reg[c]   <= 5'd0;
        set_flight_reg[c] <= 6'd0;
      end
      for (f = 0; f < Buffers; f = f + 1) begin
        buf_set_reg[f] <= f[2:0];
      end
    end else begin
      for (c = 0; c < Sets; c = c + 1) begin
        if (set_wait_reg[c] != 5'd0) begin
          set_wait_reg[c] <= set_wait_reg[c] - 5'd1;
        end
        if (set_flight_reg[c] != 6'd0) begin
          set_flight_reg[c] <= set_flight_reg[c] - 6'd1;
        end
      end

      // A set leaving its buffer may later match a reused context, so disarm it
      if (fill_start) begin
        buf_set_reg[fill_buf] <= spare_set_reg;
        spare_set_reg <= buf_set_reg[fill_buf];
        set_armed_reg[buf_set_reg[fill_buf]] <= 1'b0;
        if (!spare_matches) begin
          set_armed_reg[spare_set_reg] <= 1'b0;
        end
        if (fill_pair) begin
          set_armed_reg[buf_set_reg[fill_partner]] <= 1'b0;
        end
      end

      if (lead_start) begin
        if (lack_found) begin
          set_armed_reg[lack_set]  <= 1'b1;
          set_wait_reg[lack_set]   <= LeadWait;
          set_flight_reg[lack_set] <= LeadFlight;
        end else begin
          set_armed_reg[spare_set_reg]  <= 1'b1;
          set_wait_reg[spare_set_reg]   <= LeadWait;
          set_flight_reg[spare_set_reg] <= LeadFlight;
        end
      end
    end
  end

  // Record the spare's block and store each power as it lands
  always @(posedge clk) begin
    if (lead_start && !lack_found) begin
      set_ctx_reg[spare_set_reg] <= pick_ctx;
      set_phase_b_reg[spare_set_reg] <= pick_phase_b;
      set_index_reg[spare_set_reg] <= pick_index;
    end
    if (head_out_valid) begin
      set_power_reg[head_out_tag] <= head_out;
    end
  end

  assign query_ready = set_armed_reg[buf_set_reg[query_buf]] &&
                       (set_wait_reg[buf_set_reg[query_buf]] == 5'd0);
  assign query_partner_ready = set_armed_reg[buf_set_reg[query_partner_buf]] &&
                               (set_wait_reg[buf_set_reg[query_partner_buf]] == 5'd0);
  assign read_power = set_power_reg[{buf_set_reg[read_buf], read_win}];

endmodule
