// Launch check cover points
`include "gb_defs.vh"

module gb_cov_launch (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic [`GB_BASIS_W-1:0] level,
    input logic                   rescale,
    input logic [            7:0] key_dnum,
    input logic                   done,
    input logic [   `GB_ST_W-1:0] status,
    input logic [            3:0] specials,
    input logic [`GB_BASIS_W-1:0] alpha,
    input logic [`GB_BASIS_W-1:0] alpha_last
);

  logic [7:0] dnum_reg;

  // Hold the key set's dnum from the start of the checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dnum_reg <= 8'd0;
    end else if (start) begin
      dnum_reg <= key_dnum;
    end
  end

  wire passed = done && (status == `GB_ST_OK);

  // Digit counts of the key set
  c_dnum_1 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (dnum_reg == 8'd1));
  c_dnum_2 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (dnum_reg == 8'd2));
  c_dnum_3 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (dnum_reg == 8'd3));
  c_dnum_4 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (dnum_reg == 8'd4));
  c_dnum_6 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (dnum_reg == 8'd6));

  // Last digit shorter than alpha
  c_short_digit :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (alpha_last < alpha));

  // Special prime counts
  c_k_1 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd1));
  c_k_2 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd2));
  c_k_3 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd3));
  c_k_4 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd4));
  c_k_5 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd5));
  c_k_6 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd6));
  c_k_7 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd7));
  c_k_8 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd8));
  c_k_9 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd9));
  c_k_10 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd10));
  c_k_11 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd11));
  c_k_12 :
  cover property (@(posedge clk) disable iff (!rst_n) passed && (specials == 4'd12));

  // Rescale on and off
  c_rescale_on :
  cover property (@(posedge clk) disable iff (!rst_n) passed && rescale);
  c_rescale_off :
  cover property (@(posedge clk) disable iff (!rst_n) passed && !rescale);
  c_rescale_level_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    passed && rescale && (level == `GB_BASIS_W'd1));

endmodule

bind gb_seq_launch gb_cov_launch u_gb_cov_launch (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .level     (level),
    .rescale   (rescale),
    .key_dnum  (keydir_data[`GB_IMGK_DNUM]),
    .done      (done),
    .status    (status),
    .specials  (specials),
    .alpha     (alpha),
    .alpha_last(alpha_last)
);
