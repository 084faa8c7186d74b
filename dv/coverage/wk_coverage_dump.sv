// Coverage data writer

module wk_coverage_dump;

  import "DPI-C" function void wk_coverage_write();

  // Write the counts once the model ends, while its context still exists
  final wk_coverage_write();

endmodule

// Bind the writer into the model's top, which the build names
`ifdef WK_COVERAGE_TOP
bind `WK_COVERAGE_TOP wk_coverage_dump u_coverage_dump ();
`endif
