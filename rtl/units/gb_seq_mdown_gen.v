// Sequencer ModDown command generator
`include "gb_defs.vh"

module gb_seq_mdown_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   stop,
    input  wire [ `GB_LOGN_W-1:0] logn,
    input  wire [            3:0] shift,
    input  wire [ `GB_SLOT_W-1:0] base,
    input  wire [`GB_BASIS_W-1:0] level,
    input  wire [            3:0] specials,
    input  wire                   fused,
    input  wire                   add_c1,
    input  wire [            2:0] ring_mask,
    input  wire [            8:0] off_acc0,
    input  wire [            8:0] off_acc1,
    input  wire [            8:0] off_md,
    input  wire [            8:0] off_tr,
    input  wire [            8:0] off_c,
    input  wire [`GB_BASIS_W-1:0] md_targets,
    input  wire [            9:0] tr_md_start,
    input  wire [            9:0] kmac_total,
    input  wire [            9:0] kmac_l_final,
    input  wire                   const_ready,
    output wire                   lookup_req,
    output wire [`GB_BASIS_W-1:0] lookup_pos,
    input  wire                   lookup_grant,
    input  wire [           72:0] lookup_data,
    input  wire [          107:0] lookup_scale,
    input  wire [            9:0] kmac_done,
    input  wire [            9:0] tr_ntt_done,
    input  wire [            1:0] md_pass_done,
    input  wire [            7:0] c_full,
    output wire                   cmd_valid,
    output wire [  `GB_MDC_W-1:0] cmd_data,
    input  wire                   cmd_issue
);

  localparam [1:0] PH_PRE = 2'd0;
  localparam [1:0] PH_COMBINE = 2'd1;
  localparam [1:0] PH_END = 2'd2;

  // Map a limb offset of the region to a line slot
  function [`GB_SLOT_W-1:0] slot_of;
    input [8:0] off;
    input [3:0] sh;
    input [`GB_SLOT_W-1:0] region;
    reg [`GB_SLOT_W-1:0] lines;
    begin
      lines   = {{(`GB_SLOT_W - 9) {1'b0}}, off} << sh;
      slot_of = region + lines;
    end
  endfunction

  reg [1:0] phase_reg;
  reg pass_reg;
  reg [`GB_BASIS_W-1:0] index_reg;
  reg [9:0] tr_reg;
  reg [9:0] c_reg;

  reg s1_valid_reg;
  reg [`GB_MDC_W-1:0] s1_cmd_reg;
  reg s1_pre_reg;
  reg s1_use_c_reg;
  reg [9:0] s1_th_reg;
  reg [1:0] s1_pass_reg;
  reg [2:0] s1_cslot_reg;
  reg [9:0] s1_conv_th_reg;

  reg have_reg;
  reg held_reg;
  reg [`GB_MDC_W-1:0] cmd_reg;
  reg pre_reg;
  reg use_c_reg;
  reg [9:0] th_reg;
  reg [1:0] pass_th_reg;
  reg [2:0] cslot_reg;
  reg [9:0] conv_th_reg;

  wire use_c = !pass_reg || add_c1;
  wire pre = (phase_reg == PH_PRE);
  wire [`GB_BASIS_W-1:0] pos = pre ? level : index_reg;
  wire [8:0] acc_off = (pass_reg ? off_acc1 : off_acc0) + {3'd0, pos};
  wire [2:0] cslot = c_reg[2:0] & ring_mask;
  wire [8:0] c_off = off_c + {6'd0, cslot};
  wire [8:0] conv_off = off_tr + {6'd0, tr_reg[2:0] & ring_mask};
  wire [8:0] dst_off = pre ? (off_md + {5'd0, specials}) : acc_off;
  wire last = (index_reg == md_targets - 1'b1);
  wire build = const_ready && !have_reg && !s1_valid_reg && !stop && (phase_reg != PH_END);
  wire build_fire = build && lookup_grant;
  wire ready;

  assign lookup_req = build;
  assign lookup_pos = pos;

  // Step the cursor and latch the command shape
  always @(posedge clk) begin
    if (!rst_n || start) begin
      phase_reg    <= fused ? PH_PRE : PH_COMBINE;
      pass_reg     <= 1'b0;
      index_reg    <= {`GB_BASIS_W{1'b0}};
      tr_reg       <= tr_md_start;
      c_reg        <= 10'd0;
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= build_fire;
      if (build_fire) begin
        s1_cmd_reg                    <= {`GB_MDC_W{1'b0}};
        s1_cmd_reg[`GB_MDC_OP]        <= pre ? `GB_MDOP_PRE : `GB_MDOP_COMBINE;
        s1_cmd_reg[`GB_MDC_TAG]       <= {CTX, 1'b0, pre, !pre, use_c, 4'd0, cslot};
        s1_cmd_reg[`GB_MDC_LOGN]      <= logn;
        s1_cmd_reg[`GB_MDC_FUSED]     <= fused;
        s1_cmd_reg[`GB_MDC_USE_C]     <= use_c;
        s1_cmd_reg[`GB_MDC_ACC_SLOT]  <= slot_of(acc_off, shift, base);
        s1_cmd_reg[`GB_MDC_CONV_SLOT] <= pre ? {`GB_SLOT_W{1'b0}} : slot_of(conv_off, shift, base);
        s1_cmd_reg[`GB_MDC_C_SLOT]    <= use_c ? slot_of(c_off, shift, base) : {`GB_SLOT_W{1'b0}};
        s1_cmd_reg[`GB_MDC_DST_SLOT]  <= slot_of(dst_off, shift, base);
        s1_pre_reg                    <= pre;
        s1_use_c_reg                  <= use_c;
        s1_th_reg                     <= pre ? kmac_l_final : kmac_total;
        s1_pass_reg                   <= pre ? {1'b0, pass_reg} : 2'd0;
        s1_cslot_reg                  <= cslot;
        s1_conv_th_reg                <= tr_reg + 10'd1;
        if (use_c) begin
          c_reg <= c_reg + 10'd1;
        end
        if (pre) begin
          phase_reg <= PH_COMBINE;
        end else begin
          tr_reg    <= tr_reg + 10'd1;
          index_reg <= last ? {`GB_BASIS_W{1'b0}} : index_reg + 1'b1;
          if (last) begin
            pass_reg  <= 1'b1;
            phase_reg <= pass_reg ? PH_END : (fused ? PH_PRE : PH_COMBINE);
          end
        end
      end
    end
  end

  // Assemble the command with its constants
  always @(posedge clk) begin
    if (!rst_n || start) begin
      have_reg <= 1'b0;
      held_reg <= 1'b0;
    end else begin
      held_reg <= cmd_valid && !cmd_issue;
      if (s1_valid_reg) begin
        have_reg <= 1'b1;
        cmd_reg <= s1_cmd_reg;
        cmd_reg[`GB_MDC_Q] <= lookup_data[35:0];
        cmd_reg[`GB_MDC_MU] <= lookup_data[72:36];
        cmd_reg[`GB_MDC_SCALE_A] <= s1_pre_reg ? lookup_scale[71:36] : lookup_scale[35:0];
        cmd_reg[`GB_MDC_SCALE_B] <= (s1_pre_reg || !s1_cmd_reg[`GB_MDC_FUSED]) ? 36'd0 :
                                                                                  lookup_scale[107:72];
        pre_reg <= s1_pre_reg;
        use_c_reg <= s1_use_c_reg;
        th_reg <= s1_th_reg;
        pass_th_reg <= s1_pass_reg;
        cslot_reg <= s1_cslot_reg;
        conv_th_reg <= s1_conv_th_reg;
      end else if (cmd_issue) begin
        have_reg <= 1'b0;
      end
    end
  end

  // Check the sources and the destination
  assign ready = (kmac_done >= th_reg) && (!use_c_reg || c_full[cslot_reg]) &&
                 (pre_reg ? (md_pass_done >= pass_th_reg) : (tr_ntt_done >= conv_th_reg));

  assign cmd_valid = have_reg && (held_reg || (ready && !stop));
  assign cmd_data = cmd_reg;

endmodule
