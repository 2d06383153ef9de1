// ============================================================================
// acl_chk_pkg.sv: failure count shared by the top-level checkers
// ============================================================================

package acl_chk_pkg;

  int unsigned failures;

  // Counts and prints instead of calling $error, which stops the simulation
  // at once, so the test can still report every failure and its verdict.
  function automatic void fail(string where, string msg);
    failures++;
    if (failures <= 20) $display("ERROR: assertion %s at time %0t: %s", where, $time, msg);
  endfunction

endpackage
