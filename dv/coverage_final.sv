module mth_coverage_final;
  import "DPI-C" function void mth_coverage_write();

  final mth_coverage_write();
endmodule

bind `COVERAGE_TOP mth_coverage_final u_coverage_final ();
