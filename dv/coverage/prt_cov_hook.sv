// =============================================================================
// prt_cov_hook.sv : write coverage data at the end of a run
// =============================================================================

// Several unit harnesses have their own C++ main and never write coverage, so
// this hook is bound into the bench top and writes the file named by
// +coverage= when the harness calls final(). A harness that keeps its
// arguments from the model gets coverage.dat in the working folder.

module prt_cov_hook;

  import "DPI-C" function void prt_cov_write(input string path);

  string path;

  final begin
    if (!$value$plusargs("coverage=%s", path)) path = "coverage.dat";
    prt_cov_write(path);
  end

endmodule

`ifdef PRT_COV_TOP
bind `PRT_COV_TOP prt_cov_hook cov_hook ();
`endif
