// ============================================================================
// selector_pkg.sv : mutant selector of a copy of rtl/ (dv/mutants/run.py)
// ============================================================================
// Compiled only into the copies that dv/mutants/run.py builds with every row
// of a testbench behind a selector, never into the design. The run's plusarg
// +mutant=<number> is read once, at time 0; without it no row is selected.
package mps_mutant_pkg;

  function automatic int unsigned read_selector();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) begin
      value = 0;
    end
    return value;
  endfunction

  int unsigned sel = read_selector();

endpackage
