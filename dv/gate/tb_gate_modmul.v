// gb_modmul netlist reset check
`timescale 1ns / 1ps
`include "gb_defs.vh"

module tb_gate_modmul;

  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 16;
  localparam integer Operations = 4;
  localparam real HalfPeriod = 1.389;

  // Largest prime below 2^36 and its Barrett constant, from Python integers
  localparam [`GB_COEF_W-1:0] Modulus = 36'hffffffffb;
  localparam [`GB_MU_W-1:0] Barrett = 37'h1000000005;

  reg                      clk;
  reg                      rst_n;
  reg                      en;
  reg                      in_valid;
  reg     [`GB_COEF_W-1:0] in_a;
  reg     [`GB_COEF_W-1:0] in_b;
  reg     [`GB_COEF_W-1:0] in_q;
  reg     [  `GB_MU_W-1:0] in_mu;
  wire                     out_valid;
  wire    [`GB_COEF_W-1:0] out_r;

  reg     [`GB_COEF_W-1:0] op_a        [0:Operations-1];
  reg     [`GB_COEF_W-1:0] op_b        [0:Operations-1];
  reg     [`GB_COEF_W-1:0] op_expect   [0:Operations-1];

  integer                  unknown;
  integer                  wrong;
  integer                  results;
  integer                  cycle_index;

  gb_modmul dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .in_a     (in_a),
      .in_b     (in_b),
      .in_q     (in_q),
      .in_mu    (in_mu),
      .out_valid(out_valid),
      .out_r    (out_r)
  );

  // Report an unknown control output
  task check_control;
    input [8*24-1:0] name;
    input [63:0] value;
    begin
      if ((^value) === 1'bx) begin
        $display("  cycle %0d after reset: %0s is unknown", cycle_index, name);
        unknown = unknown + 1;
      end
    end
  endtask

  // Check the valid output
  task check_outputs;
    begin
      check_control("out_valid", {63'd0, out_valid});
    end
  endtask

  // Compare a result with its expected product
  task check_result;
    begin
      if (results >= Operations) begin
        $display("  cycle %0d after reset: result %0d was not sent", cycle_index, results);
        wrong = wrong + 1;
      end else if (out_r !== op_expect[results]) begin
        $display("  cycle %0d after reset: out_r %h, expected %h", cycle_index, out_r,
                 op_expect[results]);
        wrong = wrong + 1;
      end
      results = results + 1;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Set operands and products, computed with Python integers
  initial begin
    op_a[0] = 36'hffffffffa;
    op_b[0] = 36'hffffffffa;
    op_expect[0] = 36'h000000001;
    op_a[1] = 36'h123456789;
    op_b[1] = 36'hfedcba987;
    op_expect[1] = 36'h203780da0;
    op_a[2] = 36'h000000001;
    op_b[2] = 36'hffffffffa;
    op_expect[2] = 36'hffffffffa;
    op_a[3] = 36'h800000000;
    op_b[3] = 36'h7ffffffff;
    op_expect[3] = 36'hc00000000;
  end

  initial begin
    unknown = 0;
    wrong = 0;
    results = 0;
    cycle_index = 0;

    // Hold reset with every other input unknown
    rst_n = 1'b0;
    en = 1'bx;
    in_valid = 1'bx;
    in_a = {`GB_COEF_W{1'bx}};
    in_b = {`GB_COEF_W{1'bx}};
    in_q = {`GB_COEF_W{1'bx}};
    in_mu = {`GB_MU_W{1'bx}};
    $display("gb_modmul netlist: %0d reset cycles from unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);

    // Release reset and send the operations from the first cycle after it
    @(negedge clk);
    rst_n = 1'b1;
    en = 1'b1;
    in_q = Modulus;
    in_mu = Barrett;
    for (cycle_index = 0; cycle_index < CheckCycles; cycle_index = cycle_index + 1) begin
      if (cycle_index < Operations) begin
        in_valid = 1'b1;
        in_a = op_a[cycle_index];
        in_b = op_b[cycle_index];
      end else begin
        in_valid = 1'b0;
        in_a = {`GB_COEF_W{1'b0}};
        in_b = {`GB_COEF_W{1'b0}};
      end
      #(HalfPeriod / 2);
      check_outputs;
      if (out_valid === 1'b1) check_result;
      @(negedge clk);
    end

    if (unknown == 0) begin
      $display("every control output known for %0d cycles after reset: ok", CheckCycles);
    end else begin
      $display("%0d unknown control output values after reset: FAIL", unknown);
    end
    if (wrong == 0 && results == Operations) begin
      $display("%0d products from the first cycle after reset: ok", results);
    end else begin
      $display("%0d of %0d products, %0d wrong: FAIL", results, Operations, wrong);
    end
    $finish;
  end

endmodule
