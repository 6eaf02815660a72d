// Coverage dump hook

// Bound to the simulated top only in coverage builds. The testbenches do not write the coverage data
// themselves, so the final block writes it when the testbench calls final().
module gb_cov_dump;
  import "DPI-C" function void gb_cov_write();

  final gb_cov_write();
endmodule
