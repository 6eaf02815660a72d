// Parameter legality checks and derived constants
`include "gb_defs.vh"

module gb_param_check #(
    parameter integer FLAGS = 10
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // Start after a clean read
    input  wire                  go_valid,
    input  wire                  cancel,
    output wire                  idle,
    input  wire [           2:0] go_slot,
    input  wire                  go_image,
    input  wire [           4:0] logn,
    input  wire [           5:0] nq,
    input  wire [           3:0] np,
    input  wire [          63:0] arith_ok,
    input  wire [          63:0] psi_ok,
    input  wire [          63:0] psi_inv_ok,
    input  wire [     FLAGS-1:0] field_bad,
    // Prime records as they arrive
    input  wire                  wr_prime,
    input  wire [           5:0] wr_index,
    input  wire [         144:0] wr_prime_data,
    // Table reads
    output wire                  chk_req_valid,
    input  wire                  chk_req_ready,
    output wire [           2:0] chk_req_slot,
    output wire                  chk_req_image,
    output wire [           8:0] chk_req_word,
    input  wire [         287:0] chk_rsp_word,
    // Derived constants
    output wire                  der_we,
    output wire [           2:0] der_slot,
    output wire                  der_image,
    output wire [           6:0] der_addr,
    output wire [`GB_COEF_W-1:0] der_data,
    // Result, zero or the lowest failing code
    output reg                   fin_valid,
    output reg  [           7:0] fin_code
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer Lat = `GB_MODMUL_LAT;
  localparam integer BarLat = 4;

  // Flags raised here
  localparam integer FlagBarrett = 5;
  localparam integer FlagPsi = 6;
  localparam integer FlagPsiInv = 7;
  localparam integer FlagTable = 8;
  localparam [FLAGS-1:0] HeaderFlags = 10'b00_0000_0111;

  // Phases
  localparam [3:0] PhIdle = 4'd0;
  localparam [3:0] PhBarrett = 4'd1;
  localparam [3:0] PhSquare = 4'd2;
  localparam [3:0] PhInverse = 4'd3;
  localparam [3:0] PhTableRow = 4'd4;
  localparam [3:0] PhTable = 4'd5;
  localparam [3:0] PhDeriveRow = 4'd6;
  localparam [3:0] PhDerive = 4'd7;
  localparam [3:0] PhDrain = 4'd8;
  localparam [3:0] PhDecide = 4'd9;
  localparam [3:0] PhFinish = 4'd10;

  // Stage 1 operations
  localparam [2:0] OpBarrett = 3'd0;
  localparam [2:0] OpSquare = 3'd1;
  localparam [2:0] OpInverse = 3'd2;
  localparam [2:0] OpRow = 3'd3;
  localparam [2:0] OpTable = 3'd4;
  localparam [2:0] OpDerive = 3'd5;

  // Result kinds
  localparam [2:0] ResWork = 3'd0;
  localparam [2:0] ResPsi = 3'd1;
  localparam [2:0] ResPsiInv = 3'd2;
  localparam [2:0] ResTable = 3'd3;
  localparam [2:0] ResDerive = 3'd4;

  reg  [      3:0] phase_reg;
  reg  [      3:0] after_drain_reg;
  reg  [      2:0] slot_reg;
  reg              image_reg;
  reg  [      4:0] round_reg;
  reg  [      5:0] row_reg;
  reg  [      5:0] col_reg;
  reg              pass_reg;
  reg  [     63:0] ok_reg;
  reg  [FLAGS-1:0] flags_reg;
  reg  [      4:0] inflight_reg;

  wire [      6:0] basis = {1'b0, nq} + {3'd0, np};
  wire [      6:0] col_next = {1'b0, col_reg} + 7'd1;
  wire [      6:0] row_next = {1'b0, row_reg} + 7'd1;
  wire [      5:0] p_row = nq + {2'd0, row_reg[3:0]};

  // Private copy of the prime records
  wire             priv_rd_en;
  reg  [      5:0] priv_rd_addr;
  wire [    144:0] priv_q;
  gb_ram_1r1w #(
      .WIDTH (145),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_priv (
      .clk(clk),
      .rd_en(priv_rd_en),
      .rd_addr(priv_rd_addr),
      .rd_data(priv_q),
      .wr_en(wr_prime),
      .wr_addr(wr_index),
      .wr_data(wr_prime_data)
  );

  // Work values: powers of psi, then the two products
  reg              work_wr_en;
  reg  [      6:0] work_wr_addr;
  reg  [CoefW-1:0] work_wr_data;
  wire [CoefW-1:0] work_q;
  gb_ram_1r1w #(
      .WIDTH (CoefW),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_work (
      .clk(clk),
      .rd_en(priv_rd_en),
      .rd_addr({pass_reg, priv_rd_addr}),
      .rd_data(work_q),
      .wr_en(work_wr_en),
      .wr_addr(work_wr_addr),
      .wr_data(work_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: walk the loops

  wire table_step = (phase_reg == PhTable) && (col_reg != row_reg);
  wire derive_table = (phase_reg == PhDerive) && !pass_reg;
  wire [11:0] entry_index = (phase_reg == PhTable) ?
      ({row_reg, 6'd0} - {4'd0, row_reg, 2'd0} + {6'd0, col_reg}) :
      ({p_row, 6'd0} - {4'd0, p_row, 2'd0} + {6'd0, col_reg});

  assign chk_req_valid = table_step || derive_table;
  assign chk_req_slot  = slot_reg;
  assign chk_req_image = image_reg;
  assign chk_req_word  = entry_index[11:3];

  reg       issue;
  reg [2:0] issue_op;
  always @(*) begin
    issue = 1'b0;
    issue_op = OpBarrett;
    priv_rd_addr = col_reg;
    case (phase_reg)
      PhBarrett: begin
        issue = 1'b1;
        issue_op = OpBarrett;
      end
      PhSquare: begin
        issue = 1'b1;
        issue_op = OpSquare;
      end
      PhInverse: begin
        issue = 1'b1;
        issue_op = OpInverse;
      end
      PhTableRow: begin
        issue = 1'b1;
        issue_op = OpRow;
        priv_rd_addr = row_reg;
      end
      PhTable: begin
        issue = table_step && chk_req_ready;
        issue_op = OpTable;
      end
      PhDeriveRow: begin
        issue = 1'b1;
        issue_op = OpRow;
        priv_rd_addr = p_row;
      end
      PhDerive: begin
        issue = !derive_table || chk_req_ready;
        issue_op = OpDerive;
      end
      default: issue = 1'b0;
    endcase
  end
  assign priv_rd_en = issue;

  // Stage 1 registers
  reg       s1_valid_reg;
  reg [2:0] s1_op_reg;
  reg [5:0] s1_index_reg;
  reg [5:0] s1_row_reg;
  reg       s1_first_reg;
  reg       s1_last_reg;
  reg [2:0] s1_lane_reg;
  reg       s1_pass_reg;

  assign idle = (phase_reg == PhIdle);

  wire bar_busy;
  wire quiet = !s1_valid_reg && (inflight_reg == 5'd0) && !bar_busy;
  wire loop_end = (col_next == basis);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PhIdle;
      after_drain_reg <= PhIdle;
      slot_reg <= 3'd0;
      image_reg <= 1'b0;
      round_reg <= 5'd0;
      row_reg <= 6'd0;
      col_reg <= 6'd0;
      pass_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s1_op_reg <= OpBarrett;
      s1_index_reg <= 6'd0;
      s1_row_reg <= 6'd0;
      s1_first_reg <= 1'b0;
      s1_last_reg <= 1'b0;
      s1_lane_reg <= 3'd0;
      s1_pass_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s1_op_reg <= issue_op;
      s1_index_reg <= col_reg;
      s1_row_reg <= row_reg;
      s1_first_reg <= (phase_reg == PhSquare) ? (round_reg == 5'd0) : (row_reg == 6'd0);
      s1_last_reg <= (round_reg == logn - 5'd1);
      s1_lane_reg <= entry_index[2:0];
      s1_pass_reg <= pass_reg;

      case (phase_reg)
        PhIdle: begin
          if (go_valid && !cancel) begin
            slot_reg  <= go_slot;
            image_reg <= go_image;
            round_reg <= 5'd0;
            row_reg   <= 6'd0;
            col_reg   <= 6'd0;
            pass_reg  <= 1'b0;
            phase_reg <= ((field_bad & HeaderFlags) != {FLAGS{1'b0}}) ? PhDecide : PhBarrett;
          end
        end
        PhBarrett, PhSquare, PhInverse: begin
          col_reg <= loop_end ? 6'd0 : col_next[5:0];
          if (loop_end) begin
            phase_reg <= PhDrain;
            if (phase_reg == PhBarrett) begin
              after_drain_reg <= PhSquare;
            end else if ((phase_reg == PhSquare) && (round_reg != logn - 5'd1)) begin
              round_reg <= round_reg + 1'b1;
              after_drain_reg <= PhSquare;
            end else if (phase_reg == PhSquare) begin
              after_drain_reg <= PhInverse;
            end else begin
              after_drain_reg <= PhTableRow;
            end
          end
        end
        PhTableRow, PhDeriveRow: begin
          col_reg   <= 6'd0;
          phase_reg <= (phase_reg == PhTableRow) ? PhTable : PhDerive;
        end
        PhTable: begin
          if (issue || !table_step) begin
            col_reg <= loop_end ? 6'd0 : col_next[5:0];
            if (loop_end) begin
              row_reg <= row_next[5:0];
              if (row_next == basis) begin
                phase_reg <= PhDrain;
                after_drain_reg <= PhDecide;
              end else begin
                phase_reg <= PhTableRow;
              end
            end
          end
        end
        PhDerive: begin
          if (issue) begin
            col_reg <= (col_next == {1'b0, nq}) ? 6'd0 : col_next[5:0];
            if (col_next == {1'b0, nq}) begin
              phase_reg <= PhDrain;
              if (row_next[4:0] != {1'b0, np}) begin
                row_reg <= row_next[5:0];
                after_drain_reg <= PhDeriveRow;
              end else if (!pass_reg) begin
                row_reg <= 6'd0;
                pass_reg <= 1'b1;
                after_drain_reg <= PhDeriveRow;
              end else begin
                after_drain_reg <= PhFinish;
              end
            end
          end
        end
        PhDrain: begin
          if (quiet) phase_reg <= after_drain_reg;
        end
        PhDecide: begin
          if ((field_bad | flags_reg) != {FLAGS{1'b0}}) begin
            phase_reg <= PhIdle;
          end else begin
            row_reg   <= 6'd0;
            col_reg   <= 6'd0;
            pass_reg  <= 1'b0;
            phase_reg <= PhDeriveRow;
          end
        end
        PhFinish: phase_reg <= PhIdle;
        default:  phase_reg <= PhIdle;
      endcase

      // Drop a cancelled check after its multiplications return
      if (cancel && (phase_reg != PhIdle)) begin
        phase_reg <= PhDrain;
        after_drain_reg <= PhIdle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: operands

  wire [CoefW-1:0] s1_q = priv_q[35:0];
  wire [  MuW-1:0] s1_mu = priv_q[72:36];
  wire [CoefW-1:0] s1_psi = priv_q[108:73];
  wire [CoefW-1:0] s1_psi_inv = priv_q[144:109];
  wire [CoefW-1:0] s1_entry = chk_rsp_word[s1_lane_reg*CoefW+:CoefW];
  reg  [CoefW-1:0] row_q_reg;
  wire [CoefW-1:0] row_mod_q = (row_q_reg >= s1_q) ? row_q_reg - s1_q : row_q_reg;
  wire             ok_index = ok_reg[s1_index_reg];
  wire             ok_row = ok_reg[s1_row_reg];

  reg              mul_valid;
  reg  [CoefW-1:0] mul_a;
  reg  [CoefW-1:0] mul_b;
  reg  [      2:0] mul_kind;
  reg  [      6:0] mul_index;
  reg  [CoefW-1:0] mul_expect;
  reg              entry_high;
  always @(*) begin
    mul_valid = 1'b0;
    mul_a = {CoefW{1'b0}};
    mul_b = {CoefW{1'b0}};
    mul_kind = ResWork;
    mul_index = {1'b0, s1_index_reg};
    mul_expect = {{(CoefW - 1) {1'b0}}, 1'b1};
    entry_high = 1'b0;
    if (s1_valid_reg) begin
      case (s1_op_reg)
        OpSquare: begin
          mul_valid = ok_index && psi_ok[s1_index_reg];
          mul_a = s1_first_reg ? s1_psi : work_q;
          mul_b = mul_a;
          mul_kind = s1_last_reg ? ResPsi : ResWork;
          mul_expect = s1_q - 1'b1;
        end
        OpInverse: begin
          mul_valid = ok_index && psi_ok[s1_index_reg] && psi_inv_ok[s1_index_reg];
          mul_a = s1_psi;
          mul_b = s1_psi_inv;
          mul_kind = ResPsiInv;
        end
        OpTable: begin
          entry_high = (s1_entry >= s1_q);
          mul_valid = !entry_high && ok_index && ok_row;
          mul_a = s1_entry;
          mul_b = row_mod_q;
          mul_kind = ResTable;
        end
        OpDerive: begin
          mul_valid = 1'b1;
          mul_a = s1_first_reg ? {{(CoefW - 1) {1'b0}}, 1'b1} : work_q;
          mul_b = s1_pass_reg ? row_mod_q : s1_entry;
          mul_kind = ResDerive;
          mul_index = {s1_pass_reg, s1_index_reg};
        end
        default: mul_valid = 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && (s1_op_reg == OpRow)) row_q_reg <= s1_q;
  end

  // Modular multiplier and its result tags
  wire             mul_out_valid;
  wire [CoefW-1:0] mul_out;
  gb_modmul u_modmul (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(mul_valid),
      .in_a(mul_a),
      .in_b(mul_b),
      .in_q(s1_q),
      .in_mu(s1_mu),
      .out_valid(mul_out_valid),
      .out_r(mul_out)
  );

  localparam integer TagW = 3 + 7 + CoefW;
  reg [TagW-1:0] tag_reg[0:Lat-1];
  integer ti;
  always @(posedge clk) begin
    tag_reg[0] <= {mul_kind, mul_index, mul_expect};
    for (ti = 1; ti < Lat; ti = ti + 1) tag_reg[ti] <= tag_reg[ti-1];
  end

  wire [      2:0] out_kind = tag_reg[Lat-1][TagW-1-:3];
  wire [      6:0] out_index = tag_reg[Lat-1][CoefW+:7];
  wire [CoefW-1:0] out_expect = tag_reg[Lat-1][CoefW-1:0];
  wire             out_match = (mul_out == out_expect);

  always @(*) begin
    work_wr_en   = mul_out_valid && ((out_kind == ResWork) || (out_kind == ResDerive));
    work_wr_addr = out_index;
    work_wr_data = mul_out;
  end

  assign der_we = mul_out_valid && (out_kind == ResDerive);
  assign der_slot = slot_reg;
  assign der_image = image_reg;
  assign der_addr = out_index;
  assign der_data = mul_out;

  // ---------------------------------------------------------------------------
  // Barrett constant check: 2^72 - mu*q must lie in [0, q)

  reg [BarLat-1:0] bar_valid_reg;
  reg [       5:0] bar_index_reg [0:BarLat-1];
  reg [   MuW-1:0] bar_mu_reg;
  reg [ CoefW-1:0] bar_q_reg     [  1:BarLat];
  reg [      36:0] pp_hh_reg;
  reg [      36:0] pp_hl_reg;
  reg [      35:0] pp_lh_reg;
  reg [      35:0] pp_ll_reg;
  reg [      73:0] product_reg;
  reg              bar_over_reg;
  reg              bar_fit_reg;

  assign bar_busy = |bar_valid_reg;

  // Test mu*q + q <= 2^72 instead of 2^72 - mu*q >= q. Subtracting from the
  // constant left a 75-bit borrow chain that missed the clock.
  wire [74:0] bar_sum = {1'b0, product_reg} + {39'd0, bar_q_reg[BarLat-1]};

  integer bi;
  always @(posedge clk) begin
    if (!rst_n) begin
      bar_valid_reg <= {BarLat{1'b0}};
    end else begin
      bar_valid_reg <= {
        bar_valid_reg[BarLat-2:0], s1_valid_reg && (s1_op_reg == OpBarrett) && ok_index
      };
    end
  end

  always @(posedge clk) begin
    bar_index_reg[0] <= s1_index_reg;
    for (bi = 1; bi < BarLat; bi = bi + 1) bar_index_reg[bi] <= bar_index_reg[bi-1];
    bar_mu_reg   <= s1_mu;
    bar_q_reg[1] <= s1_q;
    for (bi = 2; bi <= BarLat; bi = bi + 1) bar_q_reg[bi] <= bar_q_reg[bi-1];
    pp_hh_reg <= bar_mu_reg[36:18] * bar_q_reg[1][35:18];
    pp_hl_reg <= bar_mu_reg[36:18] * bar_q_reg[1][17:0];
    pp_lh_reg <= bar_mu_reg[17:0] * bar_q_reg[1][35:18];
    pp_ll_reg <= bar_mu_reg[17:0] * bar_q_reg[1][17:0];
    product_reg <= {1'b0, pp_hh_reg, pp_ll_reg} + {19'd0, pp_hl_reg, 18'd0} + {20'd0, pp_lh_reg, 18'd0};
    bar_over_reg <= product_reg[73] || (product_reg[72] && (|product_reg[71:0]));
    bar_fit_reg <= (bar_sum[74:72] == 3'd0) || (bar_sum == {3'b001, 72'd0});
  end

  wire bar_fail = bar_valid_reg[BarLat-1] && (bar_over_reg || bar_fit_reg);

  // ---------------------------------------------------------------------------
  // Flags, in-flight count and the result

  always @(posedge clk) begin
    if (!rst_n) begin
      flags_reg <= {FLAGS{1'b0}};
      ok_reg <= 64'd0;
      inflight_reg <= 5'd0;
      fin_valid <= 1'b0;
      fin_code <= 8'd0;
    end else begin
      fin_valid <= 1'b0;
      inflight_reg <= inflight_reg + {4'd0, mul_valid} - {4'd0, mul_out_valid};
      if ((phase_reg == PhIdle) && go_valid && !cancel) begin
        flags_reg <= {FLAGS{1'b0}};
        ok_reg <= arith_ok;
      end
      if (bar_fail) begin
        flags_reg[FlagBarrett] <= 1'b1;
        ok_reg[bar_index_reg[BarLat-1]] <= 1'b0;
      end
      if (s1_valid_reg && (s1_op_reg == OpTable) && entry_high) flags_reg[FlagTable] <= 1'b1;
      if (mul_out_valid && !out_match) begin
        if (out_kind == ResPsi) flags_reg[FlagPsi] <= 1'b1;
        if (out_kind == ResPsiInv) flags_reg[FlagPsiInv] <= 1'b1;
        if (out_kind == ResTable) flags_reg[FlagTable] <= 1'b1;
      end
      if ((phase_reg == PhDecide) && ((field_bad | flags_reg) != {FLAGS{1'b0}}) && !cancel) begin
        fin_valid <= 1'b1;
        fin_code  <= lowest_code(field_bad | flags_reg);
      end
      if ((phase_reg == PhFinish) && !cancel) begin
        fin_valid <= 1'b1;
        fin_code  <= 8'd0;
      end
    end
  end

  function automatic [7:0] lowest_code(input [FLAGS-1:0] flags);
    integer fi;
    begin
      lowest_code = 8'd0;
      for (fi = FLAGS - 1; fi >= 0; fi = fi - 1) begin
        if (flags[fi]) lowest_code = fi[7:0] + 8'd1;
      end
    end
  endfunction

endmodule
