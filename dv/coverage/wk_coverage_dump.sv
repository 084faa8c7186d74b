// Coverage data writer

module wk_coverage_dump;

  import "DPI-C" function void wk_coverage_write();

  // Write the counts once the model ends, while its context still exists
  final wk_coverage_write();

endmodule
