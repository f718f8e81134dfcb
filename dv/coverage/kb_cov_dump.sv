module kb_cov_dump;

  import "DPI-C" context function void kb_cov_write();

  final kb_cov_write();

endmodule

bind `KB_COV_TOP kb_cov_dump u_kb_cov_dump ();
