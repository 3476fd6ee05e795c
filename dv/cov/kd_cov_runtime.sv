// Empty bench that only builds Verilator's runtime library for the coverage benches

module kd_cov_runtime;
  import "DPI-C" function int kd_cov_runtime_probe();

  initial begin
    #1;
    if (kd_cov_runtime_probe() != 0) $display("probe");
    $finish;
  end
endmodule
