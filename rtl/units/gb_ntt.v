// NTT engine
`include "gb_defs.vh"

module gb_ntt (
    input  wire                  clk,
    input  wire                  rst_n,
    // Command port
    input  wire                  cmd_valid,
    output wire                  cmd_ready,
    input  wire [`GB_NTTC_W-1:0] cmd_data,
    output wire                  done_valid,
    output wire [ `GB_TAG_W-1:0] done_tag,
    // Scratchpad read port
    output wire                  spad_rd_req_valid,
    input  wire                  spad_rd_req_ready,
    output wire [`GB_SLOT_W-1:0] spad_rd_req_slot,
    // Read data returns exactly the read latency after each grant, so only the checker looks at this
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  spad_rd_rsp_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`GB_LINE_W-1:0] spad_rd_rsp_data,
    // Scratchpad write port
    output wire                  spad_wr_req_valid,
    input  wire                  spad_wr_req_ready,
    output wire [`GB_SLOT_W-1:0] spad_wr_req_slot,
    output wire [`GB_LINE_W-1:0] spad_wr_req_wdata,
    output wire                  busy
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer LognW = `GB_LOGN_W;
  localparam integer LineW = `GB_LINE_W;
  localparam integer HalfW = LineW / 2;
  localparam integer RdLat = `GB_SPAD_RD_LAT;
  localparam integer Lanes = 128;
  localparam integer Contexts = 4;
  localparam integer Buffers = 4;

  // Token ages: scalar pick, block read, butterfly input, block write, drain release
  localparam integer AgeScalar = 1;
  localparam integer AgeBfly = AgeScalar + 1 + `GB_MODMUL_LAT;
  localparam integer AgeRead = AgeBfly - 2;
  localparam integer AgeWrite = AgeBfly + `GB_MODMUL_LAT + 5;
  localparam integer AgeRelease = AgeWrite + 1;
  localparam integer Ages = AgeRelease + 1;

  // Token fields
  localparam integer TokValid = 0;
  localparam integer TokBuf = 1;
  localparam integer TokCtx = 3;
  localparam integer TokInverse = 5;
  localparam integer TokPair = 6;
  localparam integer TokLine = 7;
  localparam integer TokLine2 = 11;
  localparam integer TokHalf = 15;
  localparam integer TokShift = 16;
  localparam integer TokLast = 19;
  localparam integer TokFirst = 20;
  localparam integer TokWin = 21;
  localparam integer TokCross = 25;
  localparam integer TokPartner = 26;
  localparam integer TokW = 28;

  // Buffer states
  localparam [2:0] BufFree = 3'd0;
  localparam [2:0] BufFill = 3'd1;
  localparam [2:0] BufReady = 3'd2;
  localparam [2:0] BufCompute = 3'd3;
  localparam [2:0] BufWriteback = 3'd4;
  localparam [2:0] BufDrain = 3'd5;

  // Buffer table
  reg     [         2:0] buf_state_reg           [0:Buffers-1];
  reg     [         1:0] buf_ctx_reg             [0:Buffers-1];
  reg     [ Buffers-1:0] buf_phase_b_reg;
  reg     [         3:0] buf_index_reg           [0:Buffers-1];
  reg     [ Buffers-1:0] buf_pair_reg;
  reg     [         1:0] buf_partner_reg         [0:Buffers-1];

  // Fill engine
  reg                    fill_active_reg;
  reg     [         1:0] fill_buf_reg;
  reg                    fill_phase_b_reg;
  reg     [         3:0] fill_index_reg;
  reg     [         4:0] fill_line_reg;
  reg                    fill_pair_reg;
  reg     [         1:0] fill_partner_reg;
  reg     [   SlotW-1:0] fill_base_reg;
  reg     [   LognW-1:0] fill_logn_reg;
  reg     [   RdLat-1:0] rsp_valid_reg;
  reg     [         1:0] rsp_buf_reg             [  0:RdLat-1];
  reg     [         3:0] rsp_line_reg            [  0:RdLat-1];

  // Token pipeline
  reg     [    TokW-1:0] tok_reg                 [   0:Ages-1];

  // Drain engine
  reg                    drain_active_reg;
  reg     [         1:0] drain_buf_reg;
  reg     [         3:0] drain_line_reg;

  wire                   prep_valid;
  wire                   prep_ready;
  wire    [         1:0] prep_ctx;
  wire    [   CoefW-1:0] prep_root;
  wire    [   CoefW-1:0] prep_q;
  wire    [     MuW-1:0] prep_mu;
  wire    [   LognW-1:0] prep_logn;
  wire                   prep_done_valid;
  wire    [         1:0] prep_done_ctx;
  wire                   prep_early_valid;
  wire    [         1:0] prep_early_ctx;
  wire                   ready_seeds;
  wire    [Contexts-1:0] ctx_ready;
  wire    [Contexts-1:0] ctx_early;
  wire    [Contexts-1:0] ctx_inverse;
  wire    [   SlotW-1:0] pick_base;
  wire    [   LognW-1:0] pick_logn;
  wire    [   SlotW-1:0] drain_dst;
  wire    [   LognW-1:0] drain_logn;
  wire    [   CoefW-1:0] bfly_q;
  wire    [     MuW-1:0] bfly_mu;

  reg                    free_found;
  reg     [         1:0] free_buf;
  reg                    free_second_found;
  reg     [         1:0] free_second;
  wire                   pick_pair;
  wire                   pick_found;
  wire    [         1:0] pick_ctx;
  wire                   fill_room;
  wire    [         4:0] fill_last_line;
  wire    [         3:0] fill_row;
  wire                   partner_release;
  reg                    partner_release_reg;
  reg     [         1:0] partner_release_buf_reg;
  wire                   release_push;
  wire    [         1:0] release_buf;
  wire    [ Buffers-1:0] buf_exp_phase_b;
  wire                   pick_exp_phase_b;
  wire                   partner_ready;
  wire    [         1:0] rd_u_buf;
  wire    [         1:0] rd_v_buf;
  wire    [         1:0] wr_u_buf;
  wire    [         1:0] wr_v_buf;
  wire                   fill_grant;
  wire                   fill_last_grant;
  wire                   fill_start;
  wire                   fill_write;
  wire    [         1:0] fill_write_buf;
  wire    [         3:0] fill_write_line;

  wire                   ready_push;
  // Both queues are as deep as the buffer count, so they never refuse a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   ready_push_ready;
  wire                   drain_push_ready;
  wire    [         2:0] ready_count;
  wire    [         2:0] drain_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   ready_pop_valid;
  wire    [         1:0] ready_head;
  wire                   ready_pop;
  wire                   slot_bind;
  wire    [         1:0] cur_buf;
  wire    [    TokW-1:0] tok_next;
  wire                   pick_phase_b;
  wire    [         3:0] pick_index;
  wire    [   CoefW-1:0] stream_out;
  wire                   lead_out_valid;
  wire    [   CoefW-1:0] lead_out;
  wire    [         6:0] lead_out_tag;
  wire                   lead_valid;
  wire    [         1:0] lead_ctx;
  wire    [        15:0] lead_exp;
  wire    [         6:0] lead_tag;
  wire                   lead_ready;
  wire    [   CoefW-1:0] lead_power;
  wire                   stream_valid;
  wire    [         1:0] stream_ctx;
  wire    [        15:0] stream_exp;
  wire    [ Buffers-1:0] buf_waiting;
  wire    [         7:0] buf_ctx_flat;
  wire    [        15:0] buf_index_flat;
  wire    [ 4*LognW-1:0] ctx_logn_flat;
  wire    [    TokW-1:0] tok_scalar;
  wire    [   CoefW-1:0] scalar;

  wire    [    TokW-1:0] tok_read;
  wire    [    TokW-1:0] tok_bfly;
  wire    [    TokW-1:0] tok_write;
  wire    [    TokW-1:0] tok_release;
  wire    [   HalfW-1:0] rd_u;
  wire    [   HalfW-1:0] rd_v;
  wire    [   HalfW-1:0] twiddle;
  wire    [   HalfW-1:0] result_u;
  wire    [   HalfW-1:0] result_v;
  // Lane and stream valids repeat the token's own valid bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   Lanes-1:0] result_valid;
  wire                   twiddle_valid;
  wire                   stream_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                   drain_push;
  wire                   drain_pop_valid;
  wire    [         1:0] drain_head;
  wire                   drain_grant;
  wire                   drain_last_grant;
  wire                   drain_start;
  wire                   drain_read;
  wire    [         1:0] drain_read_buf;
  wire    [         3:0] drain_read_line;
  wire    [         1:0] drain_ctx;

  integer                free_scan;
  integer                rsp_age;
  integer                tok_age;
  integer                f;
  integer                buffer_index;
  genvar g;
  genvar k;

  // Function temporaries carry spare high bits
  /* verilator lint_off UNUSEDSIGNAL */

  // Limb line of block line l, a row for phase B or a column block for phase A
  function [7:0] limb_line;
    input phase_b;
    input [3:0] index;
    input [3:0] line;
    input [LognW-1:0] logn;
    reg [LognW-1:0] column_wide;
    reg [2:0] column_bits;
    reg [3:0] column_mask;
    begin
      column_wide = 5'd16 - logn;
      column_bits = column_wide[2:0];
      column_mask = 4'd0;
      if (phase_b) begin
        limb_line = {index, line};
      end else begin
        column_mask = ~(4'hF << column_bits);
        limb_line = {(line >> column_bits), 4'd0} | {4'd0, index << column_bits} | {4'd0, line & column_mask};
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the commands in flight
  gb_ntt_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .done_valid(done_valid),
      .done_tag(done_tag),
      .prep_valid(prep_valid),
      .prep_ready(prep_ready),
      .prep_ctx(prep_ctx),
      .prep_root(prep_root),
      .prep_q(prep_q),
      .prep_mu(prep_mu),
      .prep_logn(prep_logn),
      .prep_done_valid(prep_done_valid),
      .prep_done_ctx(prep_done_ctx),
      .prep_early_valid(prep_early_valid),
      .prep_early_ctx(prep_early_ctx),
      .fill_start(fill_start),
      .pick_found(pick_found),
      .pick_ctx(pick_ctx),
      .pick_pair(pick_pair),
      .pick_phase_b(pick_phase_b),
      .pick_index(pick_index),
      .pick_base(pick_base),
      .pick_logn(pick_logn),
      .drain_last_grant(drain_last_grant),
      .drain_ctx(drain_ctx),
      .drain_dst(drain_dst),
      .drain_logn(drain_logn),
      .bfly_ctx(tok_bfly[TokCtx+:2]),
      .bfly_q(bfly_q),
      .bfly_mu(bfly_mu),
      .ctx_ready(ctx_ready),
      .ctx_early(ctx_early),
      .ctx_inverse(ctx_inverse),
      .ctx_logn(ctx_logn_flat)
  );

  // Derive the twiddle seeds of each context ahead of its blocks
  gb_twid u_twid (
      .clk(clk),
      .rst_n(rst_n),
      .prep_valid(prep_valid),
      .prep_ready(prep_ready),
      .prep_ctx(prep_ctx),
      .prep_root(prep_root),
      .prep_q(prep_q),
      .prep_mu(prep_mu),
      .prep_logn(prep_logn),
      .prep_done_valid(prep_done_valid),
      .prep_done_ctx(prep_done_ctx),
      .prep_early_valid(prep_early_valid),
      .prep_early_ctx(prep_early_ctx),
      .stream_valid(stream_valid),
      .stream_ctx(stream_ctx),
      .stream_exp(stream_exp),
      .stream_out_valid(stream_out_valid),
      .stream_out(stream_out),
      .head_valid(lead_valid),
      .head_ctx(lead_ctx),
      .head_exp(lead_exp),
      .head_tag(lead_tag),
      .head_out_valid(lead_out_valid),
      .head_out(lead_out),
      .head_out_tag(lead_out_tag),
      .lane_valid(tok_scalar[TokValid]),
      .lane_ctx(tok_scalar[TokCtx+:2]),
      .lane_shift(tok_scalar[TokShift+:3]),
      .lane_scalar(scalar),
      .tw_out_valid(twiddle_valid),
      .tw_out(twiddle)
  );

  // Flatten the buffer table for the submodules
  generate
    for (k = 0; k < Buffers; k = k + 1) begin : g_flat_buf
      assign buf_waiting[k] = (buf_state_reg[k] == BufFill) || (buf_state_reg[k] == BufReady);
      assign buf_ctx_flat[2*k+:2] = buf_ctx_reg[k];
      assign buf_index_flat[4*k+:4] = buf_index_reg[k];
    end
  endgenerate

  // A forward resident limb opens with its cross window, whose powers follow phase A
  generate
    for (k = 0; k < Buffers; k = k + 1) begin : g_exp_phase
      assign buf_exp_phase_b[k] = buf_phase_b_reg[k] &&
                                  !(buf_pair_reg[k] && !ctx_inverse[buf_ctx_reg[k]]);
    end
  endgenerate

  assign pick_exp_phase_b = pick_phase_b && !(pick_pair && !ctx_inverse[pick_ctx]);

  // Compute each block's first-window powers before it binds
  gb_ntt_lead #(
      .AGE_SCALAR(AgeScalar)
  ) u_lead (
      .clk(clk),
      .rst_n(rst_n),
      .fill_start(fill_start),
      .fill_buf(free_buf),
      .fill_pair(pick_pair),
      .fill_partner(free_second),
      .pick_found(pick_found),
      .pick_ctx(pick_ctx),
      .pick_phase_b(pick_exp_phase_b),
      .pick_index(pick_index),
      .buf_waiting(buf_waiting),
      .buf_ctx(buf_ctx_flat),
      .buf_phase_b(buf_exp_phase_b),
      .buf_index(buf_index_flat),
      .ctx_ready(ctx_early),
      .ctx_inverse(ctx_inverse),
      .ctx_logn(ctx_logn_flat),
      .head_valid(lead_valid),
      .head_ctx(lead_ctx),
      .head_exp(lead_exp),
      .head_tag(lead_tag),
      .head_out_valid(lead_out_valid),
      .head_out(lead_out),
      .head_out_tag(lead_out_tag),
      .query_buf(ready_head),
      .query_ready(lead_ready),
      .query_partner_buf(buf_partner_reg[ready_head]),
      .query_partner_ready(partner_ready),
      .read_buf(tok_scalar[TokBuf+:2]),
      .read_win(tok_scalar[TokWin+:4]),
      .read_power(lead_power)
  );

  // Find the first two free buffers
  always @(*) begin
    free_found = 1'b0;
    free_buf = 2'd0;
    free_second_found = 1'b0;
    free_second = 2'd0;
    for (free_scan = Buffers - 1; free_scan >= 0; free_scan = free_scan - 1) begin
      if (buf_state_reg[free_scan] == BufFree) begin
        free_second_found = free_found;
        free_second = free_buf;
        free_found = 1'b1;
        free_buf = free_scan[1:0];
      end
    end
  end

  // Request the block's lines in order, the next block right after the last grant
  assign fill_last_line = fill_pair_reg ? 5'd31 : 5'd15;
  assign fill_grant = fill_active_reg && spad_rd_req_ready;
  assign fill_last_grant = fill_grant && (fill_line_reg == fill_last_line);
  assign fill_room = pick_pair ? free_second_found : free_found;
  assign fill_start = (!fill_active_reg || fill_last_grant) && fill_room && pick_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_active_reg <= 1'b0;
      fill_line_reg   <= 5'd0;
    end else begin
      if (fill_start) begin
        fill_active_reg <= 1'b1;
        fill_line_reg   <= 5'd0;
      end else if (fill_grant) begin
        fill_line_reg <= fill_line_reg + 5'd1;
        if (fill_last_grant) begin
          fill_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fill_start) begin
      fill_buf_reg <= free_buf;
      fill_phase_b_reg <= pick_phase_b;
      fill_index_reg <= pick_index;
      fill_base_reg <= pick_base;
      fill_logn_reg <= pick_logn;
      fill_pair_reg <= pick_pair;
      fill_partner_reg <= free_second;
    end
  end

  // The second row of a resident limb goes to the partner buffer
  assign fill_row = fill_pair_reg ? {3'd0, fill_line_reg[4]} : fill_index_reg;

  assign spad_rd_req_valid = fill_active_reg;
  assign spad_rd_req_slot = fill_base_reg + {8'd0, limb_line(
      fill_phase_b_reg, fill_row, fill_line_reg[3:0], fill_logn_reg
  )};

  // Track each granted line until its data returns
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {RdLat{1'b0}};
    end else begin
      rsp_valid_reg <= {rsp_valid_reg[RdLat-2:0], fill_grant};
    end
  end

  always @(posedge clk) begin
    rsp_buf_reg[0]  <= (fill_pair_reg && fill_line_reg[4]) ? fill_partner_reg : fill_buf_reg;
    rsp_line_reg[0] <= fill_line_reg[3:0];
    for (rsp_age = 1; rsp_age < RdLat; rsp_age = rsp_age + 1) begin
      rsp_buf_reg[rsp_age]  <= rsp_buf_reg[rsp_age-1];
      rsp_line_reg[rsp_age] <= rsp_line_reg[rsp_age-1];
    end
  end

  assign fill_write = rsp_valid_reg[RdLat-1];
  assign fill_write_buf = rsp_buf_reg[RdLat-1];
  assign fill_write_line = rsp_line_reg[RdLat-1];

  // Queue a buffer once its last line is granted, because its data lands long before the first butterfly read
  assign ready_push = fill_last_grant;

  gb_fifo #(
      .WIDTH (2),
      .DEPTH (Buffers),
      .ADDR_W(2)
  ) u_ready_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ready_push),
      .push_ready(ready_push_ready),
      .push_data(fill_buf_reg),
      .pop_valid(ready_pop_valid),
      .pop_ready(ready_pop),
      .pop_data(ready_head),
      .count(ready_count)
  );

  // Run two slots in alternate windows of 16 cycles
  gb_ntt_sched #(
      .TOK_W(TokW),
      .TOK_VALID(TokValid),
      .TOK_BUF(TokBuf),
      .TOK_CTX(TokCtx),
      .TOK_INVERSE(TokInverse),
      .TOK_PAIR(TokPair),
      .TOK_LINE(TokLine),
      .TOK_LINE2(TokLine2),
      .TOK_HALF(TokHalf),
      .TOK_SHIFT(TokShift),
      .TOK_LAST(TokLast),
      .TOK_FIRST(TokFirst),
      .TOK_WIN(TokWin),
      .TOK_CROSS(TokCross),
      .TOK_PARTNER(TokPartner)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .ready_valid(ready_pop_valid),
      .ready_buf(ready_head),
      .ready_ok(ready_seeds && lead_ready && (!buf_pair_reg[ready_head] || partner_ready)),
      .ready_pair(buf_pair_reg[ready_head]),
      .ready_partner(buf_partner_reg[ready_head]),
      .slot_bind(slot_bind),
      .buf_ctx(buf_ctx_flat),
      .buf_phase_b(buf_phase_b_reg),
      .buf_index(buf_index_flat),
      .ctx_inverse(ctx_inverse),
      .ctx_logn(ctx_logn_flat),
      .stream_valid(stream_valid),
      .stream_ctx(stream_ctx),
      .stream_exp(stream_exp),
      .tok_next(tok_next)
  );

  assign ready_pop = slot_bind;

  // Inverse blocks start at stage 11, which reads every lane seed
  assign ready_seeds = ctx_inverse[buf_ctx_reg[ready_head]] ? ctx_ready[buf_ctx_reg[ready_head]] :
                                                              ctx_early[buf_ctx_reg[ready_head]];
  assign cur_buf = tok_next[TokBuf+:2];

  // Carry each token down the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      for (tok_age = 0; tok_age < Ages; tok_age = tok_age + 1) begin
        tok_reg[tok_age] <= {TokW{1'b0}};
      end
    end else begin
      tok_reg[0] <= tok_next;
      for (tok_age = 1; tok_age < Ages; tok_age = tok_age + 1) begin
        tok_reg[tok_age] <= tok_reg[tok_age-1];
      end
    end
  end

  // Take the block's first-window power from its buffer's set, later ones from the stream
  assign tok_scalar = tok_reg[AgeScalar];
  assign scalar = tok_scalar[TokFirst] ? lead_power : stream_out;

  assign tok_read = tok_reg[AgeRead];
  assign tok_bfly = tok_reg[AgeBfly];
  assign tok_write = tok_reg[AgeWrite];
  assign tok_release = tok_reg[AgeRelease];
  assign busy = tok_bfly[TokValid];

  // Take u from the first row and v from the second in a cross window
  assign rd_u_buf = (tok_read[TokCross] && buf_index_reg[tok_read[TokBuf+:2]][0]) ?
                    tok_read[TokPartner+:2] : tok_read[TokBuf+:2];
  assign rd_v_buf = (tok_read[TokCross] && buf_index_reg[tok_read[TokBuf+:2]][0]) ?
                    tok_read[TokBuf+:2] : tok_read[TokPartner+:2];
  assign wr_u_buf = (tok_write[TokCross] && buf_index_reg[tok_write[TokBuf+:2]][0]) ?
                    tok_write[TokPartner+:2] : tok_write[TokBuf+:2];
  assign wr_v_buf = (tok_write[TokCross] && buf_index_reg[tok_write[TokBuf+:2]][0]) ?
                    tok_write[TokBuf+:2] : tok_write[TokPartner+:2];

  // Hold the blocks and route lines to and from the butterflies
  gb_xpose u_xpose (
      .clk(clk),
      .rst_n(rst_n),
      .fill_valid(fill_write),
      .fill_buf(fill_write_buf),
      .fill_line(fill_write_line),
      .fill_data(spad_rd_rsp_data),
      .drain_valid(drain_read),
      .drain_buf(drain_read_buf),
      .drain_line(drain_read_line),
      .drain_data(spad_wr_req_wdata),
      .rd_valid(tok_read[TokValid]),
      .rd_buf(rd_u_buf),
      .rd_cross(tok_read[TokCross]),
      .rd_buf2(rd_v_buf),
      .rd_pair(tok_read[TokPair]),
      .rd_line(tok_read[TokLine+:4]),
      .rd_line2(tok_read[TokLine2+:4]),
      .rd_half(tok_read[TokHalf]),
      .rd_shift(tok_read[TokShift+:3]),
      .rd_u(rd_u),
      .rd_v(rd_v),
      .wr_valid(tok_write[TokValid]),
      .wr_buf(wr_u_buf),
      .wr_cross(tok_write[TokCross]),
      .wr_buf2(wr_v_buf),
      .wr_pair(tok_write[TokPair]),
      .wr_line(tok_write[TokLine+:4]),
      .wr_line2(tok_write[TokLine2+:4]),
      .wr_half(tok_write[TokHalf]),
      .wr_shift(tok_write[TokShift+:3]),
      .wr_u(result_u),
      .wr_v(result_v)
  );

  // Run 128 butterflies on the block's lines
  generate
    for (g = 0; g < Lanes; g = g + 1) begin : g_bfly
      gb_ntt_bfly u_bfly (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(tok_bfly[TokValid]),
          .in_inverse(tok_bfly[TokInverse]),
          .in_u(rd_u[g*CoefW+:CoefW]),
          .in_v(rd_v[g*CoefW+:CoefW]),
          .in_w(twiddle[g*CoefW+:CoefW]),
          .in_q(bfly_q),
          .in_mu(bfly_mu),
          .out_valid(result_valid[g]),
          .out_u(result_u[g*CoefW+:CoefW]),
          .out_v(result_v[g*CoefW+:CoefW])
      );
    end
  endgenerate

  // Release a finished block to the drain queue once its last write has landed
  // A last cross window also finishes the partner, which is queued one cycle later.
  assign release_push = tok_release[TokValid] && tok_release[TokLast];
  assign partner_release = release_push && tok_release[TokCross];
  assign drain_push = release_push || partner_release_reg;
  assign release_buf = partner_release_reg ? partner_release_buf_reg : tok_release[TokBuf+:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      partner_release_reg <= 1'b0;
    end else begin
      partner_release_reg <= partner_release;
    end
  end

  always @(posedge clk) begin
    partner_release_buf_reg <= tok_release[TokPartner+:2];
  end

  gb_fifo #(
      .WIDTH (2),
      .DEPTH (Buffers),
      .ADDR_W(2)
  ) u_drain_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(drain_push),
      .push_ready(drain_push_ready),
      .push_data(release_buf),
      .pop_valid(drain_pop_valid),
      .pop_ready(drain_start),
      .pop_data(drain_head),
      .count(drain_count)
  );

  // Read each line as the previous one is granted, so the RAM output holds the request data
  assign drain_grant = drain_active_reg && spad_wr_req_ready;
  assign drain_last_grant = drain_grant && (drain_line_reg == 4'd15);
  assign drain_start = (!drain_active_reg || drain_last_grant) && drain_pop_valid;
  assign drain_read = drain_start || (drain_grant && !drain_last_grant);
  assign drain_read_buf = drain_start ? drain_head : drain_buf_reg;
  assign drain_read_line = drain_start ? 4'd0 : drain_line_reg + 4'd1;
  assign drain_ctx = buf_ctx_reg[drain_buf_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_active_reg <= 1'b0;
      drain_buf_reg <= 2'd0;
      drain_line_reg <= 4'd0;
    end else begin
      if (drain_read) begin
        drain_active_reg <= 1'b1;
        drain_buf_reg <= drain_read_buf;
        drain_line_reg <= drain_read_line;
      end else if (drain_last_grant) begin
        drain_active_reg <= 1'b0;
      end
    end
  end

  assign spad_wr_req_valid = drain_active_reg;
  assign spad_wr_req_slot = drain_dst + {8'd0, limb_line(
      buf_phase_b_reg[drain_buf_reg], buf_index_reg[drain_buf_reg], drain_line_reg, drain_logn
  )};

  // Move each buffer through fill, compute and drain
  always @(posedge clk) begin
    if (!rst_n) begin
      for (f = 0; f < Buffers; f = f + 1) begin
        buf_state_reg[f] <= BufFree;
      end
    end else begin
      for (buffer_index = 0; buffer_index < Buffers; buffer_index = buffer_index + 1) begin
        if (fill_start && ((free_buf == buffer_index[1:0]) || (pick_pair && (free_second == buffer_index[1:0])))) begin
          buf_state_reg[buffer_index] <= BufFill;
        end else if (fill_last_grant && ((fill_buf_reg == buffer_index[1:0]) ||
                                         (fill_pair_reg && (fill_partner_reg == buffer_index[1:0])))) begin
          buf_state_reg[buffer_index] <= BufReady;
        end else if (slot_bind && ((ready_head == buffer_index[1:0]) ||
                                   (buf_pair_reg[ready_head] && (buf_partner_reg[ready_head] == buffer_index[1:0])))) begin
          buf_state_reg[buffer_index] <= BufCompute;
        end else if (tok_next[TokValid] && tok_next[TokLast] &&
                     ((cur_buf == buffer_index[1:0]) || (tok_next[TokCross] && (tok_next[TokPartner+:2] == buffer_index[1:0])))) begin
          buf_state_reg[buffer_index] <= BufWriteback;
        end else if (drain_push && (release_buf == buffer_index[1:0])) begin
          buf_state_reg[buffer_index] <= BufDrain;
        end else if (drain_last_grant && (drain_buf_reg == buffer_index[1:0])) begin
          buf_state_reg[buffer_index] <= BufFree;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fill_start) begin
      buf_ctx_reg[free_buf] <= pick_ctx;
      buf_phase_b_reg[free_buf] <= pick_phase_b;
      buf_index_reg[free_buf] <= pick_index;
      buf_pair_reg[free_buf] <= pick_pair;
      buf_partner_reg[free_buf] <= free_second;
    end
    if (fill_start && pick_pair) begin
      buf_ctx_reg[free_second] <= pick_ctx;
      buf_phase_b_reg[free_second] <= 1'b1;
      buf_index_reg[free_second] <= 4'd1;
      buf_pair_reg[free_second] <= 1'b1;
      buf_partner_reg[free_second] <= free_buf;
    end
  end

endmodule
