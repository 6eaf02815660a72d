// Sequencer launch checks and buffer plan
`include "gb_defs.vh"

module gb_seq_launch #(
    parameter integer SPAD_ROWS = `GB_SPAD_ROWS_FULL
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire [   `GB_BASIS_W-1:0] level,
    input  wire                      rescale,
    input  wire                      add_c1,
    input  wire                      rot,
    input  wire [               3:0] rots,
    input  wire                      rots_ok,
    input  wire                      keys_differ,
    input  wire [   `GB_BASIS_W-1:0] out_limbs,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_input,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_c0,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_dest,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_stride,
    // Only the count fields of the header and the KS fields of the entry are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GB_PRD_DATA_W-1:0] hdr_data,
    input  wire [`GB_PRD_DATA_W-1:0] keydir_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      done,
    output wire [      `GB_ST_W-1:0] status,
    output wire [    `GB_LOGN_W-1:0] logn,
    output wire [               3:0] shift,
    output wire [   `GB_BASIS_W-1:0] nq,
    output wire [               3:0] specials,
    output wire [   `GB_BASIS_W-1:0] alpha,
    output wire [               2:0] digits,
    output wire [   `GB_BASIS_W-1:0] alpha_last,
    output wire [               8:0] foot,
    output wire [               8:0] off_acc0,
    output wire [               8:0] off_acc1,
    output wire [               8:0] off_md,
    output wire [               8:0] off_tr,
    output wire [               9:0] kmac_total,
    output wire [               9:0] kmac_p_final,
    output wire [               9:0] kmac_l_final,
    output wire [               9:0] tr_md_start,
    output wire [               9:0] foot_keep,
    output wire [               9:0] rd_total
);

  reg                   done_reg;
  reg [   `GB_ST_W-1:0] status_reg;
  reg [ `GB_LOGN_W-1:0] logn_reg;
  reg [            3:0] shift_reg;
  reg [`GB_BASIS_W-1:0] nq_reg;
  reg [            3:0] specials_reg;
  reg [`GB_BASIS_W-1:0] alpha_reg;
  reg [            2:0] digits_reg;
  reg [`GB_BASIS_W-1:0] alpha_last_reg;
  reg [            8:0] foot_reg;
  reg [            8:0] off_acc0_reg;
  reg [            8:0] off_acc1_reg;
  reg [            8:0] off_md_reg;
  reg [            8:0] off_tr_reg;
  reg [            9:0] kmac_total_reg;
  reg [            9:0] kmac_p_final_reg;
  reg [            9:0] kmac_l_final_reg;
  reg [            9:0] tr_md_start_reg;
  reg [            9:0] foot_keep_reg;
  reg [            9:0] rd_total_reg;

  assign done = done_reg;
  assign status = status_reg;
  assign logn = logn_reg;
  assign shift = shift_reg;
  assign nq = nq_reg;
  assign specials = specials_reg;
  assign alpha = alpha_reg;
  assign digits = digits_reg;
  assign alpha_last = alpha_last_reg;
  assign foot = foot_reg;
  assign off_acc0 = off_acc0_reg;
  assign off_acc1 = off_acc1_reg;
  assign off_md = off_md_reg;
  assign off_tr = off_tr_reg;
  assign kmac_total = kmac_total_reg;
  assign kmac_p_final = kmac_p_final_reg;
  assign kmac_l_final = kmac_l_final_reg;
  assign tr_md_start = tr_md_start_reg;
  assign foot_keep = foot_keep_reg;
  assign rd_total = rd_total_reg;

  localparam integer SPAD_LINES = 12 * SPAD_ROWS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ALPHA = 3'd1;
  localparam [2:0] ST_BETA = 3'd2;
  localparam [2:0] ST_TOTALS = 3'd3;
  localparam [2:0] ST_CHECK = 3'd4;

  reg [2:0] state_reg;
  reg [7:0] dnum_reg;
  reg [7:0] lmax_reg;
  reg [7:0] step_reg;
  reg [10:0] prod_reg;
  reg alpha_found_reg;
  reg amax_found_reg;
  reg [7:0] amax_reg;
  reg overlap_done_reg;

  // Header and key directory fields
  // A committed image holds log N below 17 and K below 13
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] hdr_logn = hdr_data[`GB_IMGH_LOGN];
  wire [7:0] hdr_np = hdr_data[`GB_IMGH_NP];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] hdr_nq = hdr_data[`GB_IMGH_NQ];
  wire [7:0] key_dnum = keydir_data[`GB_IMGK_DNUM];
  wire [7:0] key_lmax = keydir_data[`GB_IMGK_LMAX];
  wire [7:0] level_w = {2'd0, level};
  wire                   bad_level = (level_w >= hdr_nq) || (level_w > key_lmax) ||
                                     ((level == {`GB_BASIS_W{1'b0}}) && rescale);

  // Partition search
  wire [`GB_BASIS_W-1:0] limbs = level + 1'b1;
  wire [10:0] limbs_11 = {5'd0, limbs};
  wire [10:0] lmax_plus = {3'd0, lmax_reg} + 11'd1;
  wire alpha_hit = !alpha_found_reg && (prod_reg >= limbs_11);
  wire amax_hit = !amax_found_reg && (prod_reg >= lmax_plus);
  wire [`GB_BASIS_W-1:0] prev_digits = prod_reg[`GB_BASIS_W-1:0] - alpha_reg;
  wire [`GB_BASIS_W-1:0] last_digit_size = limbs - prev_digits;

  // Footprint in limbs and lines
  wire [8:0] limbs_9 = {3'd0, limbs};
  wire [8:0] three_limbs = limbs_9 + limbs_9 + limbs_9;
  wire [8:0] two_alpha = {2'd0, alpha_reg, 1'b0};
  wire [8:0] specials_9 = {5'd0, specials_reg};
  // A rotation job adds the two automorphism rings
  wire [8:0] ring_limbs = rot ? 9'd7 : 9'd5;
  wire [8:0] foot_now = three_limbs + two_alpha + specials_9 + {specials_9[7:0], 1'b0} + ring_limbs;
  wire [18:0] foot_lines = {10'd0, foot_reg} << shift_reg;
  wire [9:0] kmac_per_digit = {4'd0, limbs} + {6'd0, specials_reg};

  wire overlap_done;
  wire overlap;

  // Outputs of a rotation job must not overlap its input or c0 when R > 1
  gb_seq_overlap u_overlap (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .enable     (rot && rots_ok && (rots != 4'd1)),
      .rots       (rots),
      .logn       (hdr_logn[`GB_LOGN_W-1:0]),
      .limbs      (limbs),
      .out_limbs  (out_limbs),
      .addr_input (addr_input),
      .addr_c0    (addr_c0),
      .addr_dest  (addr_dest),
      .addr_stride(addr_stride),
      .done       (overlap_done),
      .overlap    (overlap)
  );

  always @(posedge clk) begin
    if (!rst_n || start) begin
      overlap_done_reg <= 1'b0;
    end else if (overlap_done) begin
      overlap_done_reg <= 1'b1;
    end
  end

  // Check the job against its key set and size
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      done_reg   <= 1'b0;
      status_reg <= `GB_ST_OK;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            logn_reg        <= hdr_logn[`GB_LOGN_W-1:0];
            shift_reg       <= hdr_logn[3:0] - 4'd8;
            nq_reg          <= hdr_nq[`GB_BASIS_W-1:0];
            specials_reg    <= hdr_np[3:0];
            dnum_reg        <= key_dnum;
            lmax_reg        <= key_lmax;
            step_reg        <= 8'd1;
            prod_reg        <= {3'd0, key_dnum};
            alpha_found_reg <= 1'b0;
            amax_found_reg  <= 1'b0;
            status_reg      <= `GB_ST_OK;
            if (key_dnum == 8'd0) begin
              status_reg <= `GB_ST_BAD_KEYSET;
              done_reg   <= 1'b1;
            end else if (rot && !rots_ok) begin
              status_reg <= `GB_ST_BAD_ROTS;
              done_reg   <= 1'b1;
            end else if (bad_level) begin
              status_reg <= `GB_ST_BAD_LEVEL;
              done_reg   <= 1'b1;
            end else begin
              state_reg <= ST_ALPHA;
            end
          end
        end

        // Find alpha_reg for the job and for the key set without a divider
        ST_ALPHA: begin
          step_reg <= step_reg + 8'd1;
          prod_reg <= prod_reg + {3'd0, dnum_reg};
          if (alpha_hit) begin
            alpha_found_reg <= 1'b1;
            alpha_reg       <= step_reg[`GB_BASIS_W-1:0];
          end
          if (amax_hit) begin
            amax_found_reg <= 1'b1;
            amax_reg       <= step_reg;
          end
          if ((alpha_found_reg || alpha_hit) && (amax_found_reg || amax_hit)) begin
            state_reg <= ST_BETA;
            step_reg  <= 8'd1;
            prod_reg  <= {5'd0, alpha_hit ? step_reg[`GB_BASIS_W-1:0] : alpha_reg};
          end
        end

        // Count the digits_reg the same way
        ST_BETA: begin
          if (prod_reg >= limbs_11) begin
            digits_reg     <= step_reg[2:0];
            alpha_last_reg <= last_digit_size;
            state_reg      <= ST_TOTALS;
          end else begin
            step_reg <= step_reg + 8'd1;
            prod_reg <= prod_reg + {5'd0, alpha_reg};
          end
        end

        // Lay out the region and count the commands
        ST_TOTALS: begin
          foot_reg       <= foot_now;
          off_acc0_reg   <= limbs_9 + two_alpha;
          off_acc1_reg   <= {limbs_9[7:0], 1'b0} + two_alpha + specials_9;
          off_md_reg     <= three_limbs + two_alpha + {specials_9[7:0], 1'b0};
          off_tr_reg     <= three_limbs + two_alpha + specials_9 + {specials_9[7:0], 1'b0} + 9'd1;
          kmac_total_reg <= {7'd0, digits_reg} * kmac_per_digit;
          state_reg      <= ST_CHECK;
        end

        // Reject a foreign partition or an oversized job
        ST_CHECK: begin
          kmac_p_final_reg <= kmac_total_reg - {4'd0, limbs - alpha_last_reg};
          kmac_l_final_reg <= kmac_total_reg - {4'd0, limbs - alpha_last_reg} - {6'd0, specials_reg};
          tr_md_start_reg <= kmac_total_reg - {4'd0, limbs};
          // Keep the tenth bit, because six digits of eight limbs with 12 special primes
          // pass 511 limbs
          foot_keep_reg <= {1'b0, foot_reg} + kmac_total_reg - {4'd0, limbs};
          rd_total_reg     <= kmac_total_reg + {4'd0, limbs} +
                          (add_c1 ? {3'd0, limbs, 1'b0} : {4'd0, limbs});
          if (overlap_done_reg) begin
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end
          if (({2'd0, alpha_reg} != amax_reg) || (rot && keys_differ)) begin
            status_reg <= `GB_ST_BAD_PARTITION;
          end else if (overlap) begin
            status_reg <= `GB_ST_OVERLAP;
          end else if (foot_lines > SPAD_LINES[18:0]) begin
            status_reg <= `GB_ST_TOO_LARGE;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
