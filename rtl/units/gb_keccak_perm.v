// Keccak-f[1600] permutation, one round per cycle
module gb_keccak_perm #(
    parameter integer RATE_W = 1344
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              load,
    input  wire [    1599:0] load_state,
    input  wire              halt,
    output wire              block_valid,
    input  wire              block_take,
    output wire [RATE_W-1:0] block_data
);

  localparam [4:0] LastRound = 5'd23;

  reg  [1599:0] state_reg;
  reg  [   4:0] round_reg;
  reg           active_reg;
  reg  [  63:0] round_constant;
  wire [1599:0] round_out;

  // A finished block waits in the state until the sampler takes it
  wire          step = active_reg && ((round_reg != 5'd0) || block_take);

  // Run the first round on the absorbed block as it loads, so a lane that
  // takes a new command loses no round
  wire [   4:0] round_index = load ? 5'd0 : round_reg;
  wire [1599:0] round_in = load ? load_state : state_reg;

  assign block_valid = active_reg && (round_reg == 5'd0);
  assign block_data  = state_reg[RATE_W-1:0];

  // Round constants
  always @* begin
    case (round_index)
      5'd0:    round_constant = 64'h0000000000000001;
      5'd1:    round_constant = 64'h0000000000008082;
      5'd2:    round_constant = 64'h800000000000808A;
      5'd3:    round_constant = 64'h8000000080008000;
      5'd4:    round_constant = 64'h000000000000808B;
      5'd5:    round_constant = 64'h0000000080000001;
      5'd6:    round_constant = 64'h8000000080008081;
      5'd7:    round_constant = 64'h8000000000008009;
      5'd8:    round_constant = 64'h000000000000008A;
      5'd9:    round_constant = 64'h0000000000000088;
      5'd10:   round_constant = 64'h0000000080008009;
      5'd11:   round_constant = 64'h000000008000000A;
      5'd12:   round_constant = 64'h000000008000808B;
      5'd13:   round_constant = 64'h800000000000008B;
      5'd14:   round_constant = 64'h8000000000008089;
      5'd15:   round_constant = 64'h8000000000008003;
      5'd16:   round_constant = 64'h8000000000008002;
      5'd17:   round_constant = 64'h8000000000000080;
      5'd18:   round_constant = 64'h000000000000800A;
      5'd19:   round_constant = 64'h800000008000000A;
      5'd20:   round_constant = 64'h8000000080008081;
      5'd21:   round_constant = 64'h8000000000008080;
      5'd22:   round_constant = 64'h0000000080000001;
      5'd23:   round_constant = 64'h8000000080008008;
      default: round_constant = 64'h0000000000000000;
    endcase
  end

  gb_keccak_round u_round (
      .state_in      (round_in),
      .round_constant(round_constant),
      .state_out     (round_out)
  );

  // Sequence the rounds
  always @(posedge clk) begin
    if (!rst_n) begin
      round_reg  <= 5'd0;
      active_reg <= 1'b0;
    end else if (load) begin
      round_reg  <= 5'd1;
      active_reg <= 1'b1;
    end else if (halt) begin
      active_reg <= 1'b0;
    end else if (step) begin
      round_reg <= (round_reg == LastRound) ? 5'd0 : round_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (load || (step && !halt)) begin
      state_reg <= round_out;
    end
  end

endmodule
