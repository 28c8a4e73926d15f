// ============================================================================
// ow_trn_codes_pkg.sv : lane compare of the code channel
// ============================================================================

package ow_trn_codes_pkg;
  import ow_trn_pkg::*;

  // One PHY setting: rank, kind and byte or bit. The value is not compared.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_lane(input code_t first, input code_t second);
    return (first.rank == second.rank) && (first.kind == second.kind) &&
        (first.index == second.index);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
