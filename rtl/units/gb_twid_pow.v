// Twiddle power product tree
`include "gb_defs.vh"

module gb_twid_pow #(
    parameter integer LEAVES = 16,
    parameter integer LEVELS = 4,
    parameter integer TAG_W  = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         in_valid,
    input  wire [           LEAVES-1:0] in_exp,
    input  wire [LEAVES*`GB_COEF_W-1:0] in_base,
    input  wire [       `GB_COEF_W-1:0] in_q,
    input  wire [         `GB_MU_W-1:0] in_mu,
    input  wire [            TAG_W-1:0] in_tag,
    output wire                         out_valid,
    output wire [       `GB_COEF_W-1:0] out_pow,
    output wire [            TAG_W-1:0] out_tag
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer MuW = `GB_MU_W;
  localparam integer MulLat = `GB_MODMUL_LAT;
  localparam integer Lat = 1 + LEVELS * MulLat;

  // Node n of level v sits at [(2^(LEVELS-v) - 1 + n)] counted from the root
  localparam integer Nodes = 2 * LEAVES - 1;

  reg     [        Lat-1:0] valid_reg;
  reg     [      CoefW-1:0] leaf_reg    [0:LEAVES-1];
  reg     [      CoefW-1:0] q_pipe_reg  [   0:Lat-1];
  reg     [        MuW-1:0] mu_pipe_reg [   0:Lat-1];
  reg     [      TAG_W-1:0] tag_pipe_reg[   0:Lat-1];

  wire    [Nodes*CoefW-1:0] node;
  wire    [      Nodes-1:0] node_valid;

  integer                   leaf;
  integer                   age;
  genvar k;
  genvar v;

  // Shift the valid bit
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Lat{1'b0}};
    end else begin
      valid_reg <= {valid_reg[Lat-2:0], in_valid};
    end
  end

  // Replace each clear exponent bit by one
  always @(posedge clk) begin
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin
      leaf_reg[leaf] <= in_exp[leaf] ? in_base[leaf*CoefW+:CoefW] : {{(CoefW - 1) {1'b0}}, 1'b1};
    end
  end

  // Carry modulus, constant and tag alongside the tree
  always @(posedge clk) begin
    q_pipe_reg[0]   <= in_q;
    mu_pipe_reg[0]  <= in_mu;
    tag_pipe_reg[0] <= in_tag;
    for (age = 1; age < Lat; age = age + 1) begin
      q_pipe_reg[age]   <= q_pipe_reg[age-1];
      mu_pipe_reg[age]  <= mu_pipe_reg[age-1];
      tag_pipe_reg[age] <= tag_pipe_reg[age-1];
    end
  end

  // Multiply pairs level by level
  generate
    for (k = 0; k < LEAVES; k = k + 1) begin : g_leaf
      assign node[(LEAVES-1+k)*CoefW+:CoefW] = leaf_reg[k];
      assign node_valid[LEAVES-1+k] = valid_reg[0];
    end
    for (v = 0; v < LEVELS; v = v + 1) begin : g_level
      for (k = 0; k < (LEAVES >> (v + 1)); k = k + 1) begin : g_node
        gb_modmul u_modmul (
            .clk(clk),
            .rst_n(rst_n),
            .en(1'b1),
            .in_valid(node_valid[(LEAVES>>v)-1+2*k]),
            .in_a(node[((LEAVES>>v)-1+2*k)*CoefW+:CoefW]),
            .in_b(node[((LEAVES>>v)+2*k)*CoefW+:CoefW]),
            .in_q(q_pipe_reg[v*MulLat]),
            .in_mu(mu_pipe_reg[v*MulLat]),
            .out_valid(node_valid[(LEAVES>>(v+1))-1+k]),
            .out_r(node[((LEAVES>>(v+1))-1+k)*CoefW+:CoefW])
        );
      end
    end
  endgenerate

  assign out_valid = valid_reg[Lat-1];
  assign out_pow   = node[0+:CoefW];
  assign out_tag   = tag_pipe_reg[Lat-1];

endmodule
