// Coverage data dump for the unit benches

module mw_cov_dump;
  import "DPI-C" context function void mw_cov_write();
  final mw_cov_write();
endmodule

// Bind to the unit bench's top, named by the build
bind `MW_COV_TOP mw_cov_dump u_mw_cov_dump ();
