// Rotation output overlap check
`include "gb_defs.vh"

module gb_seq_overlap (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      enable,
    input  wire [               3:0] rots,
    input  wire [    `GB_LOGN_W-1:0] logn,
    input  wire [   `GB_BASIS_W-1:0] limbs,
    input  wire [   `GB_BASIS_W-1:0] out_limbs,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_input,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_c0,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_dest,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_stride,
    output wire                      done,
    output wire                      overlap
);

  localparam integer AW = `GB_AXI_ADDR_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ENDS = 3'd1;
  localparam [2:0] ST_OUT_END = 3'd2;
  localparam [2:0] ST_COMPARE = 3'd3;
  localparam [2:0] ST_MERGE = 3'd4;

  // Byte length of a run of limbs, count * 4.5N
  function [AW-1:0] run_bytes;
    input [6:0] count;
    input [`GB_LOGN_W-1:0] log_n;
    reg [10:0] nines;
    begin
      nines = {count, 3'b000} + {4'd0, count};
      run_bytes = {{(AW - 11) {1'b0}}, nines} << (log_n - 5'd1);
    end
  endfunction

  reg [2:0] state_reg;
  reg done_reg;
  reg overlap_reg;
  reg [3:0] left_reg;
  reg [AW-1:0] in_len_reg;
  reg [AW-1:0] out_len_reg;
  reg [AW:0] in_end_reg;
  reg [AW:0] c0_end_reg;
  reg [AW-1:0] out_reg;
  reg [AW:0] out_end_reg;
  reg [3:0] below_reg;

  assign done = done_reg;
  assign overlap = overlap_reg;

  // Step through the outputs, one add or compare level per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      done_reg    <= 1'b0;
      overlap_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        overlap_reg <= 1'b0;
        left_reg    <= rots - 4'd1;
        in_len_reg  <= run_bytes({1'b0, limbs}, logn);
        out_len_reg <= run_bytes({out_limbs, 1'b0}, logn);
        out_reg     <= addr_dest;
        done_reg    <= !enable;
        state_reg   <= enable ? ST_ENDS : ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: begin
          end

          ST_ENDS: begin
            in_end_reg <= {1'b0, addr_input} + {1'b0, in_len_reg};
            c0_end_reg <= {1'b0, addr_c0} + {1'b0, in_len_reg};
            state_reg  <= ST_OUT_END;
          end

          ST_OUT_END: begin
            out_end_reg <= {1'b0, out_reg} + {1'b0, out_len_reg};
            state_reg   <= ST_COMPARE;
          end

          ST_COMPARE: begin
            below_reg[0] <= {1'b0, out_reg} < in_end_reg;
            below_reg[1] <= {1'b0, addr_input} < out_end_reg;
            below_reg[2] <= {1'b0, out_reg} < c0_end_reg;
            below_reg[3] <= {1'b0, addr_c0} < out_end_reg;
            out_reg      <= out_reg + addr_stride;
            state_reg    <= ST_MERGE;
          end

          ST_MERGE: begin
            left_reg <= left_reg - 4'd1;
            if ((below_reg[0] && below_reg[1]) || (below_reg[2] && below_reg[3])) begin
              overlap_reg <= 1'b1;
            end
            if (left_reg == 4'd0) begin
              done_reg  <= 1'b1;
              state_reg <= ST_IDLE;
            end else begin
              state_reg <= ST_OUT_END;
            end
          end

          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

endmodule
