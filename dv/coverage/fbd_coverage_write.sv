module fbd_coverage_write;

  import "DPI-C" context function void fbd_coverage_write_context();

  final fbd_coverage_write_context();

endmodule

// Every write clears the context, so a build that holds both targets, or a bench that also
// writes, counts no point twice.
bind fbd_tnr_top fbd_coverage_write u_coverage_write ();
bind fbd_tnr_motion fbd_coverage_write u_coverage_write ();
